#!/bin/sh
# Spy RAM port proofs
set -eu

root=$(cd "$(dirname "$0")/../../.." && pwd)
out="${BUILD:-$root/build}/pre_spy/formal"
tasks="${*:-port_prove port_cover}"

cd "$root"
mkdir -p "$out"
echo "pre_spy proofs: $tasks"
status=0
for task in $tasks; do
  echo "pre_spy proof $task: running"
  if ! sby -f --prefix "$out/pre_spy" dv/formal/pre_spy/pre_spy.sby "$task" > "$out/$task.log" 2>&1; then
    status=1
  fi

  # Count only a proof that finished with PASS
  result=$(cat "$out/pre_spy_$task/status" 2>/dev/null || echo "no status")
  echo "pre_spy proof $task: $result"
  case "$result" in
    PASS*) ;;
    *) status=1 ;;
  esac
done
exit $status
