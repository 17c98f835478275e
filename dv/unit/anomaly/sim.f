-f rtl/ery_anomaly.f
rtl/chk/ery_anomaly_chk.sv
rtl/chk/ery_ram_rmw_chk.sv
rtl/chk/ery_ram_written_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/anomaly/tb_anomaly.sv
