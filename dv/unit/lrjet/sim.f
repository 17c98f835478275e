rtl/ery_pkg.sv
rtl/ery_menu_if.sv
rtl/ery_olr_if.sv
rtl/ery_lrpiece_if.sv
rtl/ery_sb_delay.sv
rtl/ery_wsum_csa.sv
rtl/ery_lrjet.sv
rtl/chk/ery_lrjet_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/lrjet/tb_lrjet.sv
