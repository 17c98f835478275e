#!/bin/sh
# Global merge proofs
set -eu

root=$(cd "$(dirname "$0")/../../.." && pwd)
out="${BUILD:-$root/build}/gl_merge/formal"
tasks="${*:-lanes_bmc group_bmc lanes_cover group_cover}"

cd "$root"
mkdir -p "$out"
echo "gl_merge proofs: $tasks"
status=0
for task in $tasks; do
  echo "gl_merge proof $task: running"
  if ! sby -f --prefix "$out/gl_merge" dv/formal/gl_merge/gl_merge.sby "$task" > "$out/$task.log" 2>&1; then
    status=1
  fi

  # Count only a proof that finished with PASS
  result=$(cat "$out/gl_merge_$task/status" 2>/dev/null || echo "no status")
  echo "gl_merge proof $task: $result"
  case "$result" in
    PASS*) ;;
    *) status=1 ;;
  esac
done
exit $status
