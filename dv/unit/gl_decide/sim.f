rtl/ery_pkg.sv
rtl/ery_gl_pkg.sv
rtl/ery_gl_regs_pkg.sv
rtl/ery_gl_menu_if.sv
rtl/ery_gl_list_if.sv
rtl/ery_gl_sum_if.sv
rtl/ery_gl_trig_if.sv
rtl/ery_gl_cos_rom.sv
rtl/ery_gl_mass.sv
rtl/ery_gl_decide.sv
rtl/chk/ery_gl_decide_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/gl_decide/tb_gl_decide.sv
