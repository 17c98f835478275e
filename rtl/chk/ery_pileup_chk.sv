// Pileup checker

module ery_pileup_chk
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input sideband_t cal_sb,
    input sideband_t wsum_sb,
    input logic [POSITIONS-1:0][WSUM_W-1:0] wsum_et,
    input logic [POSITIONS-1:0] wsum_sat,
    input sideband_t jet_sb,
    input logic [POSITIONS-1:0][WSUM_W-1:0] jet_et,
    input logic [POSITIONS-1:0] jet_sat,
    input logic menu_load,
    input logic [SIZE_CODE_W-1:0] active_size,
    input logic active_enable,
    input logic enable_pileup,
    input sideband_t sb_count,
    input logic [ROWS_PER_GROUP-1:0][ROW_EXACT_SUM_W-1:0] below_sum,
    input logic [ROWS_PER_GROUP-1:0][RECIP_W-1:0] recip
);

  localparam int CAL_TO_WSUM = WIN_SUM_DEPTH;
  localparam int RHO_SHIFT = RECIP_FRAC + CAL_EXACT_FRAC - RHO_FRAC;
  localparam longint PRODUCT_LIMIT = longint'(1) << (RHO_W + RHO_SHIFT);

  // Count cycles since reset
  int unsigned settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled <= CAL_TO_WSUM) begin
      settled <= settled + 1;
    end
  end

  function automatic logic never_above(input logic [POSITIONS-1:0][WSUM_W-1:0] jet,
                                       input logic [POSITIONS-1:0][WSUM_W-1:0] window);
    for (int position = 0; position < POSITIONS; position++) begin
      if (jet[position] > window[position]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The rounded density product fits the bits that the multiplier keeps
  function automatic logic product_fits(
      input logic [ROWS_PER_GROUP-1:0][ROW_EXACT_SUM_W-1:0] sum,
      input logic [ROWS_PER_GROUP-1:0][RECIP_W-1:0] reciprocal);
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      longint product;
      product = longint'(sum[row]) * longint'(reciprocal[row]) + (longint'(1) << (RHO_SHIFT - 1));
      if (product >= PRODUCT_LIMIT) return 1'b0;
    end
    return 1'b1;
  endfunction

  ery_stream_chk u_jet_stream (
      .clk(clk),
      .rst_n(rst_n),
      .sb(jet_sb)
  );

  // Check the alignment of both inputs and the depth
  a_input_alignment :
  assert property (@(posedge clk) disable iff (!rst_n) settled >= CAL_TO_WSUM |-> wsum_sb == $past(
      cal_sb, CAL_TO_WSUM
  ))
  else $error("window sums are not %0d cycles behind the calibrated stream", CAL_TO_WSUM);

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) settled >= PILEUP_DEPTH |-> jet_sb == $past(
      wsum_sb, PILEUP_DEPTH
  ))
  else $error("jet sideband is not the window sideband %0d cycles earlier", PILEUP_DEPTH);

  // Check the jet ET against the window
  a_saturation :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= PILEUP_DEPTH && jet_sb.valid |-> jet_sat == $past(
      wsum_sat, PILEUP_DEPTH
  ))
  else $error("window saturation not passed through");

  a_never_above :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= PILEUP_DEPTH && jet_sb.valid |-> never_above(
      jet_et, $past(wsum_et, PILEUP_DEPTH)
  ))
  else $error("jet ET above its window sum");

  a_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    wsum_sb.valid && !enable_pileup |-> ##PILEUP_DEPTH jet_et == $past(
      wsum_et, PILEUP_DEPTH
  ))
  else $error("jet ET differs from the window sum with subtraction disabled");

  // Check the density product's range
  a_product_range :
  assert property (@(posedge clk) disable iff (!rst_n) sb_count.valid |-> product_fits(
      below_sum, recip
  ))
  else $error("density product of group %0d overflows its register", $sampled(sb_count.group));

  // Hold the active menu between markers
  a_menu_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !menu_load |=> $stable(
      active_size
  ) && $stable(
      active_enable
  ))
  else $error("active pileup menu changed without a marker");

endmodule

bind ery_pileup ery_pileup_chk u_pileup_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cal_sb(cal.sb),
    .wsum_sb(wsum.sb),
    .wsum_et(wsum.et),
    .wsum_sat(wsum.sat),
    .jet_sb(jet_et.sb),
    .jet_et(jet_et.et),
    .jet_sat(jet_et.sat),
    .menu_load(menu_load),
    .active_size(active_size),
    .active_enable(active_enable),
    .enable_pileup(enable_pileup),
    .sb_count(sb_count),
    .below_sum(below_sum),
    .recip(recip)
);
