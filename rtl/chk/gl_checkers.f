rtl/chk/ery_gl_input_chk.sv
rtl/chk/ery_gl_sort_chk.sv
rtl/chk/ery_gl_sums_chk.sv
rtl/chk/ery_gl_decide_chk.sv
rtl/chk/ery_gl_frame_chk.sv
rtl/chk/ery_gl_regs_chk.sv
rtl/chk/ery_apb_port_chk.sv
