rtl/ery_pkg.sv
rtl/ery_pre_pkg.sv
rtl/ery_pre_regs_pkg.sv
rtl/ery_pre_ctrl_if.sv
rtl/ery_pre_set_if.sv
rtl/ery_pre_beat_if.sv
rtl/ery_pre_result_if.sv
rtl/ery_pre_count_if.sv
rtl/ery_pre_spy_if.sv
rtl/ery_apb_req_if.sv
rtl/ery_link_timer.sv
rtl/ery_link_crc.sv
rtl/ery_ro_counter.sv
rtl/ery_ram_1p_model.sv
rtl/ery_ram_1p.sv
rtl/ery_pre_input.sv
rtl/ery_wsum_csa.sv
rtl/ery_pre_taps.sv
rtl/ery_pre_peak.sv
rtl/ery_pre_product.sv
rtl/ery_pre_lane.sv
rtl/ery_pre_frame.sv
rtl/ery_pre_spy.sv
rtl/ery_apb_port.sv
rtl/ery_pre_regs.sv
rtl/ery_l1pre.sv
