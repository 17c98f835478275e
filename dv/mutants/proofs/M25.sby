# M25: the reset value of step never reaches the Ex and Ey results
[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top ery_sums_xy_miter ery_pkg.sv ery_trig_rom.sv ery_wsum_csa.sv ery_sums_xy.sv ery_sums_xy_mutant.sv ery_sums_xy_miter.sv
prep -top ery_sums_xy_miter

[files]
rtl/ery_pkg.sv
rtl/ery_trig_rom.sv
rtl/ery_wsum_csa.sv
rtl/ery_sums_xy.sv
build/mutants/M25/rtl/ery_sums_xy_mutant.sv
dv/mutants/proofs/ery_sums_xy_miter.sv
