rtl/ery_pkg.sv
rtl/ery_menu_if.sv
rtl/ery_raw_if.sv
rtl/ery_cal_if.sv
rtl/ery_oot_if.sv
rtl/ery_wsum_csa.sv
rtl/ery_tower_cal.sv
