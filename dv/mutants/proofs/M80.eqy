# M80: reset value of the sums stage's menu select, at the condition unit

# Registers without a reset start at zero in both designs, so they start equal.
# The dijet mass does not read the sums stage, so it is read as a black box and everted: its
# inputs become outputs to prove, and its results inputs shared by both designs.
[gold]
read_slang --top ery_gl_decide_ports --unroll-limit 1000000 --blackboxed-module ery_gl_mass rtl/ery_pkg.sv rtl/ery_gl_pkg.sv rtl/ery_gl_regs_pkg.sv rtl/ery_gl_menu_if.sv rtl/ery_gl_list_if.sv rtl/ery_gl_sum_if.sv rtl/ery_gl_trig_if.sv rtl/ery_gl_cos_rom.sv rtl/ery_gl_mass.sv rtl/ery_gl_decide.sv dv/mutants/proofs/ery_gl_decide_ports.sv
prep -flatten -top ery_gl_decide_ports
expose -evert ery_gl_decide_ports/t:ery_gl_mass
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang --top ery_gl_decide_ports --unroll-limit 1000000 --blackboxed-module ery_gl_mass rtl/ery_pkg.sv rtl/ery_gl_pkg.sv rtl/ery_gl_regs_pkg.sv rtl/ery_gl_menu_if.sv rtl/ery_gl_list_if.sv rtl/ery_gl_sum_if.sv rtl/ery_gl_trig_if.sv rtl/ery_gl_cos_rom.sv rtl/ery_gl_mass.sv build/mutants/M80/rtl/ery_gl_decide.sv dv/mutants/proofs/ery_gl_decide_ports.sv
prep -flatten -top ery_gl_decide_ports
expose -evert ery_gl_decide_ports/t:ery_gl_mass
memory_map
opt_clean
setundef -init -zero

# Leave the sums stage's select, the menu it picks out and the stage's input valid, so that
# they fall into the partitions of the stored pass bits with their loads and resets on both
# sides. A matched valid would be a free cut point, and the select differs from reset until
# the first ring sums arrive.
[match ery_gl_decide_ports]
gold-nomatch /u_decide\.sum_select.*/
gold-nomatch /u_decide\.sum_menu.*/
gold-nomatch /u_decide\.sum_in_valid.*/

# Match the mass unit's ports by name
[match ery_gl_mass]
gold-match /.*/

# Prove each matched net in one partition
[collect *]
join /.*/

# Stop a partition after 300 s, so an undecided one fails the proof
[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 300
