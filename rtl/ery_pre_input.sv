// Preprocessor ADC input and crossing timing

module ery_pre_input
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Crossing timing
    input logic bx_strobe,
    input logic bc0,

    // ADC port
    input logic             adc_valid,
    input logic             adc_sof,
    input logic [ADC_W-1:0] adc_data,
    input logic             adc_error,

    ery_pre_ctrl_if.unit   ctrl,
    ery_pre_beat_if.source beats
);

endmodule
