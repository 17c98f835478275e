rtl/chk/ery_pre_lane_chk.sv
