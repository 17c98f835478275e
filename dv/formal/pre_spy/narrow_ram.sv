// Narrow RAM model for the spy proof

// Keep bit 0 of each word only. The proof reads no data, so the rest would only slow it down.

module ery_ram_1p_model #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  logic mem[DEPTH];
  logic bit_q;

  // Read or write one word; a write returns no data
  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata[0];
      end else begin
        bit_q <= mem[addr];
      end
    end
  end

  assign rdata = WIDTH'(bit_q);

endmodule
