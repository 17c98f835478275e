// Tower calibration

module ery_tower_cal
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ery_menu_if.unit menu,
    ery_raw_if.dst raw,
    ery_cal_if.src cal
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

  // Keep the active menu
  cal_row_t [NUM_ROWS-1:0] active_cal;
  hot_mask_t active_hot;
  logic [TOWER_ET_W-1:0] active_pu_thr;

  logic menu_load;
  cal_row_t [NUM_ROWS-1:0] cal_now;
  hot_mask_t hot_now;
  logic [TOWER_ET_W-1:0] pu_thr_now;

  // The marked group already uses the shadow values, so they bypass the active copy.
  assign menu_load = raw.sb.valid & raw.sb.menu_switch;
  assign cal_now = menu_load ? menu.shadow.cal : active_cal;
  assign hot_now = menu_load ? menu.shadow.hot_mask : active_hot;
  assign pu_thr_now = menu_load ? menu.shadow.pu_thr : active_pu_thr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_cal <= MENU_RESET.cal;
      active_hot <= MENU_RESET.hot_mask;
      active_pu_thr <= MENU_RESET.pu_thr;
    end else if (menu_load) begin
      active_cal <= menu.shadow.cal;
      active_hot <= menu.shadow.hot_mask;
      active_pu_thr <= menu.shadow.pu_thr;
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
    kill_exact <= kill_gain | {$bits(kill_gain) {~sb_gain.valid}};
    pu_thr_exact <= pu_thr_gain;
  end

  // Round and set the pileup flag
  cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows_next;

  always_comb begin
    logic [PAIR_W-1:0] threshold;
    threshold = PAIR_W'({pu_thr_exact, {CAL_EXACT_FRAC{1'b0}}});
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        logic [  PAIR_W-1:0] partial_sum;
        logic [  PAIR_W-1:0] partial_carry;
        logic [  PAIR_W-1:0] difference;
        logic [CAL_ET_W-1:0] em_value;
        logic [CAL_ET_W-1:0] had_value;

        // Compare e_em + e_had with the threshold through one carry-save level
        partial_sum = PAIR_W'(em_exact[row][col]) ^ PAIR_W'(had_exact[row][col]) ^ ~threshold;
        partial_carry = (PAIR_W'(em_exact[row][col]) & PAIR_W'(had_exact[row][col])
                       | PAIR_W'(em_exact[row][col]) & ~threshold
                       | PAIR_W'(had_exact[row][col]) & ~threshold) << 1;
        difference = partial_sum + partial_carry + PAIR_W'(1);

        em_value = CAL_ET_W'((em_exact[row][col] + ROUND_HALF) >> CAL_EXACT_FRAC);
        had_value = CAL_ET_W'((had_exact[row][col] + ROUND_HALF) >> CAL_EXACT_FRAC);

        if (kill_exact[row][col]) begin
          rows_next[row][col] = '0;
        end else begin
          rows_next[row][col].em = em_value;
          rows_next[row][col].had = had_value;
          rows_next[row][col].sat = sat_exact[row][col];
          rows_next[row][col].pu_below = difference[PAIR_W-1];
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
  end

endmodule
