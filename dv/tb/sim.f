-f rtl/ery_l1calo.f
dv/tb/tb_vector_pkg.sv
dv/tb/tb_clock.sv
dv/tb/tb_timing.sv
dv/tb/tb_link.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_l1a_driver.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_busy_chk.sv
dv/tb/tb_port_chk.sv
dv/tb/tb_neighbour.sv
dv/tb/tb_harness.sv
dv/tb/tb_l1calo.sv
