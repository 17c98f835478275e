// Tower calibration

module ery_tower_cal
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ery_menu_if.unit menu,
    ery_raw_if.dst raw,
    ery_cal_if.src cal,
    ery_oot_if.src oot
);

  localparam int PRODUCT_W = RAW_ET_W + GAIN_W;
  localparam int EXACT_W = CAL_ET_W + CAL_EXACT_FRAC;
  localparam int SIGNED_W = PRODUCT_W + 2;
  localparam int PAIR_W = EXACT_W + 2;
  localparam logic [EXACT_W-1:0] EXACT_FULL = {CAL_FULL_SCALE, {CAL_EXACT_FRAC{1'b0}}};
  localparam logic [EXACT_W-1:0] ROUND_HALF = EXACT_W'(1) << (CAL_EXACT_FRAC - 1);

  typedef logic [NUM_COLS-1:0][NUM_ROWS-1:0] hot_mask_t;
  typedef logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] group_flags_t;
  typedef logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0][PRODUCT_W-1:0] group_product_t;
  typedef logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0][EXACT_W-1:0] group_exact_t;
  typedef logic [ROWS_PER_GROUP-1:0][OFFSET_W-1:0] row_offset_t;
  typedef logic [ROWS_PER_GROUP-1:0][CORE_COLS-1:0] core_flags_t;
  typedef logic [ROWS_PER_GROUP-1:0][CORE_COLS-1:0][TOWER_ET_W-1:0] core_et_t;
  typedef cal_residual_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] group_residual_t;

  // Keep the active menu
  cal_row_t [NUM_ROWS-1:0] active_cal;
  hot_mask_t active_hot;
  logic [TOWER_ET_W-1:0] active_pu_thr;
  logic [OOT_MODE_W-1:0] active_oot_mode;
  logic [TOWER_ET_W-1:0] active_oot_thr;

  logic menu_load;
  cal_row_t [NUM_ROWS-1:0] cal_now;
  hot_mask_t hot_now;
  logic [TOWER_ET_W-1:0] pu_thr_now;
  logic [OOT_MODE_W-1:0] oot_mode_now;
  logic [TOWER_ET_W-1:0] oot_thr_now;

  // The marked group already uses the shadow values, so they bypass the active copy.
  assign menu_load = raw.sb.valid & raw.sb.menu_switch;
  assign cal_now = menu_load ? menu.shadow.cal : active_cal;
  assign hot_now = menu_load ? menu.shadow.hot_mask : active_hot;
  assign pu_thr_now = menu_load ? menu.shadow.pu_thr : active_pu_thr;
  assign oot_mode_now = menu_load ? menu.shadow.oot_mode : active_oot_mode;
  assign oot_thr_now = menu_load ? menu.shadow.oot_thr : active_oot_thr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_cal <= MENU_RESET.cal;
      active_hot <= MENU_RESET.hot_mask;
      active_pu_thr <= MENU_RESET.pu_thr;
      active_oot_mode <= MENU_RESET.oot_mode;
      active_oot_thr <= MENU_RESET.oot_thr;
    end else if (menu_load) begin
      active_cal <= menu.shadow.cal;
      active_hot <= menu.shadow.hot_mask;
      active_pu_thr <= menu.shadow.pu_thr;
      active_oot_mode <= menu.shadow.oot_mode;
      active_oot_thr <= menu.shadow.oot_thr;
    end
  end

  // Select the next beat's gains
  // The group of the next beat follows from this one, as groups run from 0 to 7 without a gap.
  // A marked beat takes the shadow gains, which cannot change while a switch is armed or in
  // flight, so both candidates are registered a cycle early and the marker only picks one.
  typedef struct packed {
    logic [GAIN_W-1:0] had;
    logic [GAIN_W-1:0] em;
  } gain_pair_t;
  typedef gain_pair_t [ROWS_PER_GROUP-1:0] row_gains_t;

  logic [GROUP_W-1:0] group_ahead;
  row_gains_t gain_active;
  row_gains_t gain_shadow;
  row_gains_t gain_now;

  assign group_ahead = raw.sb.valid && raw.sb.group != GROUP_W'(NUM_GROUPS - 1)
                     ? raw.sb.group + 1'b1 : '0;

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      logic [ETA_W-1:0] eta;
      eta = {group_ahead, 2'(row)};
      gain_active[row] <= {cal_now[eta].had_gain, cal_now[eta].em_gain};
      gain_shadow[row] <= {menu.shadow.cal[eta].had_gain, menu.shadow.cal[eta].em_gain};
    end
  end

  assign gain_now = menu_load ? gain_shadow : gain_active;

  // Multiply by the row gain
  sideband_t sb_gain;
  group_product_t em_product_next;
  group_product_t had_product_next;
  group_flags_t em_sat_next;
  group_flags_t had_sat_next;
  group_flags_t kill_next;
  row_offset_t em_offset_next;
  row_offset_t had_offset_next;

  group_product_t em_product;
  group_product_t had_product;
  group_flags_t em_sat;
  group_flags_t had_sat;
  group_flags_t kill_gain;
  row_offset_t em_offset;
  row_offset_t had_offset;
  logic [TOWER_ET_W-1:0] pu_thr_gain;
  group_timing_t timing_gain;
  logic [OOT_MODE_W-1:0] oot_mode_gain;
  logic [TOWER_ET_W-1:0] oot_thr_gain;

  // Offsets and hot mask only reach registers, so they are selected from this beat's group
  always_comb begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      logic [ETA_W-1:0] eta;
      eta = {raw.sb.group, 2'(row)};
      em_offset_next[row] = cal_now[eta].em_offset;
      had_offset_next[row] = cal_now[eta].had_offset;
      for (int col = 0; col < NUM_COLS; col++) begin
        raw_tower_t tower;
        tower = raw.rows[row][col];
        em_product_next[row][col] = PRODUCT_W'(tower.em) * PRODUCT_W'(gain_now[row].em);
        had_product_next[row][col] = PRODUCT_W'(tower.had) * PRODUCT_W'(gain_now[row].had);
        em_sat_next[row][col] = tower.em == RAW_SATURATED;
        had_sat_next[row][col] = tower.had == RAW_SATURATED;
        kill_next[row][col] = hot_now[col][eta] | raw.sb.bad_links[col];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_gain <= '0;
    end else begin
      sb_gain <= raw.sb;
    end
  end

  always_ff @(posedge clk) begin
    em_product <= em_product_next;
    had_product <= had_product_next;
    em_sat <= em_sat_next;
    had_sat <= had_sat_next;
    kill_gain <= kill_next;
    em_offset <= em_offset_next;
    had_offset <= had_offset_next;
    pu_thr_gain <= pu_thr_now;
    timing_gain <= raw.timing;
    oot_mode_gain <= oot_mode_now;
    oot_thr_gain <= oot_thr_now;
  end

  // Add the offset and clamp
  function automatic logic [EXACT_W-1:0] clamp_exact(input logic [PRODUCT_W-1:0] product,
                                                     input logic [OFFSET_W-1:0] offset,
                                                     input logic saturated);
    logic signed [SIGNED_W-1:0] value;
    value = $signed({2'b00, product}) + SIGNED_W'($signed(offset));
    if (saturated || value > $signed(SIGNED_W'(EXACT_FULL))) begin
      return EXACT_FULL;
    end else if (value < 0) begin
      return '0;
    end else begin
      return EXACT_W'(value);
    end
  endfunction

  sideband_t sb_exact;
  group_exact_t em_exact_next;
  group_exact_t had_exact_next;
  group_exact_t em_exact;
  group_exact_t had_exact;
  group_flags_t sat_exact;
  group_flags_t kill_exact;
  logic [TOWER_ET_W-1:0] pu_thr_exact;
  group_flags_t kill_exact_next;
  group_flags_t flagged_exact;
  logic [OOT_MODE_W-1:0] oot_mode_exact;
  logic [TOWER_ET_W-1:0] oot_thr_exact;

  assign kill_exact_next = kill_gain | {$bits(kill_gain) {~sb_gain.valid}};

  always_comb begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        em_exact_next[row][col] =
            clamp_exact(em_product[row][col], em_offset[row], em_sat[row][col]);
        had_exact_next[row][col] =
            clamp_exact(had_product[row][col], had_offset[row], had_sat[row][col]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_exact <= '0;
    end else begin
      sb_exact <= sb_gain;
    end
  end

  always_ff @(posedge clk) begin
    em_exact <= em_exact_next;
    had_exact <= had_exact_next;
    sat_exact <= em_sat | had_sat;
    kill_exact <= kill_exact_next;
    pu_thr_exact <= pu_thr_gain;
    flagged_exact <= timing_gain & ~kill_exact_next;
    oot_mode_exact <= oot_mode_gain;
    oot_thr_exact <= oot_thr_gain;
  end

  // Compare e_em + e_had with a threshold through one carry-save level
  function automatic logic below_threshold(input logic [EXACT_W-1:0] em,
                                           input logic [EXACT_W-1:0] had,
                                           input logic [TOWER_ET_W-1:0] limit);
    logic [PAIR_W-1:0] threshold;
    logic [PAIR_W-1:0] partial_sum;
    logic [PAIR_W-1:0] partial_carry;
    logic [PAIR_W-1:0] difference;
    threshold = PAIR_W'({limit, {CAL_EXACT_FRAC{1'b0}}});
    partial_sum = PAIR_W'(em) ^ PAIR_W'(had) ^ ~threshold;
    partial_carry = (PAIR_W'(em) & PAIR_W'(had) | PAIR_W'(em) & ~threshold
                   | PAIR_W'(had) & ~threshold) << 1;
    difference = partial_sum + partial_carry + PAIR_W'(1);
    return difference[PAIR_W-1];
  endfunction

  // Take the part left over by the rounding
  // Rounding adds one exactly when bit 4 of the exact part is set, so the low five bits read as
  // signed are e - 32 x round(e / 32), and a full-scale part leaves zero.
  function automatic cal_residual_t part_residual(input logic [CAL_EXACT_FRAC-1:0] fraction);
    return CAL_RESIDUAL_W'($signed(fraction));
  endfunction

  // Round, set the pileup flag and reject out-of-time towers
  cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows_next;
  group_residual_t residual_next;
  group_flags_t rejected_next;

  always_comb begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        logic [CAL_ET_W-1:0] em_value;
        logic [CAL_ET_W-1:0] had_value;
        logic selected;

        em_value = CAL_ET_W'((em_exact[row][col] + ROUND_HALF) >> CAL_EXACT_FRAC);
        had_value = CAL_ET_W'((had_exact[row][col] + ROUND_HALF) >> CAL_EXACT_FRAC);

        selected = oot_mode_exact == OOT_ALL
                || oot_mode_exact == OOT_BELOW
                && below_threshold(em_exact[row][col], had_exact[row][col], oot_thr_exact);
        rejected_next[row][col] = flagged_exact[row][col] & ~sat_exact[row][col] & selected;

        // A rejected tower takes the pileup flag of a zero tower, not that of its own ET.
        rows_next[row][col] = '0;
        residual_next[row][col] = '0;
        if (rejected_next[row][col]) begin
          rows_next[row][col].pu_below = pu_thr_exact != '0;
        end else if (!kill_exact[row][col]) begin
          rows_next[row][col].em = em_value;
          rows_next[row][col].had = had_value;
          rows_next[row][col].sat = sat_exact[row][col];
          rows_next[row][col].pu_below =
              below_threshold(em_exact[row][col], had_exact[row][col], pu_thr_exact);
          residual_next[row][col] =
              part_residual(em_exact[row][col][CAL_EXACT_FRAC-1:0])
            + part_residual(had_exact[row][col][CAL_EXACT_FRAC-1:0]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cal.sb <= '0;
    end else begin
      cal.sb <= sb_exact;
    end
  end

  always_ff @(posedge clk) begin
    cal.rows <= rows_next;
    cal.residual <= residual_next;
  end

  // Keep the core towers for the counts
  // Rounding adds bit 4 of each exact part, so the ET before rejection needs a single add
  // beside the rounding instead of one after it.
  core_flags_t core_flagged;
  core_flags_t core_rejected;
  core_et_t core_rejected_et;

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < CORE_COLS; col++) begin
        logic [EXACT_W-1:0] em;
        logic [EXACT_W-1:0] had;
        logic [TOWER_ET_W-1:0] et;
        em = em_exact[row][CORE_COL_FIRST+col];
        had = had_exact[row][CORE_COL_FIRST+col];
        et = TOWER_ET_W'(em[EXACT_W-1:CAL_EXACT_FRAC]) + TOWER_ET_W'(had[EXACT_W-1:CAL_EXACT_FRAC])
           + TOWER_ET_W'(em[CAL_EXACT_FRAC-1]) + TOWER_ET_W'(had[CAL_EXACT_FRAC-1]);
        core_flagged[row][col] <= flagged_exact[row][CORE_COL_FIRST+col];
        core_rejected[row][col] <= rejected_next[row][CORE_COL_FIRST+col];
        core_rejected_et[row][col] <= rejected_next[row][CORE_COL_FIRST+col] ? et : '0;
      end
    end
  end

  // Reduce the group's counts to carry-save form
  logic [POSITIONS-1:0][OOT_GROUP_COUNT_W-1:0] flagged_operands;
  logic [POSITIONS-1:0][OOT_GROUP_COUNT_W-1:0] rejected_operands;
  logic [POSITIONS-1:0][OOT_GROUP_ET_W-1:0] rejected_et_operands;

  always_comb begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < CORE_COLS; col++) begin
        flagged_operands[CORE_COLS*row+col] = OOT_GROUP_COUNT_W'(core_flagged[row][col]);
        rejected_operands[CORE_COLS*row+col] = OOT_GROUP_COUNT_W'(core_rejected[row][col]);
        rejected_et_operands[CORE_COLS*row+col] = OOT_GROUP_ET_W'(core_rejected_et[row][col]);
      end
    end
  end

  oot_group_t partial_sum_next;
  oot_group_t partial_carry_next;

  ery_wsum_csa #(
      .OPERANDS(POSITIONS),
      .WIDTH(OOT_GROUP_COUNT_W)
  ) u_flagged_csa (
      .operands(flagged_operands),
      .sum(partial_sum_next.flagged),
      .carry(partial_carry_next.flagged)
  );

  ery_wsum_csa #(
      .OPERANDS(POSITIONS),
      .WIDTH(OOT_GROUP_COUNT_W)
  ) u_rejected_csa (
      .operands(rejected_operands),
      .sum(partial_sum_next.rejected),
      .carry(partial_carry_next.rejected)
  );

  ery_wsum_csa #(
      .OPERANDS(POSITIONS),
      .WIDTH(OOT_GROUP_ET_W)
  ) u_rejected_et_csa (
      .operands(rejected_et_operands),
      .sum(partial_sum_next.rejected_et),
      .carry(partial_carry_next.rejected_et)
  );

  sideband_t sb_partial;
  oot_group_t partial_sum;
  oot_group_t partial_carry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_partial <= '0;
    end else begin
      sb_partial <= cal.sb;
    end
  end

  always_ff @(posedge clk) begin
    partial_sum <= partial_sum_next;
    partial_carry <= partial_carry_next;
  end

  // Resolve the counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oot.sb <= '0;
      oot.counts <= '0;
    end else begin
      oot.sb <= sb_partial;
      oot.counts <= '0;
      if (sb_partial.valid) begin
        oot.counts.flagged <= partial_sum.flagged + partial_carry.flagged;
        oot.counts.rejected <= partial_sum.rejected + partial_carry.rejected;
        oot.counts.rejected_et <= partial_sum.rejected_et + partial_carry.rejected_et;
      end
    end
  end

endmodule
