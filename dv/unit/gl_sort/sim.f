rtl/ery_pkg.sv
rtl/ery_gl_pkg.sv
rtl/ery_gl_menu_if.sv
rtl/ery_gl_beat_if.sv
rtl/ery_gl_list_if.sv
rtl/ery_gl_rank.sv
rtl/ery_gl_sort.sv
rtl/chk/ery_gl_sort_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/gl_sort/tb_gl_sort.sv
