// Preprocessor lane 0 with flat result ports

module ery_pre_lane_zero
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ery_pre_set_if.unit  settings,
    ery_pre_beat_if.sink beats,

    // Results of lane 0
    output logic                result_valid,
    output logic [PRE_ET_W-1:0] result_et,
    output logic                result_timing,
    output logic                result_bad,
    output logic                result_sat
);

  // Build the result interface, of which the lane drives element 0 only
  ery_pre_result_if result ();

  ery_pre_lane #(
      .LANE(0)
  ) u_lane (
      .clk     (clk),
      .rst_n   (rst_n),
      .settings(settings),
      .beats   (beats),
      .result  (result.lane)
  );

  assign result_valid  = result.valid[0];
  assign result_et     = result.et[0];
  assign result_timing = result.timing[0];
  assign result_bad    = result.bad[0];
  assign result_sat    = result.sat[0];

endmodule
