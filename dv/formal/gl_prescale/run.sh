#!/bin/sh
# Prescale proofs, one condition at a time
set -eu

root=$(cd "$(dirname "$0")/../../.." && pwd)
out="${BUILD:-$root/build}/gl_prescale/formal"
tasks="${*:-prove cover}"
conditions="${CONDITIONS:-$(seq 0 31)}"

cd "$root"
mkdir -p "$out"
echo "gl_prescale proofs: $tasks for conditions" $conditions
jobs="${FORMAL_JOBS:-4}"

# Prove one condition and record its verdict
prove() {
  task=$1
  condition=$2
  name="c$condition"
  sed "s/-G CHECKED=0 /-G CHECKED=$condition /" dv/formal/gl_prescale/gl_prescale.sby > "$out/${name}_$task.sby"
  if ! grep -q "CHECKED=$condition " "$out/${name}_$task.sby"; then
    echo "gl_prescale proof $task $name: the script names no condition"
    echo "no condition" > "$out/${name}_$task.verdict"
    return
  fi
  sby -f --prefix "$out/${name}_p" "$out/${name}_$task.sby" "$task" > "$out/${name}_$task.log" 2>&1 || true
  result=$(cat "$out/${name}_p_$task/status" 2>/dev/null || echo "no status")
  echo "gl_prescale proof $task $name: $result"
  echo "$result" > "$out/${name}_$task.verdict"
}

# Run the proofs a few at a time
running=0
for task in $tasks; do
  for condition in $conditions; do
    rm -f "$out/c${condition}_$task.verdict"
    prove "$task" "$condition" &
    running=$((running + 1))
    if [ $running -ge "$jobs" ]; then
      wait
      running=0
    fi
  done
done
wait

# Count only a proof that finished with PASS
status=0
for task in $tasks; do
  for condition in $conditions; do
    result=$(cat "$out/c${condition}_$task.verdict" 2>/dev/null || echo "no verdict")
    case "$result" in
      PASS*) ;;
      *) echo "gl_prescale proof $task c$condition: $result"; status=1 ;;
    esac
  done
done
if [ $status = 0 ]; then
  echo "gl_prescale proofs: every proof passed"
else
  echo "gl_prescale proofs: a proof failed"
fi
exit $status
