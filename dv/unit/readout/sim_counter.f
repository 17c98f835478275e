rtl/ery_ro_counter.sv
dv/unit/readout/tb_ro_counter.sv
