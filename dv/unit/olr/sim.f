rtl/ery_pkg.sv
rtl/ery_menu_if.sv
rtl/ery_sorted_if.sv
rtl/ery_ram_access_if.sv
rtl/ery_olr_if.sv
rtl/ery_ram_1p_model.sv
rtl/ery_ram_1p.sv
rtl/ery_ram_rmw.sv
rtl/ery_ram_shared.sv
rtl/ery_olr_match.sv
rtl/ery_olr_compact.sv
rtl/ery_olr.sv
rtl/chk/ery_olr_chk.sv
rtl/chk/ery_ram_rmw_chk.sv
rtl/chk/ery_ram_written_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/olr/tb_olr.sv
