# Crossing queue of the global input, every FRAME_DELAY sequence
[tasks]
queue_prove prove
queue_cover cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_gl_input ery_pkg.sv ery_gl_pkg.sv ery_gl_menu_if.sv ery_gl_ctrl_if.sv ery_gl_beat_if.sv ery_gl_xing_if.sv ery_link_timer.sv ery_gl_input.sv fv_gl_input.sv
hierarchy -top fv_gl_input
flatten
prep -top fv_gl_input
opt -full
opt_clean

[files]
rtl/ery_pkg.sv
rtl/ery_gl_pkg.sv
rtl/ery_gl_menu_if.sv
rtl/ery_gl_ctrl_if.sv
rtl/ery_gl_beat_if.sv
rtl/ery_gl_xing_if.sv
rtl/ery_link_timer.sv
rtl/ery_gl_input.sv
dv/formal/gl_input/fv_gl_input.sv
