# M33: reset value of product_pair_first in the Ex and Ey accumulators

# Registers without a reset start at zero in both designs, so they start equal.
[gold]
read_slang --top ery_sums_xy rtl/ery_pkg.sv rtl/ery_trig_rom.sv rtl/ery_wsum_csa.sv rtl/ery_sums_xy.sv
prep -flatten -top ery_sums_xy
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang --top ery_sums_xy rtl/ery_pkg.sv rtl/ery_trig_rom.sv rtl/ery_wsum_csa.sv build/mutants/M33/rtl/ery_sums_xy.sv
prep -flatten -top ery_sums_xy
memory_map
opt_clean
setundef -init -zero

# Keep the step flags, their qualifiers and acc_base in one partition
# The clear of acc_base differs only until the first step of the next crossing, so the
# valid and first flags of every stage and the step counter must stay state of that
# partition rather than become shared cut points.
[match ery_sums_xy]
nodefault
gold-nomatch running
gold-nomatch step
gold-nomatch operand_valid
gold-nomatch operand_first
gold-nomatch product_pair_valid
gold-nomatch product_pair_first
gold-nomatch product_valid
gold-nomatch product_first
gold-nomatch lane_valid
gold-nomatch acc_base_x
gold-nomatch acc_base_y

# Leave the lane wires unmatched
gold-nomatch /lane_(column|cos|sin)/
gold-nomatch /reduced_(sum|carry)/

# Match the ports and every other register
# Cutting at the carry-save and product registers leaves each multiplier in a partition of
# its own, with the same logic on both sides.
gold-match /[a-z_]+/
gold-match /product_(sum|carry)_[xy]\[\d\]/
gold-match /product_[xy]\[\d\]/

[strategy pdr]
use sby
engine abc pdr
xprop off
