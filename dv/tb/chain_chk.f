-f dv/tb/chain.f
-f rtl/chk/checkers.f
-f rtl/chk/pre_checkers.f
