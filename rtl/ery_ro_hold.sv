// Tagged result hold

module ery_ro_hold
  import ery_pkg::*;
#(
    parameter  int WIDTH   = 1,
    parameter  int DEPTH   = 8,
    parameter  int WAIT    = 1,
    localparam int INDEX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Result of a crossing, WAIT cycles ahead of the objects of its crossing
    input logic             store,
    input logic [SEQ_W-1:0] store_tag,
    input logic [WIDTH-1:0] store_data,

    // Entry of the crossing that the frame builder takes
    input  logic             take,
    input  logic [SEQ_W-1:0] take_tag,
    output logic [WIDTH-1:0] data,
    output logic             found
);

  localparam int IN_FLIGHT = WAIT / XING_CYCLES + 1;

  if (WAIT < 1) begin : g_bad_wait
    $error("the wait is %0d cycles, so a result would not be stored before its objects", WAIT);
  end
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("the hold depth (%0d) must be a power of two of at least 2", DEPTH);
  end
  if (DEPTH <= IN_FLIGHT) begin : g_short_hold
    $error("the hold depth (%0d) must exceed the %0d results in flight", DEPTH, IN_FLIGHT);
  end

  logic [DEPTH-1:0][WIDTH-1:0] entry_data;
  logic [DEPTH-1:0][SEQ_W-1:0] entry_tag;
  logic [DEPTH-1:0] entry_valid;
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] take_index;

  // Write the results in turn. From reset the entry equals the low bits of the sequence number,
  // but a resync restarts the sequence while results of older crossings still wait, so the
  // entries are written in arrival order and found by their tags.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
    end else if (store) begin
      write_index <= write_index + 1'b1;
    end
  end

  // Store the result with its crossing
  always_ff @(posedge clk) begin
    if (store) begin
      entry_data[write_index] <= store_data;
      entry_tag[write_index]  <= store_tag;
    end
  end

  // Mark the entries stored and not yet taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      if (take && found) begin
        entry_valid[take_index] <= 1'b0;
      end
      if (store) begin
        entry_valid[write_index] <= 1'b1;
      end
    end
  end

  // Find the waiting entry of the crossing, the oldest first. Two waiting results can share a
  // sequence number only when a resync follows a lock of two crossings or less.
  always_comb begin
    take_index = '0;
    found = 1'b0;
    for (int age = DEPTH - 1; age >= 0; age--) begin
      logic [INDEX_W-1:0] entry;
      entry = write_index + INDEX_W'(age);
      if (entry_valid[entry] && entry_tag[entry] == take_tag) begin
        take_index = entry;
        found = 1'b1;
      end
    end
  end

  assign data = entry_data[take_index];

endmodule
