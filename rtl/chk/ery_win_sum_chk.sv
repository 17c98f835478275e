// Window sum checker

module ery_win_sum_chk
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input sideband_t cal_sb,
    input sideband_t wsum_sb,
    input logic [POSITIONS-1:0][WSUM_W-1:0] wsum_et,
    input logic [POSITIONS-1:0] wsum_sat,
    input logic menu_load,
    input logic [SIZE_CODE_W-1:0] active_size
);

  // Count cycles since reset
  int unsigned settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled <= WIN_SUM_DEPTH) begin
      settled <= settled + 1;
    end
  end

  // A saturated window holds at least one full-scale part
  function automatic logic saturation_full(input logic [POSITIONS-1:0][WSUM_W-1:0] et,
                                           input logic [POSITIONS-1:0] sat);
    for (int position = 0; position < POSITIONS; position++) begin
      if (sat[position] && et[position] < WSUM_W'(CAL_FULL_SCALE)) return 1'b0;
    end
    return 1'b1;
  endfunction

  ery_stream_chk u_wsum_stream (
      .clk(clk),
      .rst_n(rst_n),
      .sb(wsum_sb)
  );

  // Check the depth
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= WIN_SUM_DEPTH |-> wsum_sb == $past(
      cal_sb, WIN_SUM_DEPTH
  ))
  else $error("window sideband is not the calibrated sideband %0d cycles earlier", WIN_SUM_DEPTH);

  // Check the sums
  a_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) wsum_sb.valid |-> saturation_full(
      wsum_et, wsum_sat
  ))
  else $error("saturated window below full scale");

  // Hold the active size between markers
  a_menu_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !menu_load |=> $stable(active_size))
  else $error("active window size changed without a marker");

endmodule

bind ery_win_sum ery_win_sum_chk u_win_sum_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cal_sb(cal.sb),
    .wsum_sb(wsum.sb),
    .wsum_et(wsum.et),
    .wsum_sat(wsum.sat),
    .menu_load(menu_load),
    .active_size(active_size)
);
