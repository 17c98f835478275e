dv/coverage/cover_pre.sv
