#!/bin/sh
# Readout path proofs
set -eu

root=$(cd "$(dirname "$0")/../../.." && pwd)
out="${BUILD:-$root/build}/readout/formal"
tasks="${*:-bmc steady cover steady_cover accept}"
known="$root/dv/known_failures.txt"

cd "$root"
mkdir -p "$out"
echo "readout proofs: $tasks"
status=0
for task in $tasks; do
  echo "readout proof $task: running"
  sby -f --prefix "$out/readout" dv/formal/readout/readout.sby "$task" > "$out/$task.log" 2>&1 || true

  # Count only a proof that finished with PASS, or a listed failure that still fails
  result=$(cat "$out/readout_$task/status" 2>/dev/null || echo "no status")
  if grep -q "^formal_readout_$task " "$known" 2>/dev/null; then
    case "$result" in
      FAIL*) echo "readout proof $task: $result, known failure (dv/known_failures.txt)" ;;
      *) echo "readout proof $task: $result, listed as a known failure but did not fail"; status=1 ;;
    esac
  else
    echo "readout proof $task: $result"
    case "$result" in
      PASS*) ;;
      *) status=1 ;;
    esac
  fi
done
exit $status
