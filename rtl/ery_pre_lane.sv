// Preprocessor lane

module ery_pre_lane
  import ery_pkg::*;
  import ery_pre_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic clk,
    input logic rst_n,

    ery_pre_set_if.unit    settings,
    ery_pre_beat_if.sink   beats,
    ery_pre_result_if.lane result
);

endmodule
