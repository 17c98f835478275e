# Link frames of the preprocessor's input and frame units against the expected crossings
[tasks]
frames_bmc bmc
frames_cover cover

[options]
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 25

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --top fv_pre_frames ery_pkg.sv ery_pre_pkg.sv ery_pre_ctrl_if.sv ery_pre_set_if.sv ery_pre_beat_if.sv ery_pre_result_if.sv ery_pre_count_if.sv ery_link_timer.sv ery_link_crc.sv ery_pre_input.sv ery_pre_frame.sv fv_pre_frames.sv
hierarchy -top fv_pre_frames
flatten
prep -top fv_pre_frames
opt -full
opt_clean

[files]
rtl/ery_pkg.sv
rtl/ery_pre_pkg.sv
rtl/ery_pre_ctrl_if.sv
rtl/ery_pre_set_if.sv
rtl/ery_pre_beat_if.sv
rtl/ery_pre_result_if.sv
rtl/ery_pre_count_if.sv
rtl/ery_link_timer.sv
rtl/ery_link_crc.sv
rtl/ery_pre_input.sv
rtl/ery_pre_frame.sv
dv/formal/pre_frames/fv_pre_frames.sv
