#!/usr/bin/env bash
# Equivalence of a mutant with the product at the ports of a cut
#
# tools/eq_mutant.sh TOP GOLD_LIST GATE_LIST WORK_DIR BUDGET_S [BOX...]
set -euo pipefail

top=$1
gold_list=$(realpath "$2")
gate_list=$(realpath "$3")
work=$(realpath -m "$4")
budget=$5
shift 5
boxes=("$@")
root=$(cd "$(dirname "$0")/.." && pwd)

# Lay out the inputs one folder below the working folder
rm -rf "$work"
mkdir -p "$work/in"
echo "eq: $top, $gate_list against $gold_list"

# Write the product as the reference
box_args=()
for box in "${boxes[@]}"; do
  box_args+=(--blackbox "$box")
done
(cd "$root" && gatesyn ref --top "$top" "${box_args[@]}" --ignore-assertions -f "$gold_list" \
  --findings "$work/in/gold.found" -o "$work/in/gold.v") > "$work/gold.log" 2>&1 || {
  tail -5 "$work/gold.log"
  echo "eq: $top reference not written"
  exit 4
}

# Write the mutant as single-bit cells, the boxes without parameters
# The checker takes no x in a candidate, so its constant x bits are written as 0. The reference
# keeps its x bits, and under golden_x free the mutant must agree for every value they take.
slang_boxes=""
unset_params=""
for box in "${boxes[@]}"; do
  slang_boxes+=" --blackboxed-module $box"
  unset_params+="setparam -unset DEPTH -unset WIDTH -unset ADDR_W t:$box"$'\n'
done
cat > "$work/gate.ys" <<SCRIPT
read_slang --top $top --unroll-limit 1000000$slang_boxes $(grep -v '^\s*$' "$gate_list" | tr '\n' ' ')
prep -flatten -top $top
$unset_params
memory_map
opt_clean
techmap
setundef -zero
opt_clean
write_verilog -noattr -noexpr $work/in/gate.v
SCRIPT
(cd "$root" && yosys -q -l "$work/gate.log" "$work/gate.ys") > /dev/null 2>&1 || {
  tail -5 "$work/gate.log"
  echo "eq: $top mutant not written"
  exit 4
}

# Write the job: both designs from one reset cycle on, every input free after it
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/gold.v', 'in/gold.v.boxes']
  - ['in/gate.v', 'in/gold.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
mode: reset
reset: {rst_n: 0}
reset_cycles: 1
golden_x: free
coarse_cells: true
fine_cells: both
clock: ['clk']
report_json: 'report.json'
log_file: 'eq.log'
budget_wall_s: $budget
JOB

# Prove
start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/eqcheck.out" 2>&1 || status=$?
grep -E "Verdict" "$work/eqcheck.out" | tail -1 | sed 's/^.*\] //' || true
echo "eq: $top exit $status after $(( $(date +%s) - start )) s"
exit "$status"
