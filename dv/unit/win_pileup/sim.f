rtl/ery_pkg.sv
rtl/ery_menu_if.sv
rtl/ery_cal_if.sv
rtl/ery_win_if.sv
rtl/ery_rho_if.sv
rtl/ery_wsum_csa.sv
rtl/ery_win_sum.sv
rtl/ery_pileup.sv
rtl/chk/ery_stream_chk.sv
rtl/chk/ery_win_sum_chk.sv
rtl/chk/ery_pileup_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/win_pileup/tb_win_pileup.sv
