rtl/ery_pkg.sv
rtl/ery_menu_if.sv
rtl/ery_olr_if.sv
rtl/ery_lrpiece_if.sv
rtl/ery_lrjet_if.sv
rtl/ery_sb_delay.sv
rtl/ery_wsum_csa.sv
rtl/ery_lrmerge_side.sv
rtl/ery_lrmerge.sv
rtl/chk/ery_lrmerge_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/lrmerge/tb_lrmerge.sv
