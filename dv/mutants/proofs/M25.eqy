# M25: reset value of step in the Ex and Ey accumulators

# Registers without a reset start at zero in both designs, so they start equal.
[gold]
read_slang --top ery_sums_xy rtl/ery_pkg.sv rtl/ery_trig_rom.sv rtl/ery_wsum_csa.sv rtl/ery_sums_xy.sv
prep -flatten -top ery_sums_xy
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang --top ery_sums_xy rtl/ery_pkg.sv rtl/ery_trig_rom.sv rtl/ery_wsum_csa.sv build/mutants/M25/rtl/ery_sums_xy.sv
prep -flatten -top ery_sums_xy
memory_map
opt_clean
setundef -init -zero

# Keep the counter and the operand pipeline in one partition
[match *]
gold-nomatch step
gold-nomatch running
gold-nomatch g_lane*
gold-nomatch lane_*
gold-nomatch operand_*
gold-nomatch product_*

[strategy pdr]
use sby
engine abc pdr
xprop off

# The accumulators hold the multipliers, which word-level induction handles better
[strategy induction]
use sby
engine smtbmc bitwuzla
depth 24
xprop off
pin ery_sums_xy.acc_x
pin ery_sums_xy.acc_y
