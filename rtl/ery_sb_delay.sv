// Sideband delay line

module ery_sb_delay
  import ery_pkg::*;
#(
    parameter int DEPTH = 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  sideband_t           sb,
    output sideband_t [DEPTH:0] sideband,
    output logic      [DEPTH:0] switch_marker
);

  assign sideband[0] = sb;

  // Flag the marked beat at every stage
  for (genvar stage = 0; stage <= DEPTH; stage++) begin : g_marker
    assign switch_marker[stage] = sideband[stage].valid && sideband[stage].menu_switch;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sideband[DEPTH:1] <= '0;
    end else begin
      sideband[DEPTH:1] <= sideband[DEPTH-1:0];
    end
  end

endmodule
