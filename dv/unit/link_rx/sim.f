-f rtl/ery_link_rx.f
rtl/chk/ery_stream_chk.sv
rtl/chk/ery_link_rx_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/link_rx/tb_link_rx_model.sv
dv/unit/link_rx/tb_link_rx.sv
