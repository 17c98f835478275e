-f rtl/ery_l1global.f
dv/tb/tb_vector_pkg.sv
dv/tb/tb_clock.sv
dv/tb/tb_watchdog.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_l1global.sv
