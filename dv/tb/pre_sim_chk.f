-f dv/tb/pre_sim.f
-f rtl/chk/pre_checkers.f
