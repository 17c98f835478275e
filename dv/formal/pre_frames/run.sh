#!/bin/sh
# Preprocessor link frame proofs
set -eu

root=$(cd "$(dirname "$0")/../../.." && pwd)
out="${BUILD:-$root/build}/pre_frames/formal"
tasks="${*:-frames_bmc frames_cover}"

cd "$root"
mkdir -p "$out"
echo "pre_frames proofs: $tasks"
status=0
for task in $tasks; do
  echo "pre_frames proof $task: running"
  if ! sby -f --prefix "$out/pre_frames" dv/formal/pre_frames/pre_frames.sby "$task" > "$out/$task.log" 2>&1; then
    status=1
  fi

  # Count only a proof that finished with PASS
  result=$(cat "$out/pre_frames_$task/status" 2>/dev/null || echo "no status")
  echo "pre_frames proof $task: $result"
  case "$result" in
    PASS*) ;;
    *) status=1 ;;
  esac
done
exit $status
