rtl/ery_pkg.sv
rtl/ery_menu_if.sv
rtl/ery_cal_if.sv
rtl/ery_oot_if.sv
rtl/ery_cand_if.sv
rtl/ery_sums_if.sv
rtl/ery_trig_rom.sv
rtl/ery_wsum_csa.sv
rtl/ery_sums_xy.sv
rtl/ery_sums_ht.sv
rtl/ery_sums.sv
