// Preprocessor spy

module ery_pre_spy
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ery_pre_beat_if.sink beats,
    ery_pre_spy_if.spy   spy
);

endmodule
