rtl/ery_pkg.sv
rtl/ery_ro_counter.sv
dv/unit/readout/tb_ro_counter.sv
