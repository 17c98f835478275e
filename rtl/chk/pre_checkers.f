rtl/chk/ery_pre_lane_chk.sv
rtl/chk/ery_pre_regs_chk.sv
rtl/chk/ery_pre_spy_chk.sv
rtl/chk/ery_pre_input_chk.sv
rtl/chk/ery_pre_frame_chk.sv
rtl/chk/ery_apb_port_chk.sv
