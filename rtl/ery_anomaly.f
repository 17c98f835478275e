rtl/ery_pkg.sv
rtl/ery_menu_if.sv
rtl/ery_cal_if.sv
rtl/ery_ram_access_if.sv
rtl/ery_score_if.sv
rtl/ery_ram_1p_model.sv
rtl/ery_ram_1p.sv
rtl/ery_ram_rmw.sv
rtl/ery_ram_shared.sv
rtl/ery_wsum_csa.sv
rtl/ery_anomaly.sv
