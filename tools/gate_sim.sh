#!/usr/bin/env bash
# Simulation of a synthesized top netlist from unknown state
#
# tools/gate_sim.sh NETLIST BUILD_DIR TEST [CASE_DIR]
#   TEST is reset_x (syn/sim/ery_reset_x_tb.sv) or top (dv/tb/tb_l1calo.sv with +case=CASE_DIR)
#   on the block, gl_reset_x (syn/sim/ery_gl_reset_x_tb.sv) or gl_top (dv/tb/tb_l1global.sv
#   with +glcase=CASE_DIR) on the global stage, or pre_reset_x (syn/sim/ery_pre_reset_x_tb.sv)
#   or pre_top (dv/tb/tb_l1pre.sv with +precase=CASE_DIR) on the preprocessor
set -euo pipefail

netlist=$(realpath "$1")
build=$(realpath -m "$2")
test=$3
case_dir=${4:-}
root=$(cd "$(dirname "$0")/.." && pwd)
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

mkdir -p "$build"
list="$build/$test.f"

# Netlist, cell and macro models in place of the RTL
{
  echo rtl/ery_pkg.sv
  echo rtl/ery_regs_pkg.sv
  if [[ $test == gl_* ]]; then
    echo rtl/ery_gl_pkg.sv
    echo rtl/ery_gl_regs_pkg.sv
  fi
  if [[ $test == pre_* ]]; then
    echo rtl/ery_pre_pkg.sv
    echo rtl/ery_pre_regs_pkg.sv
  fi
  ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v"
  ls "$root"/syn/sim/fake*.sv
  echo "$netlist"
} > "$list"

case $test in
  reset_x)
    echo syn/sim/ery_reset_x_tb.sv >> "$list"
    top=ery_reset_x_tb
    plusargs=()
    ;;
  top)
    grep -v '^-f rtl/ery_l1calo.f' "$root/dv/tb/sim.f" >> "$list"
    top=tb_l1calo
    plusargs=("+case=$case_dir")
    ;;
  gl_reset_x)
    echo syn/sim/ery_gl_reset_x_tb.sv >> "$list"
    top=ery_gl_reset_x_tb
    plusargs=()
    ;;
  gl_top)
    grep -v '^-f rtl/ery_l1global.f' "$root/dv/tb/gl_sim.f" >> "$list"
    top=tb_l1global
    plusargs=("+glcase=$case_dir")
    ;;
  pre_reset_x)
    echo syn/sim/ery_pre_reset_x_tb.sv >> "$list"
    top=ery_pre_reset_x_tb
    plusargs=()
    ;;
  pre_top)
    grep -v '^-f rtl/ery_l1pre.f' "$root/dv/tb/pre_sim.f" >> "$list"
    top=tb_l1pre
    plusargs=("+precase=$case_dir")
    ;;
  *)
    echo "gate_sim: unknown test $test" >&2
    exit 2
    ;;
esac

echo "gate_sim: $test on $netlist"
start=$(date +%s)
status=0
(cd "$root" && poppy sim --threads 1 -nospecify -f "$list" --top "$top" --seed 1 "${plusargs[@]}") \
  > "$build/$test.log" 2>&1 || status=$?
tail -3 "$build/$test.log"
if [[ $status -eq 0 ]] && ! grep -q '^TEST PASSED' "$build/$test.log"; then
  echo "gate_sim: no TEST PASSED line" >&2
  status=1
fi
echo "gate_sim: $test exit $status after $(( $(date +%s) - start )) s"
exit "$status"
