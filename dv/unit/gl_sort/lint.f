rtl/ery_pkg.sv
rtl/ery_gl_pkg.sv
rtl/ery_gl_menu_if.sv
rtl/ery_gl_beat_if.sv
rtl/ery_gl_list_if.sv
rtl/ery_gl_rank.sv
rtl/ery_gl_sort.sv
dv/unit/gl_sort/gl_sort_lint.sv
