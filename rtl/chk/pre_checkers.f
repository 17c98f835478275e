rtl/chk/ery_pre_input_chk.sv
rtl/chk/ery_pre_frame_chk.sv
