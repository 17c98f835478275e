rtl/ery_pkg.sv
rtl/ery_ram_access_if.sv
rtl/ery_ram_1p_model.sv
rtl/ery_ram_1p.sv
rtl/ery_ram_rmw.sv
rtl/ery_ram_shared.sv
rtl/chk/ery_ram_rmw_chk.sv
rtl/chk/ery_ram_written_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/ram/tb_ram_shared.sv
dv/unit/ram/tb_ram_table.sv
dv/unit/ram/tb_ram_weight.sv
