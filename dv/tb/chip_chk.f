-f dv/tb/chip.f
-f rtl/chk/checkers.f
-f rtl/chk/gl_checkers.f
-f dv/coverage/cover_gl.f
