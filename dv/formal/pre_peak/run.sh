#!/bin/sh
# Peak finder proofs
set -eu

root=$(cd "$(dirname "$0")/../../.." && pwd)
out="${BUILD:-$root/build}/pre_peak/formal"
tasks="${*:-bmc cover}"

cd "$root"
mkdir -p "$out"
echo "pre_peak proofs: $tasks"
# Run the tasks one after the other, because tasks of one prefix share a status database
for task in $tasks; do
  echo "pre_peak proof $task: running"
  sby -f --prefix "$out/pre_peak" dv/formal/pre_peak/pre_peak.sby "$task" > "$out/$task.log" 2>&1 || true
done

# Count only a proof that finished with PASS
status=0
for task in $tasks; do
  result=$(cat "$out/pre_peak_$task/status" 2>/dev/null || echo "no status")
  echo "pre_peak proof $task: $result"
  case "$result" in
    PASS*) ;;
    *) status=1 ;;
  esac
done
exit $status
