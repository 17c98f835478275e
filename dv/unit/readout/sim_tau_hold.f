rtl/ery_pkg.sv
rtl/ery_sorted_if.sv
rtl/ery_ro_hold.sv
dv/tb/tb_watchdog.sv
dv/unit/readout/tb_ro_tau_hold.sv
