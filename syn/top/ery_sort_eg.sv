// E/gamma sorter with flat ports

module ery_sort_eg
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Candidates
    input sideband_t                            cand_sb,
    input logic      [POSITIONS-1:0][KEY_W-1:0] cand_key,
    input logic      [POSITIONS-1:0][ EG_W-1:0] cand_item,

    // Sorted list
    output sideband_t                            sorted_sb,
    output logic      [EG_SORT_K-1:0][KEY_W-1:0] sorted_key,
    output logic      [EG_SORT_K-1:0][ EG_W-1:0] sorted_item
);

  // Build the interfaces of the e/gamma instance
  ery_cand_if #(.ITEM_W(EG_W)) cand ();
  ery_sorted_if #(
      .K(EG_SORT_K),
      .ITEM_W(EG_W)
  ) sorted ();

  assign cand.sb   = cand_sb;
  assign cand.key  = cand_key;
  assign cand.item = cand_item;

  ery_sort #(
      .K(EG_SORT_K),
      .ITEM_W(EG_W)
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
