-f rtl/ery_anomaly.f
dv/tb/tb_watchdog.sv
dv/unit/anomaly/tb_anomaly.sv
