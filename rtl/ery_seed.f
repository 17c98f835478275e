rtl/ery_pkg.sv
rtl/ery_menu_if.sv
rtl/ery_hood_if.sv
rtl/ery_win_if.sv
rtl/ery_cand_if.sv
rtl/ery_sb_delay.sv
rtl/ery_seed.sv
