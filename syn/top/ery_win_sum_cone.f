rtl/ery_pkg.sv
rtl/ery_menu_if.sv
rtl/ery_cal_if.sv
rtl/ery_win_if.sv
rtl/ery_wsum_csa.sv
rtl/ery_win_sum.sv
syn/top/ery_win_sum_cone.sv
