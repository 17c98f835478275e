rtl/ery_pkg.sv
rtl/ery_pre_pkg.sv
rtl/ery_pre_set_if.sv
rtl/ery_pre_beat_if.sv
rtl/ery_pre_result_if.sv
rtl/ery_wsum_csa.sv
rtl/ery_pre_taps.sv
rtl/ery_pre_peak.sv
rtl/ery_pre_product.sv
rtl/ery_pre_lane.sv
syn/top/ery_pre_lane_zero.sv
