rtl/ery_pkg.sv
rtl/ery_pre_pkg.sv
rtl/ery_pre_regs_pkg.sv
rtl/ery_pre_ctrl_if.sv
rtl/ery_pre_set_if.sv
rtl/ery_pre_beat_if.sv
rtl/ery_pre_count_if.sv
rtl/ery_pre_spy_if.sv
rtl/ery_apb_req_if.sv
rtl/ery_ro_counter.sv
rtl/ery_ram_1p_model.sv
rtl/ery_ram_1p.sv
rtl/ery_apb_port.sv
rtl/ery_pre_spy.sv
rtl/ery_pre_regs.sv
rtl/chk/ery_pre_regs_chk.sv
rtl/chk/ery_pre_spy_chk.sv
dv/tb/tb_clock.sv
dv/tb/tb_watchdog.sv
dv/tb/tb_apb_master.sv
dv/unit/pre_regs/tb_pre_regs.sv
