-f dv/tb/ring.f
-f rtl/chk/checkers.f
