// Tower calibration checker

module ery_tower_cal_chk
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input sideband_t raw_sb,
    input sideband_t cal_sb,
    input cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] cal_rows,
    input logic menu_load,
    input cal_row_t [NUM_ROWS-1:0] cal_now,
    input logic [ROWS_PER_GROUP-1:0][2*GAIN_W-1:0] gain_now,
    input cal_row_t [NUM_ROWS-1:0] active_cal,
    input logic [NUM_COLS-1:0][NUM_ROWS-1:0] active_hot,
    input logic [TOWER_ET_W-1:0] active_pu_thr
);

  // Count cycles since reset
  int unsigned settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled <= TOWER_CAL_DEPTH) begin
      settled <= settled + 1;
    end
  end

  function automatic logic bad_columns_clear(
      input sideband_t sb, input cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows);
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        if (sb.bad_links[col] && rows[row][col] != '0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic saturation_full(
      input cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows);
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        if (rows[row][col].sat && rows[row][col].em != CAL_FULL_SCALE
            && rows[row][col].had != CAL_FULL_SCALE)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The gains registered a beat ahead are those of the beat's own rows and menu
  function automatic logic gains_match(input logic [GROUP_W-1:0] group,
                                       input cal_row_t [NUM_ROWS-1:0] constants,
                                       input logic [ROWS_PER_GROUP-1:0][2*GAIN_W-1:0] gains);
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      cal_row_t expected;
      expected = constants[{group, 2'(row)}];
      if (gains[row] != {expected.had_gain, expected.em_gain}) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check both streams
  ery_stream_chk u_raw_stream (
      .clk(clk),
      .rst_n(rst_n),
      .sb(raw_sb)
  );

  ery_stream_chk u_cal_stream (
      .clk(clk),
      .rst_n(rst_n),
      .sb(cal_sb)
  );

  // Check the depth
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= TOWER_CAL_DEPTH |-> cal_sb == $past(
      raw_sb, TOWER_CAL_DEPTH
  ))
  else $error("calibrated sideband is not the raw sideband %0d cycles earlier", TOWER_CAL_DEPTH);

  // Check the towers
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= TOWER_CAL_DEPTH && !cal_sb.valid |-> cal_rows == '0)
  else $error("calibrated rows not zero between groups");

  a_bad_link_zero :
  assert property (@(posedge clk) disable iff (!rst_n) cal_sb.valid |-> bad_columns_clear(
      cal_sb, cal_rows
  ))
  else $error("tower of a bad link is not zero");

  a_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) cal_sb.valid |-> saturation_full(cal_rows))
  else $error("saturated tower without a full-scale part");

  a_gain_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) settled >= 1 && raw_sb.valid |-> gains_match(
      raw_sb.group, cal_now, gain_now
  ))
  else $error("gains selected a beat ahead differ from those of group %0d", $sampled(raw_sb.group));

  // Hold the active menu between markers
  a_menu_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !menu_load |=> $stable(
      active_cal
  ) && $stable(
      active_hot
  ) && $stable(
      active_pu_thr
  ))
  else $error("active calibration menu changed without a marker");

endmodule

bind ery_tower_cal ery_tower_cal_chk u_tower_cal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .raw_sb(raw.sb),
    .cal_sb(cal.sb),
    .cal_rows(cal.rows),
    .menu_load(menu_load),
    .cal_now(cal_now),
    .gain_now(gain_now),
    .active_cal(active_cal),
    .active_hot(active_hot),
    .active_pu_thr(active_pu_thr)
);
