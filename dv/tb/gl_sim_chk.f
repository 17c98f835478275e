-f dv/tb/gl_sim.f
-f rtl/chk/gl_checkers.f
