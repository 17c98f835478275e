dv/coverage/cover_global.sv
