// Narrow RAM models for the readout proof

// Keep the low bits of each 64-bit lane and one bit that says whether any of the rest were set.
// The proof writes only tags and free bits below KEEP_W, so a nonzero high part stays visible.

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

  localparam int LANE_W = 64;
  localparam int KEEP_W = 5;
  localparam int LANES = WIDTH / LANE_W;

  logic [LANES-1:0][KEEP_W:0] mem[DEPTH];
  logic [LANES-1:0][KEEP_W:0] packed_wdata;
  logic [LANES-1:0][KEEP_W:0] packed_rdata;

  // Pack and unpack the lanes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      packed_wdata[lane] = {|wdata[LANE_W*lane+KEEP_W+:LANE_W-KEEP_W], wdata[LANE_W*lane+:KEEP_W]};
      rdata[LANE_W*lane+:LANE_W] = {
        {(LANE_W - KEEP_W) {packed_rdata[lane][KEEP_W]}}, packed_rdata[lane][KEEP_W-1:0]
      };
    end
  end

  // Read or write one word
  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= packed_wdata;
      end else begin
        packed_rdata <= mem[addr];
      end
    end
  end

endmodule

module ery_ram_1r1w_model #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  localparam int LANE_W = 64;
  localparam int KEEP_W = 5;
  localparam int LANES = WIDTH / LANE_W;

  logic [LANES-1:0][KEEP_W:0] mem[DEPTH];
  logic [LANES-1:0][KEEP_W:0] packed_wdata;
  logic [LANES-1:0][KEEP_W:0] packed_rdata;

  // Pack and unpack the lanes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      packed_wdata[lane] = {|wdata[LANE_W*lane+KEEP_W+:LANE_W-KEEP_W], wdata[LANE_W*lane+:KEEP_W]};
      rdata[LANE_W*lane+:LANE_W] = {
        {(LANE_W - KEEP_W) {packed_rdata[lane][KEEP_W]}}, packed_rdata[lane][KEEP_W-1:0]
      };
    end
  end

  // Write port
  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= packed_wdata;
    end
  end

  // Read port, old data on a same-address write
  always_ff @(posedge clk) begin
    if (re) begin
      packed_rdata <= mem[raddr];
    end
  end

endmodule
