// Erinys-JET tower preprocessor

module ery_l1pre
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Crossing timing
    input logic bx_strobe,
    input logic bc0,

    // ADC frames
    input logic             adc_valid,
    input logic             adc_sof,
    input logic [ADC_W-1:0] adc_data,
    input logic             adc_error,

    // Core tower link
    output logic              core_valid,
    output logic              core_start,
    output logic [LINK_W-1:0] core_data,

    // Halo tower link
    output logic              halo_valid,
    output logic              halo_start,
    output logic [LINK_W-1:0] halo_data,

    // Configuration
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  // Unit connections
  ery_pre_ctrl_if ctrl ();
  ery_pre_set_if settings ();
  ery_pre_beat_if beats ();
  ery_pre_result_if results ();
  ery_pre_count_if counts ();
  ery_pre_spy_if spy ();

  // ADC port and crossing timing
  ery_pre_input u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .bx_strobe(bx_strobe),
      .bc0      (bc0),
      .adc_valid(adc_valid),
      .adc_sof  (adc_sof),
      .adc_data (adc_data),
      .adc_error(adc_error),
      .ctrl     (ctrl),
      .beats    (beats)
  );

  // Filter, peak finder and ET conversion of each lane
  for (genvar lane = 0; lane < PRE_LANES; lane++) begin : g_lane
    ery_pre_lane #(
        .LANE(lane)
    ) u_lane (
        .clk     (clk),
        .rst_n   (rst_n),
        .settings(settings),
        .beats   (beats),
        .result  (results)
    );
  end

  // Link frames
  ery_pre_frame u_frame (
      .clk       (clk),
      .rst_n     (rst_n),
      .settings  (settings),
      .beats     (beats),
      .results   (results),
      .counts    (counts),
      .core_valid(core_valid),
      .core_start(core_start),
      .core_data (core_data),
      .halo_valid(halo_valid),
      .halo_start(halo_start),
      .halo_data (halo_data)
  );

  // Raw sample capture
  ery_pre_spy u_spy (
      .clk  (clk),
      .rst_n(rst_n),
      .beats(beats),
      .spy  (spy)
  );

  // Registers
  ery_pre_regs u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .ctrl    (ctrl),
      .settings(settings),
      .counts  (counts),
      .spy     (spy)
  );

endmodule
