rtl/ery_pkg.sv
rtl/ery_ro_counter.sv
dv/tb/tb_watchdog.sv
dv/unit/readout/tb_ro_counter.sv
