rtl/ery_pkg.sv
rtl/ery_gl_rank.sv
dv/tb/tb_watchdog.sv
dv/unit/gl_sort/tb_gl_rank.sv
dv/unit/gl_sort/tb_gl_rank_tops.sv
