rtl/ery_pkg.sv
rtl/ery_pre_pkg.sv
rtl/ery_pre_ctrl_if.sv
rtl/ery_pre_set_if.sv
rtl/ery_pre_beat_if.sv
rtl/ery_pre_result_if.sv
rtl/ery_pre_count_if.sv
rtl/ery_link_timer.sv
rtl/ery_link_crc.sv
rtl/ery_pre_input.sv
rtl/ery_pre_frame.sv
rtl/chk/ery_pre_input_chk.sv
rtl/chk/ery_pre_frame_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/pre_frame/tb_pre_frame.sv
