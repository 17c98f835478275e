# M57: reset value of the pileup stage's enable, at the pileup and the jet seed finder

# Registers without a reset start at zero in both designs, so they start equal.
[gold]
read_slang --top ery_pileup_seed_ports rtl/ery_pkg.sv rtl/ery_menu_if.sv rtl/ery_cal_if.sv rtl/ery_win_if.sv rtl/ery_rho_if.sv rtl/ery_hood_if.sv rtl/ery_cand_if.sv rtl/ery_wsum_csa.sv rtl/ery_sb_delay.sv rtl/ery_pileup.sv rtl/ery_seed.sv dv/mutants/proofs/ery_pileup_seed_ports.sv 
prep -flatten -top ery_pileup_seed_ports
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang --top ery_pileup_seed_ports rtl/ery_pkg.sv rtl/ery_menu_if.sv rtl/ery_cal_if.sv rtl/ery_win_if.sv rtl/ery_rho_if.sv rtl/ery_hood_if.sv rtl/ery_cand_if.sv rtl/ery_wsum_csa.sv rtl/ery_sb_delay.sv build/mutants/M57/rtl/ery_pileup.sv rtl/ery_seed.sv dv/mutants/proofs/ery_pileup_seed_ports.sv
prep -flatten -top ery_pileup_seed_ports
memory_map
opt_clean
setundef -init -zero

# Leave out the enable, the jet ET and the seed finder's quad pipeline and sideband, which
# carry the fault until the sideband shows it invalid
[match ery_pileup_seed_ports]
nodefault
gold-match /[a-z0-9_]+/
gold-match /u_pileup\.(?!enable_pileup$|jet_value$|jet_next$)\w+/
gold-match /u_seed\.(seed|tower_et|window_size|seed_thr|jet_thr|row_equal)/

# Prove each matched net in one partition
[collect *]
join /.*/

[strategy pdr]
use sby
engine abc pdr
xprop off

# The candidate outputs carry the fault through the quad pipeline, so PDR learns one clause a
# bit. Induction over more cycles than the pipeline from the enable to the items decides them.
[strategy induction]
use sby
engine smtbmc bitwuzla
depth 16
xprop off
pin ery_pileup_seed_ports.cand_item
pin ery_pileup_seed_ports.cand_key
