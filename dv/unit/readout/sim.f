rtl/ery_pkg.sv
rtl/ery_regs_pkg.sv
rtl/ery_ctrl_if.sv
rtl/ery_menu_if.sv
rtl/ery_ram_access_if.sv
rtl/ery_apb_req_if.sv
rtl/ery_score_if.sv
rtl/ery_raw_if.sv
rtl/ery_olr_if.sv
rtl/ery_lrjet_if.sv
rtl/ery_sorted_if.sv
rtl/ery_sums_if.sv
rtl/ery_ram_1p_model.sv
rtl/ery_ram_1p.sv
rtl/ery_ram_1r1w_model.sv
rtl/ery_ram_1r1w.sv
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
rtl/chk/ery_readout_chk.sv
rtl/chk/ery_apb_port_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/readout/tb_readout.sv
