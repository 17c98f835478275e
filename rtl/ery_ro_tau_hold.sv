// Tau list hold

module ery_ro_tau_hold
  import ery_pkg::*;
#(
    localparam int INDEX_W = $clog2(TAU_HOLD_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Sorted tau list, ahead of the objects of its crossing
    ery_sorted_if.dst taus,

    // Entry of the crossing that the frame builder takes
    input  logic                take,
    input  logic [   SEQ_W-1:0] take_seq,
    output tau_t [OUT_TAUS-1:0] list,
    output logic                list_valid
);

  localparam int LISTS_IN_FLIGHT = TAU_LIST_WAIT / XING_CYCLES + 1;

  if (TAU_LIST_WAIT < 1) begin : g_bad_wait
    $error(
        "TAU_LIST_WAIT is %0d, so the tau list would not be stored before its objects",
        TAU_LIST_WAIT
    );
  end
  if (TAU_HOLD_DEPTH < 2 || (TAU_HOLD_DEPTH & (TAU_HOLD_DEPTH - 1)) != 0) begin : g_bad_depth
    $error("TAU_HOLD_DEPTH (%0d) must be a power of two of at least 2", TAU_HOLD_DEPTH);
  end
  if (TAU_HOLD_DEPTH <= LISTS_IN_FLIGHT) begin : g_short_hold
    $error(
        "TAU_HOLD_DEPTH (%0d) must exceed the %0d lists in flight", TAU_HOLD_DEPTH, LISTS_IN_FLIGHT
    );
  end

  tau_t [TAU_HOLD_DEPTH-1:0][OUT_TAUS-1:0] entry_list;
  logic [TAU_HOLD_DEPTH-1:0][SEQ_W-1:0] entry_tag;
  logic [TAU_HOLD_DEPTH-1:0] entry_valid;
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] take_index;

  assign write_index = taus.sb.seq[INDEX_W-1:0];
  assign take_index  = take_seq[INDEX_W-1:0];

  // Store the list items with their crossing
  always_ff @(posedge clk) begin
    if (taus.sb.valid) begin
      for (int slot = 0; slot < OUT_TAUS; slot++) begin
        entry_list[write_index][slot] <= tau_t'(taus.item[slot][TAU_W-1:0]);
      end
      entry_tag[write_index] <= taus.sb.seq;
    end
  end

  // Clear an entry only when the crossing of its tag takes it. A resync restarts the sequence
  // numbers, so a list after it can overwrite one still waiting, and the entry then belongs to
  // the newer crossing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      if (take && list_valid) begin
        entry_valid[take_index] <= 1'b0;
      end
      if (taus.sb.valid) begin
        entry_valid[write_index] <= 1'b1;
      end
    end
  end

  // Give the entry only to the crossing of its tag, so that a crossing whose list was
  // overwritten sends no taus rather than those of another crossing
  assign list = entry_list[take_index];
  assign list_valid = entry_valid[take_index] && entry_tag[take_index] == take_seq;

endmodule
