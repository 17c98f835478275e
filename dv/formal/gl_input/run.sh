#!/bin/sh
# Global input queue proofs
set -eu

root=$(cd "$(dirname "$0")/../../.." && pwd)
out="${BUILD:-$root/build}/gl_input/formal"
tasks="${*:-queue_prove queue_cover}"

cd "$root"
mkdir -p "$out"
echo "gl_input proofs: $tasks"
status=0
for task in $tasks; do
  echo "gl_input proof $task: running"
  if ! sby -f --prefix "$out/gl_input" dv/formal/gl_input/gl_input.sby "$task" > "$out/$task.log" 2>&1; then
    status=1
  fi

  # Count only a proof that finished with PASS
  result=$(cat "$out/gl_input_$task/status" 2>/dev/null || echo "no status")
  echo "gl_input proof $task: $result"
  case "$result" in
    PASS*) ;;
    *) status=1 ;;
  esac
done
exit $status
