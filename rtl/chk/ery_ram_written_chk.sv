// Row copy and written-byte tracker of a shared RAM

module ery_ram_written_chk
  import ery_pkg::*;
#(
    parameter  int BANKS        = 2,
    parameter  int ROWS         = 32,
    parameter  int ROW_BYTES    = 32,
    localparam int BANK_W       = $clog2(BANKS),
    localparam int ROW_INDEX_W  = $clog2(ROWS),
    localparam int WORD_INDEX_W = $clog2(ROW_BYTES / APB_STRB_W),
    localparam int ROW_W        = 8 * ROW_BYTES
) (
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic write,
    input logic [BANK_W-1:0] bank,
    input logic [ROW_INDEX_W-1:0] row,
    input logic [WORD_INDEX_W-1:0] word,
    input logic [APB_DATA_W-1:0] wdata,
    input logic [APB_STRB_W-1:0] wstrb,
    input logic ram_write,
    input logic [BANK_W+ROW_INDEX_W-1:0] ram_address,
    input logic [ROW_W-1:0] ram_row,
    output logic [BANKS-1:0][ROWS-1:0][ROW_BYTES-1:0] written,
    output logic [BANKS-1:0][ROWS-1:0][ROW_W-1:0] rows
);

  localparam int BYTE_W = 8;

  logic running;

  // Follow the RAM's own writes and the bytes written since the start of the run
  // Keep both out of reset, because the RAM keeps its words across a reset and is written in the
  // first cycle of a reset when that cycle is the row's write. Clear them in an initial block and
  // update them in a plain always block, because always_ff allows no other writer.
  initial begin
    written = '0;
    running = 1'b0;
  end

  always @(posedge clk) begin
    running <= rst_n;
    if (ram_write === 1'b1) begin
      rows[ram_address[BANK_W+ROW_INDEX_W-1:ROW_INDEX_W]][ram_address[ROW_INDEX_W-1:0]] <= ram_row;
    end

    // Check the row against the copy merged with the request, outside reset and in its first
    // cycle, and mark the bytes written
    if (ram_write === 1'b1 && (rst_n || running)) begin
      a_write_addressed :
      assert (req && write && ram_address == {bank, row})
      else $error("RAM write of row %0d without a write request to it", ram_address);

      for (int index = 0; index < ROW_BYTES; index++) begin
        logic [BYTE_W-1:0] expected;
        logic known;
        if (index / APB_STRB_W == int'(word) && wstrb[index%APB_STRB_W]) begin
          expected = wdata[BYTE_W*(index%APB_STRB_W)+:BYTE_W];
          known = 1'b1;
        end else begin
          expected = rows[bank][row][BYTE_W*index+:BYTE_W];
          known = written[bank][row][index];
        end
        a_row_merged :
        assert (!known || ram_row[BYTE_W*index+:BYTE_W] === expected)
        else
          $error("RAM row %0d byte %0d written as %h, expected %h", ram_address, index,
                 ram_row[BYTE_W*index+:BYTE_W], expected);
      end

      if (req && write) begin
        for (int lane = 0; lane < APB_STRB_W; lane++) begin
          if (wstrb[lane]) begin
            written[bank][row][APB_STRB_W*word+lane] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
