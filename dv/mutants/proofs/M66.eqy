# M66: reset value of the crossing's first flag, at the input queue and the frame builder

# Registers without a reset start at zero in both designs, so they start equal.
[gold]
read_slang --top ery_gl_input_frame_ports --unroll-limit 1000000 rtl/ery_pkg.sv rtl/ery_gl_pkg.sv rtl/ery_gl_ctrl_if.sv rtl/ery_gl_menu_if.sv rtl/ery_gl_beat_if.sv rtl/ery_gl_xing_if.sv rtl/ery_gl_list_if.sv rtl/ery_gl_sum_if.sv rtl/ery_gl_trig_if.sv rtl/ery_gl_count_if.sv rtl/ery_link_timer.sv rtl/ery_gl_input.sv rtl/ery_gl_frame.sv dv/mutants/proofs/ery_gl_input_frame_ports.sv
prep -flatten -top ery_gl_input_frame_ports
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang --top ery_gl_input_frame_ports --unroll-limit 1000000 rtl/ery_pkg.sv rtl/ery_gl_pkg.sv rtl/ery_gl_ctrl_if.sv rtl/ery_gl_menu_if.sv rtl/ery_gl_beat_if.sv rtl/ery_gl_xing_if.sv rtl/ery_gl_list_if.sv rtl/ery_gl_sum_if.sv rtl/ery_gl_trig_if.sv rtl/ery_gl_count_if.sv rtl/ery_link_timer.sv build/mutants/M66/rtl/ery_gl_input.sv rtl/ery_gl_frame.sv dv/mutants/proofs/ery_gl_input_frame_ports.sv
prep -flatten -top ery_gl_input_frame_ports
memory_map
opt_clean
setundef -init -zero

# Leave the crossing's first flag and its start strobe, so that both fall into the partitions
# of the stored entries with their resets on both sides. A matched start would be a free cut
# point, and the flag differs in reset and the cycle after it.
[match ery_gl_input_frame_ports]
gold-nomatch /xing\.first/
gold-nomatch /xing\.start/

# Prove each matched net in one partition
[collect *]
join /.*/

# Stop a partition after 300 s, so an undecided one fails the proof
[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 300
