// Latency buffer and copy engine

module ery_ro_latbuf
  import ery_pkg::*;
#(
    parameter int XINGS = LATBUF_XINGS,
    parameter int LINES = FRAME_BEATS / 2,
    parameter int LINE_W = 2 * TRIG_W,
    parameter int EVENTS = DERAND_EVENTS,
    localparam int LAT_SLOT_W = $clog2(XINGS),
    localparam int ADDR_W = $clog2(XINGS * LINES),
    localparam int LINE_INDEX_W = $clog2(LINES),
    localparam int EVENT_W = $clog2(EVENTS)
) (
    input logic clk,
    input logic rst_n,

    // Frame writes
    input logic                  wr_en,
    input logic [    ADDR_W-1:0] wr_addr,
    input logic [    LINE_W-1:0] wr_data,
    input logic                  wr_last,
    input logic [LAT_SLOT_W-1:0] wr_slot,

    // Copy requests from the derandomizer
    input  logic                  copy_valid,
    input  logic [   EVENT_W-1:0] copy_event,
    input  logic [    ADDR_W-1:0] copy_base,
    input  logic [LAT_SLOT_W-1:0] copy_slot,
    output logic                  copy_take,

    // Lines into the derandomizer
    output logic                    line_we,
    output logic [     EVENT_W-1:0] line_event,
    output logic [LINE_INDEX_W-1:0] line_index,
    output logic [      LINE_W-1:0] line_data
);

  localparam logic [LINE_INDEX_W-1:0] LAST_LINE = LINE_INDEX_W'(LINES - 1);

  logic [XINGS-1:0] slot_written;
  logic frame_open;
  logic copying;
  logic [ADDR_W-1:0] copy_addr;
  logic [LINE_INDEX_W-1:0] copy_line;
  logic [EVENT_W-1:0] copy_current;
  logic [LAT_SLOT_W-1:0] copy_from;
  logic issue;
  logic read_pending;
  logic read_keep;
  logic [LINE_W-1:0] ram_rdata;

  // Mark the slots that hold a whole frame, and the frame being written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_written <= '0;
      frame_open   <= 1'b0;
    end else if (wr_en) begin
      slot_written[wr_slot] <= slot_written[wr_slot] || wr_last;
      frame_open <= !wr_last;
    end
  end

  // Read in every cycle the frame leaves free
  assign issue = copying && !wr_en;
  assign copy_take = copy_valid && (!copying || (issue && copy_line == LAST_LINE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copying      <= 1'b0;
      copy_addr    <= '0;
      copy_line    <= '0;
      copy_current <= '0;
    end else begin
      if (issue) begin
        copy_addr <= copy_addr + 1'b1;
        copy_line <= copy_line + 1'b1;
        copying   <= copy_line != LAST_LINE;
      end
      if (copy_take) begin
        copying      <= 1'b1;
        copy_addr    <= copy_base;
        copy_line    <= '0;
        copy_current <= copy_event;
        copy_from    <= copy_slot;
      end
    end
  end

  ery_ram_1p #(
      .DEPTH(XINGS * LINES),
      .WIDTH(LINE_W)
  ) u_ram (
      .clk(clk),
      .en(wr_en || issue),
      .we(wr_en),
      .addr(wr_en ? wr_addr : copy_addr),
      .wdata(wr_data),
      .rdata(ram_rdata)
  );

  // Pass the line on, zero for a crossing never written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_keep    <= 1'b0;
      line_event   <= '0;
      line_index   <= '0;
    end else begin
      read_pending <= issue;

      // Decide on the first line for the whole event. A copy that reads it after the writer
      // has begun on the slot trails the writer to the end, so it takes that frame even when
      // it is the slot's first.
      if (issue && copy_line == '0) begin
        read_keep <= slot_written[copy_from] || frame_open && wr_slot == copy_from;
      end
      line_event   <= copy_current;
      line_index   <= copy_line;
    end
  end

  assign line_we   = read_pending;
  assign line_data = read_keep ? ram_rdata : '0;

endmodule
