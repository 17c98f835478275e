rtl/ery_pkg.sv
rtl/ery_gl_pkg.sv
rtl/ery_gl_regs_pkg.sv
rtl/ery_gl_menu_if.sv
rtl/ery_gl_ctrl_if.sv
rtl/ery_gl_beat_if.sv
rtl/ery_gl_xing_if.sv
rtl/ery_gl_list_if.sv
rtl/ery_gl_sum_if.sv
rtl/ery_gl_trig_if.sv
rtl/ery_gl_count_if.sv
rtl/ery_apb_req_if.sv
rtl/ery_link_timer.sv
rtl/ery_ro_counter.sv
rtl/ery_trig_rom.sv
rtl/ery_gl_cos_rom.sv
rtl/ery_gl_input.sv
rtl/ery_gl_rank.sv
rtl/ery_gl_sort.sv
rtl/ery_gl_cordic.sv
rtl/ery_gl_sums.sv
rtl/ery_gl_mass.sv
rtl/ery_gl_decide.sv
rtl/ery_gl_frame.sv
rtl/ery_apb_port.sv
rtl/ery_gl_regs.sv
rtl/ery_l1global.sv
