// Written-byte tracker of a shared RAM

module ery_ram_written_chk
  import ery_pkg::*;
#(
    parameter  int BANKS        = 2,
    parameter  int ROWS         = 32,
    parameter  int ROW_BYTES    = 32,
    localparam int BANK_W       = $clog2(BANKS),
    localparam int ROW_INDEX_W  = $clog2(ROWS),
    localparam int WORD_INDEX_W = $clog2(ROW_BYTES / APB_STRB_W)
) (
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic write,
    input logic [BANK_W-1:0] bank,
    input logic [ROW_INDEX_W-1:0] row,
    input logic [WORD_INDEX_W-1:0] word,
    input logic [APB_STRB_W-1:0] wstrb,
    input logic ack,
    output logic [BANKS-1:0][ROWS-1:0][ROW_BYTES-1:0] written
);

  // Track the bytes written since the start of the run
  // Keep the tracker out of reset, because the RAM keeps its words across a reset. Clear it in an
  // initial block and update it in a plain always block, because always_ff allows no other writer.
  initial begin
    written = '0;
  end

  always @(posedge clk) begin
    if (rst_n && req && ack && write) begin
      for (int lane = 0; lane < APB_STRB_W; lane++) begin
        if (wstrb[lane]) begin
          written[bank][row][APB_STRB_W*word+lane] <= 1'b1;
        end
      end
    end
  end

endmodule
