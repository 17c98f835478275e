dv/coverage/cover_points.sv
dv/coverage/cover_anomaly.sv
dv/coverage/cover_ram.sv
