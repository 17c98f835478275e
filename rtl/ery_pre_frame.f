rtl/ery_pkg.sv
rtl/ery_pre_pkg.sv
rtl/ery_pre_set_if.sv
rtl/ery_pre_beat_if.sv
rtl/ery_pre_result_if.sv
rtl/ery_pre_count_if.sv
rtl/ery_link_crc.sv
rtl/ery_pre_frame.sv
