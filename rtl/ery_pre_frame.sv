// Preprocessor link frames

module ery_pre_frame
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ery_pre_set_if.unit     settings,
    ery_pre_beat_if.sink    beats,
    ery_pre_result_if.frame results,
    ery_pre_count_if.source counts,

    // Core tower link
    output logic              core_valid,
    output logic              core_start,
    output logic [LINK_W-1:0] core_data,

    // Halo tower link
    output logic              halo_valid,
    output logic              halo_start,
    output logic [LINK_W-1:0] halo_data
);

endmodule
