// Tau sorter with flat ports

module ery_sort_tau
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Candidates
    input sideband_t                            cand_sb,
    input logic      [POSITIONS-1:0][KEY_W-1:0] cand_key,
    input logic      [POSITIONS-1:0][TAU_W-1:0] cand_item,

    // Sorted list
    output sideband_t                             sorted_sb,
    output logic      [TAU_SORT_K-1:0][KEY_W-1:0] sorted_key,
    output logic      [TAU_SORT_K-1:0][TAU_W-1:0] sorted_item
);

  // Build the interfaces of the tau instance
  ery_cand_if #(.ITEM_W(TAU_W)) cand ();
  ery_sorted_if #(
      .K(TAU_SORT_K),
      .ITEM_W(TAU_W)
  ) sorted ();

  assign cand.sb   = cand_sb;
  assign cand.key  = cand_key;
  assign cand.item = cand_item;

  ery_sort #(
      .K(TAU_SORT_K),
      .ITEM_W(TAU_W)
  ) u_sort (
      .clk(clk),
      .rst_n(rst_n),
      .cand(cand.dst),
      .sorted(sorted.src)
  );

  assign sorted_sb   = sorted.sb;
  assign sorted_key  = sorted.key;
  assign sorted_item = sorted.item;

endmodule
