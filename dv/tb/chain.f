-f dv/tb/sim.f
-f rtl/ery_l1pre.f
dv/tb/tb_pre_pkg.sv
dv/tb/tb_watchdog.sv
dv/tb/tb_pre_adc.sv
dv/tb/tb_pre_link_chk.sv
dv/tb/tb_pre_unit.sv
dv/tb/tb_chain.sv
