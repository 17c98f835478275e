rtl/ery_pkg.sv
rtl/ery_menu_if.sv
rtl/ery_olr_if.sv
rtl/ery_lrpiece_if.sv
rtl/ery_lrjet_if.sv
rtl/ery_sb_delay.sv
rtl/ery_wsum_csa.sv
rtl/ery_lrmerge_side.sv
rtl/ery_lrmerge.sv
