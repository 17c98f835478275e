// Single-port RAM wrapper

module ery_ram_1p #(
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

`ifdef ERY_USE_MACROS
  localparam int BANK_DEPTH = 256;
  localparam int BANK_ADDR_W = 8;
  localparam int BANKS = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;

  if (DEPTH <= 64 && WIDTH % 256 == 0) begin : g_ram_shallow
    localparam int SLICE_W = 256;
    localparam int SLICES = WIDTH / SLICE_W;
    localparam int MACRO_ADDR_W = 6;

    // Place the macros side by side, one slice of the word each
    // A RAM of fewer than 64 words leaves the upper address bits of the macros at zero.
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      fakeram7_64x256 u_macro (
          .clk(clk),
          .rd_out(rdata[SLICE_W*slice+:SLICE_W]),
          .we_in(we),
          .ce_in(en),
          .addr_in(MACRO_ADDR_W'(addr)),
          .wd_in(wdata[SLICE_W*slice+:SLICE_W])
      );
    end
  end else if (DEPTH > BANK_DEPTH && WIDTH == 256) begin : g_ram_banked
    localparam int SELECTS = 2 ** (ADDR_W - BANK_ADDR_W);

    logic [SELECTS-1:0][WIDTH-1:0] bank_rdata;
    logic [ADDR_W-BANK_ADDR_W-1:0] bank_q;

    // Select the bank of the last read
    always_ff @(posedge clk) begin
      if (en) begin
        bank_q <= addr[ADDR_W-1:BANK_ADDR_W];
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      fakeram7_256x256 u_macro (
          .clk(clk),
          .rd_out(bank_rdata[b]),
          .we_in(we),
          .ce_in(en && addr[ADDR_W-1:BANK_ADDR_W] == b),
          .addr_in(addr[BANK_ADDR_W-1:0]),
          .wd_in(wdata)
      );
    end

    // Read zero from the addresses past the last bank
    for (genvar b = BANKS; b < SELECTS; b++) begin : g_empty
      assign bank_rdata[b] = '0;
    end

    assign rdata = bank_rdata[bank_q];
  end else if (DEPTH == 128 && WIDTH > 64 && WIDTH <= 128) begin : g_ram_narrow
    localparam int HALF_W = 64;

    logic [2*HALF_W-1:0] wide_wdata;
    // verilator lint_off UNUSEDSIGNAL
    // The pad bits of the high macro are never read
    logic [2*HALF_W-1:0] wide_rdata;
    // verilator lint_on UNUSEDSIGNAL

    // Tie the pad bits of the high macro to zero
    assign wide_wdata = (2 * HALF_W)'(wdata);

    for (genvar half = 0; half < 2; half++) begin : g_half
      fakeram7_128x64 u_macro (
          .clk(clk),
          .rd_out(wide_rdata[HALF_W*half+:HALF_W]),
          .we_in(we),
          .ce_in(en),
          .addr_in(addr),
          .wd_in(wide_wdata[HALF_W*half+:HALF_W])
      );
    end

    assign rdata = wide_rdata[WIDTH-1:0];
  end else begin : g_model
    ery_ram_1p_model #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_model (
        .clk(clk),
        .en(en),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end
`else
  ery_ram_1p_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`endif

endmodule
