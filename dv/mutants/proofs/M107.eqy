# M107: reset value of the frame unit's good flag of the frame being sent, at its ports

# Registers without a reset start at zero in both designs, so they start equal.
[gold]
read_slang --top ery_pre_frame_ports --unroll-limit 1000000 rtl/ery_pkg.sv rtl/ery_pre_pkg.sv rtl/ery_pre_set_if.sv rtl/ery_pre_beat_if.sv rtl/ery_pre_result_if.sv rtl/ery_pre_count_if.sv rtl/ery_link_crc.sv rtl/ery_pre_frame.sv dv/mutants/proofs/ery_pre_frame_ports.sv
prep -flatten -top ery_pre_frame_ports
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang --top ery_pre_frame_ports --unroll-limit 1000000 rtl/ery_pkg.sv rtl/ery_pre_pkg.sv rtl/ery_pre_set_if.sv rtl/ery_pre_beat_if.sv rtl/ery_pre_result_if.sv rtl/ery_pre_count_if.sv rtl/ery_link_crc.sv build/mutants/M107/rtl/ery_pre_frame.sv dv/mutants/proofs/ery_pre_frame_ports.sv
prep -flatten -top ery_pre_frame_ports
memory_map
opt_clean
setundef -init -zero

# Leave out the good flag, the sending flag that qualifies it and the words and CRCs built from
# the payload, so that they fall into the partitions of the link outputs and the CRC registers
# with their resets on both sides
[match ery_pre_frame_ports]
gold-nomatch /u_frame\.(good_q|sending_q|word_valid|trailer|payload|core_word|halo_word|core_crc_next|halo_crc_next)$/
gold-nomatch /u_frame\.u_(core|halo)_crc\..*/

# Prove each matched net in one partition
[collect *]
join /.*/

# Stop a partition after 300 s, so an undecided one fails the proof
[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 300
