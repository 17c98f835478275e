rtl/ery_pkg.sv
rtl/ery_gl_pkg.sv
rtl/ery_gl_menu_if.sv
rtl/ery_gl_beat_if.sv
rtl/ery_gl_list_if.sv
rtl/ery_gl_sum_if.sv
rtl/ery_trig_rom.sv
rtl/ery_gl_cordic.sv
rtl/ery_gl_sums.sv
rtl/chk/ery_gl_sums_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/gl_cordic/tb_gl_cordic_ref_pkg.sv
dv/unit/gl_sums/tb_gl_sums.sv
