-f dv/tb/ring.f
-f rtl/ery_l1global.f
dv/tb/tb_chip.sv
