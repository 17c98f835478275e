rtl/chk/ery_stream_chk.sv
rtl/chk/ery_egamma_chk.sv
rtl/chk/ery_line_buf_chk.sv
rtl/chk/ery_link_rx_chk.sv
rtl/chk/ery_ram_rmw_chk.sv
rtl/chk/ery_ram_written_chk.sv
rtl/chk/ery_olr_chk.sv
rtl/chk/ery_pileup_chk.sv
rtl/chk/ery_readout_chk.sv
rtl/chk/ery_seed_chk.sv
rtl/chk/ery_sort_chk.sv
rtl/chk/ery_sums_chk.sv
rtl/chk/ery_tower_cal_chk.sv
rtl/chk/ery_win_sum_chk.sv
rtl/chk/ery_tau_chk.sv
rtl/chk/ery_lrjet_chk.sv
rtl/chk/ery_lrmerge_chk.sv
rtl/chk/ery_anomaly_chk.sv
rtl/chk/ery_apb_port_chk.sv
