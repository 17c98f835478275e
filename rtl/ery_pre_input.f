rtl/ery_pkg.sv
rtl/ery_pre_pkg.sv
rtl/ery_pre_ctrl_if.sv
rtl/ery_pre_beat_if.sv
rtl/ery_link_timer.sv
rtl/ery_pre_input.sv
