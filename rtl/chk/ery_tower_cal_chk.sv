// Tower calibration checker

module ery_tower_cal_chk
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input sideband_t raw_sb,
    input sideband_t cal_sb,
    input cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] cal_rows,
    input cal_residual_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] cal_residual,
    input logic menu_load,
    input cal_row_t [NUM_ROWS-1:0] cal_now,
    input logic [ROWS_PER_GROUP-1:0][2*GAIN_W-1:0] gain_now,
    input cal_row_t [NUM_ROWS-1:0] active_cal,
    input logic [NUM_COLS-1:0][NUM_ROWS-1:0] active_hot,
    input logic [TOWER_ET_W-1:0] active_pu_thr,
    input menu_t shadow,
    input group_timing_t raw_timing,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0][CAL_ET_W+CAL_EXACT_FRAC-1:0] em_exact,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0][CAL_ET_W+CAL_EXACT_FRAC-1:0] had_exact,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] sat_exact,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] kill_exact,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] flagged_exact,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rejected_next,
    input logic [OOT_MODE_W-1:0] active_oot_mode,
    input logic [TOWER_ET_W-1:0] active_oot_thr,
    input sideband_t oot_sb,
    input oot_group_t oot_counts
);

  localparam int EXACT_W = CAL_ET_W + CAL_EXACT_FRAC;
  localparam int COUNT_LAG = 1 + OOT_COUNT_DEPTH;

  typedef logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] group_flags_t;
  typedef cal_residual_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] group_residual_t;

  // Count cycles since reset
  int unsigned settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled <= TOWER_CAL_DEPTH + OOT_COUNT_DEPTH) begin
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

  // A residual lies in [-32, 30], two parts of at most 15 and at least -16
  function automatic logic residual_in_range(input group_residual_t residual);
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        if (int'($signed(residual[row][col])) > 30) return 1'b0;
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

  a_residual_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= TOWER_CAL_DEPTH && !cal_sb.valid |-> cal_residual == '0)
  else $error("tower residuals not zero between groups");

  a_residual_range :
  assert property (@(posedge clk) disable iff (!rst_n) cal_sb.valid |-> residual_in_range(cal_residual))
  else $error("tower residual above 30");

  a_gain_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) settled >= 1 && raw_sb.valid |-> gains_match(
      raw_sb.group, cal_now, gain_now
  ))
  else $error("gains selected a beat ahead differ from those of group %0d", $sampled(raw_sb.group));

  // Keep the rejection menu in force and follow it to the exact stage
  logic [OOT_MODE_W-1:0] mode_kept;
  logic [TOWER_ET_W-1:0] oot_thr_kept;
  logic [TOWER_ET_W-1:0] pu_thr_kept;
  logic [NUM_COLS-1:0][NUM_ROWS-1:0] hot_kept;
  logic [OOT_MODE_W-1:0] mode_raw;
  logic [TOWER_ET_W-1:0] oot_thr_raw;
  logic [TOWER_ET_W-1:0] pu_thr_raw;
  group_flags_t flagged_raw;
  logic [1:0][OOT_MODE_W-1:0] mode_delay;
  logic [1:0][TOWER_ET_W-1:0] oot_thr_delay;
  logic [1:0][TOWER_ET_W-1:0] pu_thr_delay;
  logic [1:0] flagged_delay_valid;
  group_flags_t [1:0] flagged_delay;

  always_comb begin
    logic load;
    logic [NUM_COLS-1:0][NUM_ROWS-1:0] hot;
    load = raw_sb.valid && raw_sb.menu_switch;
    mode_raw = load ? shadow.oot_mode : mode_kept;
    oot_thr_raw = load ? shadow.oot_thr : oot_thr_kept;
    pu_thr_raw = load ? shadow.pu_thr : pu_thr_kept;
    hot = load ? shadow.hot_mask : hot_kept;
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        flagged_raw[row][col] = raw_sb.valid && raw_timing[row][col]
                             && !hot[col][{raw_sb.group, 2'(row)}] && !raw_sb.bad_links[col];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_kept <= MENU_RESET.oot_mode;
      oot_thr_kept <= MENU_RESET.oot_thr;
      pu_thr_kept <= MENU_RESET.pu_thr;
      hot_kept <= MENU_RESET.hot_mask;
      flagged_delay_valid <= '0;
    end else begin
      if (raw_sb.valid && raw_sb.menu_switch) begin
        mode_kept <= shadow.oot_mode;
        oot_thr_kept <= shadow.oot_thr;
        pu_thr_kept <= shadow.pu_thr;
        hot_kept <= shadow.hot_mask;
      end
      flagged_delay_valid <= {flagged_delay_valid[0], 1'b1};
    end
    mode_delay <= {mode_delay[0], mode_raw};
    oot_thr_delay <= {oot_thr_delay[0], oot_thr_raw};
    pu_thr_delay <= {pu_thr_delay[0], pu_thr_raw};
    flagged_delay <= {flagged_delay[0], flagged_raw};
  end

  // Recompute the rejection and the counts at the exact stage
  function automatic logic [CAL_ET_W-1:0] rounded(input logic [EXACT_W-1:0] exact);
    return CAL_ET_W'((int'(exact) + 16) / 32);
  endfunction

  group_flags_t rejected_expected;
  cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows_expected;
  group_residual_t residual_expected;
  oot_group_t counts_expected;

  always_comb begin
    int flagged;
    int rejected;
    int rejected_et;
    flagged = 0;
    rejected = 0;
    rejected_et = 0;
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        int sum;
        logic selected;
        sum = int'(em_exact[row][col]) + int'(had_exact[row][col]);
        case (mode_delay[1])
          OOT_BELOW: selected = sum < 32 * int'(oot_thr_delay[1]);
          OOT_ALL: selected = 1'b1;
          default: selected = 1'b0;
        endcase
        rejected_expected[row][col] = flagged_exact[row][col] && !sat_exact[row][col] && selected;

        rows_expected[row][col] = '0;
        residual_expected[row][col] = '0;
        if (rejected_expected[row][col]) begin
          rows_expected[row][col].pu_below = pu_thr_delay[1] != '0;
        end else if (!kill_exact[row][col]) begin
          rows_expected[row][col].em = rounded(em_exact[row][col]);
          rows_expected[row][col].had = rounded(had_exact[row][col]);
          rows_expected[row][col].sat = sat_exact[row][col];
          rows_expected[row][col].pu_below = sum < 32 * int'(pu_thr_delay[1]);
          residual_expected[row][col] = CAL_RESIDUAL_W'(sum - 32 * (int'(rows_expected[row][col].em)
                                                        + int'(rows_expected[row][col].had)));
        end

        if (col >= CORE_COL_FIRST && col < CORE_COL_FIRST + CORE_COLS) begin
          flagged += int'(flagged_exact[row][col]);
          if (rejected_expected[row][col]) begin
            rejected++;
            rejected_et += int'(rounded(em_exact[row][col])) + int'(rounded(had_exact[row][col]));
          end
        end
      end
    end
    counts_expected.flagged = OOT_GROUP_COUNT_W'(flagged);
    counts_expected.rejected = OOT_GROUP_COUNT_W'(rejected);
    counts_expected.rejected_et = OOT_GROUP_ET_W'(rejected_et);
  end

  cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows_expected_cal;
  group_residual_t residual_expected_cal;
  oot_group_t [COUNT_LAG-1:0] counts_delay;

  always_ff @(posedge clk) begin
    rows_expected_cal <= rows_expected;
    residual_expected_cal <= residual_expected;
    counts_delay <= {counts_delay[COUNT_LAG-2:0], counts_expected};
  end

  // Check the flags, the decision and the towers after it
  a_flag_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    flagged_delay_valid[1] |-> flagged_exact == flagged_delay[1])
  else $error("timing flags differ from the timing bits less hot towers, bad links and idle beats");

  a_reject_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
    flagged_delay_valid[1] |-> rejected_next == rejected_expected)
  else $error("out-of-time rejection differs from the menu in force");

  a_rejected_tower :
  assert property (@(posedge clk) disable iff (!rst_n)
    flagged_delay_valid[1] |=> cal_rows == rows_expected_cal)
  else $error("calibrated tower differs from its rejection decision");

  a_residual :
  assert property (@(posedge clk) disable iff (!rst_n)
    flagged_delay_valid[1] |=> cal_residual == residual_expected_cal)
  else $error("tower residual differs from the exact ET less 32 times the rounded ET");

  // Check the counts of each group
  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled > TOWER_CAL_DEPTH + OOT_COUNT_DEPTH && oot_sb.valid |-> oot_counts == counts_delay[COUNT_LAG-1])
  else $error("out-of-time counts of group %0d differ from its towers", $sampled(oot_sb.group));

  a_counts_sideband :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled > TOWER_CAL_DEPTH + OOT_COUNT_DEPTH |-> oot_sb == $past(cal_sb, OOT_COUNT_DEPTH))
  else $error("out-of-time count sideband is not the calibrated one %0d cycles earlier", OOT_COUNT_DEPTH);

  a_counts_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !oot_sb.valid |-> oot_counts == '0)
  else $error("out-of-time counts not zero between groups");

  // Hold the active menu between markers
  a_menu_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !menu_load |=> $stable(
      active_cal
  ) && $stable(
      active_hot
  ) && $stable(
      active_pu_thr
  ) && $stable(
      active_oot_mode
  ) && $stable(
      active_oot_thr
  ))
  else $error("active calibration menu changed without a marker");

  a_oot_menu_load :
  assert property (@(posedge clk) disable iff (!rst_n) menu_load |=> active_oot_mode == $past(
      shadow.oot_mode
  ) && active_oot_thr == $past(
      shadow.oot_thr
  ))
  else $error("active rejection menu not loaded from the shadow at a marker");

endmodule

bind ery_tower_cal ery_tower_cal_chk u_tower_cal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .raw_sb(raw.sb),
    .cal_sb(cal.sb),
    .cal_rows(cal.rows),
    .cal_residual(cal.residual),
    .menu_load(menu_load),
    .cal_now(cal_now),
    .gain_now(gain_now),
    .active_cal(active_cal),
    .active_hot(active_hot),
    .active_pu_thr(active_pu_thr),
    .shadow(menu.shadow),
    .raw_timing(raw.timing),
    .em_exact(em_exact),
    .had_exact(had_exact),
    .sat_exact(sat_exact),
    .kill_exact(kill_exact),
    .flagged_exact(flagged_exact),
    .rejected_next(rejected_next),
    .active_oot_mode(active_oot_mode),
    .active_oot_thr(active_oot_thr),
    .oot_sb(oot.sb),
    .oot_counts(oot.counts)
);
