// Anomaly score

module ery_anomaly
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ery_menu_if.unit menu,
    ery_cal_if.dst cal,
    ery_ram_access_if.owner weight_access,
    ery_score_if.src score
);

  localparam int REGIONS = ANOMALY_REGIONS_PER_GROUP;
  localparam int SIDE = ANOMALY_REGION_SIDE;
  localparam int HIDDEN = ANOMALY_HIDDEN;
  localparam int REGION_TOWERS = SIDE * SIDE;
  localparam int SUM_W = ANOMALY_REGION_SUM_W;
  localparam int VALUE_W = ANOMALY_REGION_W;
  localparam int WEIGHT_W = ANOMALY_WEIGHT_W;
  localparam int ACC_W = ANOMALY_LAYER1_W;
  localparam int Z_W = ANOMALY_LAYER2_W;
  localparam int SCORE_W = ANOMALY_SCORE_W;
  localparam int SHIFT_W = ANOMALY_SHIFT_W;
  localparam int PRODUCT_W = VALUE_W + WEIGHT_W;
  localparam int OUT_PRODUCT_W = ANOMALY_HIDDEN_W + WEIGHT_W;
  localparam int UNIT_WEIGHTS_W = HIDDEN * WEIGHT_W;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_GROUPS - 1);

  // Half an output LSB of the region value, added before the shift
  localparam logic [SUM_W-1:0] REGION_HALF = SUM_W'(2 ** (ANOMALY_REGION_SHIFT - 1));

  // Stages after the accumulators, counted in cycles from the last group on cal. The result is
  // complete at FLAG_STAGE and waits in plain registers to leave at ANOMALY_DEPTH.
  localparam int DONE_STAGE = 5;
  localparam int FLAG_STAGE = 13;
  localparam int LAST_STAGE = ANOMALY_DEPTH - 1;

  // Stages of the crossing state at which the late menu copies load
  localparam int OUT_WEIGHT_LOAD = 6;
  localparam int OFFSET_LOAD = 7;
  localparam int SHIFT2_LOAD = 9;
  localparam int THRESHOLD_LOAD = FLAG_STAGE - 2;

  localparam int SIDEBAND_SLOTS = 4;
  localparam int SLOT_INDEX_W = $clog2(SIDEBAND_SLOTS);

  // Crossing state carried with each row group
  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    logic               switched;
    logic               enabled;
  } step_t;

  // Crossing state carried with the network after the last group
  typedef struct packed {
    logic valid;
    logic switched;
    logic enabled;
    logic sat;
  } done_t;

  // Half of 2^shift, added to round half up; none for a shift of 0
  function automatic logic [ACC_W-1:0] half_of(input logic [SHIFT_W-1:0] shift);
    return shift == '0 ? '0 : ACC_W'(1) << (shift - 1'b1);
  endfunction

  // Crossing marker on every group
  logic crossing_switch;
  logic input_switch;

  assign input_switch = cal.sb.group == '0 ? cal.sb.menu_switch : crossing_switch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crossing_switch <= 1'b0;
    end else if (cal.sb.valid) begin
      crossing_switch <= input_switch;
    end
  end

  // Stage 1: tower ET
  logic tower_valid;
  logic [GROUP_W-1:0] tower_group;
  logic tower_switch;
  logic [ROWS_PER_GROUP-1:0][CORE_COLS-1:0][TOWER_ET_W-1:0] tower_et;
  logic [ROWS_PER_GROUP-1:0][CORE_COLS-1:0] tower_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tower_valid  <= 1'b0;
      tower_group  <= '0;
      tower_switch <= 1'b0;
    end else begin
      tower_valid  <= cal.sb.valid;
      tower_group  <= cal.sb.group;
      tower_switch <= input_switch;
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < CORE_COLS; col++) begin
        tower_et[row][col] <= TOWER_ET_W'(cal.rows[row][CORE_COL_FIRST+col].em)
                            + TOWER_ET_W'(cal.rows[row][CORE_COL_FIRST+col].had);
        tower_sat[row][col] <= cal.rows[row][CORE_COL_FIRST+col].sat;
      end
    end
  end

  // Read-stage menu copies
  logic read_marker;
  logic read_enable;
  logic read_bank;
  logic enable_now;

  assign read_marker = tower_valid && tower_group == '0 && tower_switch;
  assign enable_now  = read_marker ? menu.shadow.anomaly_enable : read_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_enable <= MENU_RESET.anomaly_enable;
      read_bank   <= MENU_RESET.anomaly_bank;
    end else if (read_marker) begin
      read_enable <= menu.shadow.anomaly_enable;
      read_bank   <= menu.shadow.anomaly_bank;
    end
  end

  // Stage 2: region sums and the weight row read
  // The read strobe is registered from the stream's own valid bit, so the access below sees
  // every network read a cycle ahead, whatever the spacing of the crossings.
  step_t sum_step;
  logic weight_read;
  logic [REGIONS-1:0][SUM_W-1:0] region_total;
  logic [REGIONS-1:0] region_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_step <= '0;
      weight_read <= 1'b0;
    end else begin
      sum_step <= '{
          valid: tower_valid,
          group: tower_group,
          switched: tower_switch,
          enabled: enable_now
      };
      weight_read <= tower_valid && enable_now;
    end
  end

  for (genvar region = 0; region < REGIONS; region++) begin : g_region
    logic [REGION_TOWERS:0][SUM_W-1:0] operands;
    logic [SUM_W-1:0] partial_sum;
    logic [SUM_W-1:0] partial_carry;
    logic [REGION_TOWERS-1:0] saturated;

    // Sixteen towers and the rounding half in one carry-save tree
    for (genvar row = 0; row < SIDE; row++) begin : g_row
      for (genvar col = 0; col < SIDE; col++) begin : g_col
        assign operands[SIDE*row+col]  = SUM_W'(tower_et[row][SIDE*region+col]);
        assign saturated[SIDE*row+col] = tower_sat[row][SIDE*region+col];
      end
    end
    assign operands[REGION_TOWERS] = REGION_HALF;

    ery_wsum_csa #(
        .OPERANDS(REGION_TOWERS + 1),
        .WIDTH(SUM_W)
    ) u_csa (
        .operands(operands),
        .sum(partial_sum),
        .carry(partial_carry)
    );

    always_ff @(posedge clk) begin
      region_total[region] <= partial_sum + partial_carry;
      region_sat[region]   <= |saturated;
    end
  end

  // Stage 3: region values
  step_t value_step;
  logic [REGIONS-1:0][VALUE_W-1:0] region_value;
  logic value_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_step <= '0;
    end else begin
      value_step <= sum_step;
    end
  end

  always_ff @(posedge clk) begin
    for (int region = 0; region < REGIONS; region++) begin
      if (region_sat[region] || region_total[region][SUM_W-1:VALUE_W+ANOMALY_REGION_SHIFT] != '0)
      begin
        region_value[region] <= ANOMALY_REGION_MAX;
      end else begin
        region_value[region] <= region_total[region][ANOMALY_REGION_SHIFT+:VALUE_W];
      end
    end
    value_sat <= |region_sat;
  end

  // Weight RAM and register-file access
  logic [ANOMALY_RAM_W-1:0] row_data;

  ery_ram_shared #(
      .DEPTH(ANOMALY_RAM_WORDS),
      .ROW_W(ANOMALY_RAM_W)
  ) u_weights (
      .clk(clk),
      .rst_n(rst_n),
      .owner_read(weight_read),
      .owner_address({read_bank, sum_step.group}),
      .active_bank(read_bank),
      .row_data(row_data),
      .access(weight_access)
  );

  // Stage 4: layer 1 products, one per region and hidden unit
  step_t product_step;
  logic product_sat;
  logic [REGIONS-1:0][HIDDEN-1:0][PRODUCT_W-1:0] product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_step <= '0;
    end else begin
      product_step <= value_step;
    end
  end

  always_ff @(posedge clk) begin
    for (int region = 0; region < REGIONS; region++) begin
      for (int unit = 0; unit < HIDDEN; unit++) begin
        product[region][unit] <= $signed({1'b0, region_value[region]}) *
            $signed(row_data[UNIT_WEIGHTS_W*region+WEIGHT_W*unit+:WEIGHT_W]);
      end
    end
    product_sat <= value_sat;
  end

  // Bias copy, loaded as the marker reaches the region values
  logic [HIDDEN-1:0][ANOMALY_BIAS_W-1:0] bias;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bias <= MENU_RESET.anomaly_bias;
    end else if (sum_step.valid && sum_step.group == '0 && sum_step.switched) begin
      bias <= menu.shadow.anomaly_bias;
    end
  end

  // Stage 5: accumulators
  // Each accumulator takes the bias while group 0 is still a stage away, so that the select of
  // all 384 bits stays off the adder's path. Crossings are at least one idle cycle apart, so
  // the sum of the last group is read before the next bias replaces it.
  logic [HIDDEN-1:0][ACC_W-1:0] accumulator;
  logic preload;
  logic crossing_sat;
  logic crossing_sat_next;
  logic product_last;

  assign preload = value_step.valid && value_step.group == '0;

  assign crossing_sat_next = (product_step.group != '0 && crossing_sat) || product_sat;
  assign product_last = product_step.valid && product_step.group == LAST_GROUP;

  for (genvar unit = 0; unit < HIDDEN; unit++) begin : g_unit
    logic [REGIONS:0][ACC_W-1:0] operands;
    logic [ACC_W-1:0] partial_sum;
    logic [ACC_W-1:0] partial_carry;

    assign operands[REGIONS] = accumulator[unit];
    for (genvar region = 0; region < REGIONS; region++) begin : g_product
      assign operands[region] = ACC_W'($signed(product[region][unit]));
    end

    ery_wsum_csa #(
        .OPERANDS(REGIONS + 1),
        .WIDTH(ACC_W)
    ) u_csa (
        .operands(operands),
        .sum(partial_sum),
        .carry(partial_carry)
    );

    always_ff @(posedge clk) begin
      if (preload) begin
        accumulator[unit] <= ACC_W'($signed(bias[unit]));
      end else if (product_step.valid) begin
        accumulator[unit] <= partial_sum + partial_carry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (product_step.valid) begin
      crossing_sat <= crossing_sat_next;
    end
  end

  // Crossing state after the last group
  done_t [LAST_STAGE:DONE_STAGE] done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= '0;
    end else begin
      done[DONE_STAGE] <= '{
          valid: product_last,
          switched: product_step.switched,
          enabled: product_step.enabled,
          sat: crossing_sat_next
      };
      done[LAST_STAGE:DONE_STAGE+1] <= done[LAST_STAGE-1:DONE_STAGE];
    end
  end

  // Late menu copies, each loaded as the marker reaches the stage that uses it
  // The rounding halves are decoded as the shifts load, to keep the decoder off the adders
  logic [SHIFT_W-1:0] shift1;
  logic [ACC_W-1:0] half1;
  logic [HIDDEN-1:0][WEIGHT_W-1:0] out_weight;
  logic [ANOMALY_OFFSET_W-1:0] offset;
  logic [SHIFT_W-1:0] shift2;
  logic [Z_W-1:0] half2;
  logic [SCORE_W-1:0] threshold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift1 <= MENU_RESET.anomaly_shift1;
      half1 <= half_of(MENU_RESET.anomaly_shift1);
      out_weight <= MENU_RESET.anomaly_out_weight;
      offset <= MENU_RESET.anomaly_offset;
      shift2 <= MENU_RESET.anomaly_shift2;
      half2 <= Z_W'(half_of(MENU_RESET.anomaly_shift2));
      threshold <= MENU_RESET.anomaly_thr;
    end else begin
      if (product_last && product_step.switched) begin
        shift1 <= menu.shadow.anomaly_shift1;
        half1  <= half_of(menu.shadow.anomaly_shift1);
      end
      if (done[OUT_WEIGHT_LOAD].valid && done[OUT_WEIGHT_LOAD].switched) begin
        out_weight <= menu.shadow.anomaly_out_weight;
      end
      if (done[OFFSET_LOAD].valid && done[OFFSET_LOAD].switched) begin
        offset <= menu.shadow.anomaly_offset;
      end
      if (done[SHIFT2_LOAD].valid && done[SHIFT2_LOAD].switched) begin
        shift2 <= menu.shadow.anomaly_shift2;
        half2  <= Z_W'(half_of(menu.shadow.anomaly_shift2));
      end
      if (done[THRESHOLD_LOAD].valid && done[THRESHOLD_LOAD].switched) begin
        threshold <= menu.shadow.anomaly_thr;
      end
    end
  end

  // Stage 6: ReLU and the rounding half of s1
  logic [HIDDEN-1:0][ACC_W-1:0] hidden_rounded;

  always_ff @(posedge clk) begin
    for (int unit = 0; unit < HIDDEN; unit++) begin
      hidden_rounded[unit] <= (accumulator[unit][ACC_W-1] ? '0 : accumulator[unit]) + half1;
    end
  end

  // Stage 7: shift and clip to 8 bits
  logic [HIDDEN-1:0][ANOMALY_HIDDEN_W-1:0] hidden;

  always_ff @(posedge clk) begin
    for (int unit = 0; unit < HIDDEN; unit++) begin
      logic [ACC_W-1:0] shifted;
      shifted = hidden_rounded[unit] >> shift1;
      hidden[unit] <= shifted[ACC_W-1:ANOMALY_HIDDEN_W] != '0 ? '1 : shifted[ANOMALY_HIDDEN_W-1:0];
    end
  end

  // Stage 8: layer 2 products
  logic [HIDDEN-1:0][OUT_PRODUCT_W-1:0] out_product;

  always_ff @(posedge clk) begin
    for (int unit = 0; unit < HIDDEN; unit++) begin
      out_product[unit] <= $signed({1'b0, hidden[unit]}) * $signed(out_weight[unit]);
    end
  end

  // Stage 9: carry-save tree of the products and the offset
  logic [HIDDEN:0][Z_W-1:0] out_operands;
  logic [Z_W-1:0] out_partial_sum;
  logic [Z_W-1:0] out_partial_carry;
  logic [Z_W-1:0] z_sum;
  logic [Z_W-1:0] z_carry;

  assign out_operands[HIDDEN] = Z_W'($signed(offset));
  for (genvar unit = 0; unit < HIDDEN; unit++) begin : g_out_operand
    assign out_operands[unit] = Z_W'($signed(out_product[unit]));
  end

  ery_wsum_csa #(
      .OPERANDS(HIDDEN + 1),
      .WIDTH(Z_W)
  ) u_out_csa (
      .operands(out_operands),
      .sum(out_partial_sum),
      .carry(out_partial_carry)
  );

  always_ff @(posedge clk) begin
    z_sum   <= out_partial_sum;
    z_carry <= out_partial_carry;
  end

  // Stage 10: the output sum z
  logic [Z_W-1:0] z;

  always_ff @(posedge clk) begin
    z <= z_sum + z_carry;
  end

  // Stage 11: ReLU and the rounding half of s2
  logic [Z_W-1:0] score_rounded;

  always_ff @(posedge clk) begin
    score_rounded <= (z[Z_W-1] ? '0 : z) + half2;
  end

  // Stage 12: shift and clip to 16 bits
  logic [SCORE_W-1:0] score_value;

  always_ff @(posedge clk) begin
    logic [Z_W-1:0] shifted;
    shifted = score_rounded >> shift2;
    score_value <= shifted[Z_W-1:SCORE_W] != '0 ? '1 : shifted[SCORE_W-1:0];
  end

  // Stage 13: threshold and enable
  anomaly_t [LAST_STAGE:FLAG_STAGE] result;

  always_ff @(posedge clk) begin
    if (done[FLAG_STAGE-1].enabled) begin
      result[FLAG_STAGE] <= '{
          sat: done[FLAG_STAGE-1].sat,
          flag: score_value >= threshold,
          score: score_value
      };
    end else begin
      result[FLAG_STAGE] <= '0;
    end
    result[LAST_STAGE:FLAG_STAGE+1] <= result[LAST_STAGE-1:FLAG_STAGE];
  end

  // Sidebands of the crossings in flight, taken from the last group
  sideband_t [SIDEBAND_SLOTS-1:0] sideband_slot;
  logic [SLOT_INDEX_W-1:0] slot_write;
  logic [SLOT_INDEX_W-1:0] slot_read;
  logic input_last;

  assign input_last = cal.sb.valid && cal.sb.group == LAST_GROUP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_write <= '0;
      slot_read  <= '0;
    end else begin
      if (input_last) begin
        slot_write <= slot_write + 1'b1;
      end
      if (done[LAST_STAGE].valid) begin
        slot_read <= slot_read + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (input_last) begin
      sideband_slot[slot_write] <= cal.sb;
      sideband_slot[slot_write].menu_switch <= input_switch;
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      score.sb <= '0;
      score.result <= '0;
    end else if (done[LAST_STAGE].valid) begin
      score.sb <= sideband_slot[slot_read];
      score.result <= result[LAST_STAGE];
    end else begin
      score.sb <= '0;
      score.result <= '0;
    end
  end

endmodule
