-f dv/tb/sim.f
dv/tb/tb_ring.sv
