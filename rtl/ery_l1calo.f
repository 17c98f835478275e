rtl/ery_pkg.sv
rtl/ery_regs_pkg.sv
rtl/ery_cal_if.sv
rtl/ery_oot_if.sv
rtl/ery_cand_if.sv
rtl/ery_ctrl_if.sv
rtl/ery_hood_if.sv
rtl/ery_menu_if.sv
rtl/ery_olr_if.sv
rtl/ery_lrpiece_if.sv
rtl/ery_lrjet_if.sv
rtl/ery_raw_if.sv
rtl/ery_sorted_if.sv
rtl/ery_sums_if.sv
rtl/ery_ram_access_if.sv
rtl/ery_apb_req_if.sv
rtl/ery_score_if.sv
rtl/ery_win_if.sv
rtl/ery_rho_if.sv
rtl/ery_ram_1r1w_model.sv
rtl/ery_ram_1r1w.sv
rtl/ery_link_crc.sv
rtl/ery_link_timer.sv
rtl/ery_link_lane.sv
rtl/ery_link_read.sv
rtl/ery_link_rx.sv
rtl/ery_tower_cal.sv
rtl/ery_line_buf.sv
rtl/ery_wsum_csa.sv
rtl/ery_win_sum.sv
rtl/ery_pileup.sv
rtl/ery_sb_delay.sv
rtl/ery_seed.sv
rtl/ery_egamma.sv
rtl/ery_tau.sv
rtl/ery_sort_rank.sv
rtl/ery_sort_merge.sv
rtl/ery_sort_core.sv
rtl/ery_sort.sv
rtl/ery_ram_1p_model.sv
rtl/ery_ram_1p.sv
rtl/ery_ram_rmw.sv
rtl/ery_ram_shared.sv
rtl/ery_olr_match.sv
rtl/ery_olr_compact.sv
rtl/ery_olr.sv
rtl/ery_lrjet.sv
rtl/ery_lrmerge_side.sv
rtl/ery_lrmerge.sv
rtl/ery_trig_rom.sv
rtl/ery_sums_xy.sv
rtl/ery_sums_ht.sv
rtl/ery_sums.sv
rtl/ery_anomaly.sv
rtl/ery_ro_counter.sv
rtl/ery_ro_counters.sv
rtl/ery_apb_port.sv
rtl/ery_ro_regfile.sv
rtl/ery_ro_wait.sv
rtl/ery_ro_hold.sv
rtl/ery_ro_frame.sv
rtl/ery_ro_latbuf.sv
rtl/ery_ro_derand.sv
rtl/ery_ro_spy.sv
rtl/ery_readout.sv
rtl/ery_l1calo.sv
