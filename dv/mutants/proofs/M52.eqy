# M52: reset value of the wait's objects entries, proved at the readout's ports

# Registers without a reset start at zero in both designs, so they start equal.
# The latency buffer RAM is read as a black box and everted: its inputs become outputs to
# prove, and its read data an input shared by both designs.
[gold]
read_slang --top ery_readout_ports --blackboxed-module ery_ram_1p rtl/ery_pkg.sv rtl/ery_regs_pkg.sv rtl/ery_ctrl_if.sv rtl/ery_menu_if.sv rtl/ery_ram_access_if.sv rtl/ery_score_if.sv rtl/ery_raw_if.sv rtl/ery_olr_if.sv rtl/ery_lrjet_if.sv rtl/ery_sorted_if.sv rtl/ery_sums_if.sv rtl/ery_ram_1p_model.sv rtl/ery_ram_1p.sv rtl/ery_ram_1r1w_model.sv rtl/ery_ram_1r1w.sv rtl/ery_ro_counter.sv rtl/ery_ro_counters.sv rtl/ery_ro_regfile.sv rtl/ery_ro_frame.sv rtl/ery_ro_latbuf.sv rtl/ery_ro_derand.sv rtl/ery_ro_spy.sv rtl/ery_ro_wait.sv rtl/ery_ro_hold.sv rtl/ery_readout.sv dv/mutants/proofs/ery_readout_ports.sv
prep -flatten -top ery_readout_ports
expose -evert ery_readout_ports/t:ery_ram_1p
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang --top ery_readout_ports --blackboxed-module ery_ram_1p rtl/ery_pkg.sv rtl/ery_regs_pkg.sv rtl/ery_ctrl_if.sv rtl/ery_menu_if.sv rtl/ery_ram_access_if.sv rtl/ery_score_if.sv rtl/ery_raw_if.sv rtl/ery_olr_if.sv rtl/ery_lrjet_if.sv rtl/ery_sorted_if.sv rtl/ery_sums_if.sv rtl/ery_ram_1p_model.sv rtl/ery_ram_1p.sv rtl/ery_ram_1r1w_model.sv rtl/ery_ram_1r1w.sv rtl/ery_ro_counter.sv rtl/ery_ro_counters.sv rtl/ery_ro_regfile.sv rtl/ery_ro_frame.sv rtl/ery_ro_latbuf.sv rtl/ery_ro_derand.sv rtl/ery_ro_spy.sv build/mutants/M52/rtl/ery_ro_wait.sv rtl/ery_ro_hold.sv rtl/ery_readout.sv dv/mutants/proofs/ery_readout_ports.sv
prep -flatten -top ery_readout_ports
expose -evert ery_readout_ports/t:ery_ram_1p
memory_map
opt_clean
setundef -init -zero

# Leave out the objects entries and the strobes that qualify them
[match ery_readout_ports]
nodefault
gold-nomatch u_readout.u_wait.objects_entry
gold-nomatch u_readout.u_wait.objects_due

# Match the ports and every other register
gold-match /[a-z0-9_]+/
gold-match /u_readout\.u_latbuf\.u_ram\.\w+/
gold-match /u_readout\.u_counters\..*\.count/
gold-match /u_readout\.u_derand\.(alloc|alloc_dropped|alloc_number|alloc_slot|busy|copied_ptr|copy_ptr|drop_pending|fetch_line|fetch_ptr|held_count|held_rd|held_wr|l1a_q|occupancy|out_event|queue_ptr|read_pending|settled|sub|taken|word_count|xing_start_q)/
gold-match /u_readout\.u_derand\.(event_base|event_dropped|event_number|event_slot|held_line)\[\d+\]/
gold-match /u_readout\.u_(derand|spy)\.u_ram\.u_model\.(mem\[\d+\]|rdata)/
gold-match /u_readout\.u_frame\.(active_menu_id|beat_index|building|eg_count|frame_menu_id|hold_\w+|jet_count|last_sums|lat_addr|lrj_count|out_last|out_switch|tau_count)/
gold-match /u_readout\.(u_latbuf\.)?(line_index|line_we)/
gold-match u_readout.u_latbuf.read_pending
gold-match /u_readout\.u_latbuf\.(copy_addr|copy_current|copy_keep|copy_line|copying|line_event|read_keep|slot_written)/
gold-match /u_readout\.u_regfile\.(busy_threshold|command|commit|l1_latency|menu_in_flight|spy_bcid|spy_rd_index|spy_rd_req|spy_wait)/
gold-match /u_readout\.u_wait\.(objects_egs|objects_jets|objects_sb|objects_write|sums_due|sums_entry|sums_oot|sums_sb|sums_sums|sums_write)/
gold-match /u_readout\.u_spy\.(arm_age|capturing|group_q|index_q|read_issued|read_valid|spy_armed|spy_done|sub_q)/

# Match the RAM's ports by name
[match ery_ram_1p]
gold-match /.*/

# Prove each matched net in one partition
[collect *]
join /.*/

[strategy pdr]
use sby
engine abc pdr
xprop off
