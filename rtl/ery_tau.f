rtl/ery_pkg.sv
rtl/ery_menu_if.sv
rtl/ery_hood_if.sv
rtl/ery_win_if.sv
rtl/ery_rho_if.sv
rtl/ery_cand_if.sv
rtl/ery_wsum_csa.sv
rtl/ery_sb_delay.sv
rtl/ery_tau.sv
