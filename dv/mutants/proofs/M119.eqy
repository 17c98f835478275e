# M119: reset value of the spy's read part, at the spy's ports

# Registers without a reset start at zero in both designs, so they start equal.
# The spy RAM is read as a black box and everted: its inputs become outputs to prove, and its
# read data an input shared by both designs.
[gold]
read_slang --top ery_pre_spy_ports --blackboxed-module ery_ram_1p rtl/ery_pkg.sv rtl/ery_pre_pkg.sv rtl/ery_pre_beat_if.sv rtl/ery_pre_spy_if.sv rtl/ery_ram_1p_model.sv rtl/ery_ram_1p.sv rtl/ery_pre_spy.sv dv/mutants/proofs/ery_pre_spy_ports.sv
prep -flatten -top ery_pre_spy_ports
expose -evert ery_pre_spy_ports/t:ery_ram_1p
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang --top ery_pre_spy_ports --blackboxed-module ery_ram_1p rtl/ery_pkg.sv rtl/ery_pre_pkg.sv rtl/ery_pre_beat_if.sv rtl/ery_pre_spy_if.sv rtl/ery_ram_1p_model.sv rtl/ery_ram_1p.sv build/mutants/M119/rtl/ery_pre_spy.sv dv/mutants/proofs/ery_pre_spy_ports.sv
prep -flatten -top ery_pre_spy_ports
expose -evert ery_pre_spy_ports/t:ery_ram_1p
memory_map
opt_clean
setundef -init -zero

# Leave out the read part with its qualifiers, the pending read, its taking and its answer
# strobe, so that they fall into the partition of the read data with their resets on both sides
[match ery_pre_spy_ports]
gold-nomatch /u_spy\.(read_part|read_pending|read_now|read_zero|reading)/

# Match the RAM's ports by name
[match ery_ram_1p]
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
