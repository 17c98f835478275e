rtl/ery_pkg.sv
rtl/ery_gl_pkg.sv
rtl/ery_gl_cordic.sv
dv/tb/tb_watchdog.sv
dv/unit/gl_cordic/tb_gl_cordic_ref_pkg.sv
dv/unit/gl_cordic/tb_gl_cordic.sv
dv/unit/gl_cordic/tb_gl_cordic_met.sv
dv/unit/gl_cordic/tb_gl_cordic_mht.sv
