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
status=0
for task in $tasks; do
  for condition in $conditions; do
    name="c$condition"
    sed "s/-G CHECKED=0 /-G CHECKED=$condition /" dv/formal/gl_prescale/gl_prescale.sby > "$out/$name.sby"
    if ! grep -q "CHECKED=$condition " "$out/$name.sby"; then
      echo "gl_prescale proof $task $name: the script names no condition"
      status=1
      continue
    fi
    echo "gl_prescale proof $task $name: running"
    if ! sby -f --prefix "$out/$name" "$out/$name.sby" "$task" > "$out/${name}_$task.log" 2>&1; then
      status=1
    fi

    # Count only a proof that finished with PASS
    result=$(cat "$out/${name}_$task/status" 2>/dev/null || echo "no status")
    echo "gl_prescale proof $task $name: $result"
    case "$result" in
      PASS*) ;;
      *) status=1 ;;
    esac
  done
done
if [ $status = 0 ]; then
  echo "gl_prescale proofs: every proof passed"
else
  echo "gl_prescale proofs: a proof failed"
fi
exit $status
