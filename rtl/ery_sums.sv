// Energy sums

module ery_sums
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [INSTANCE_W-1:0] instance_id,
    ery_menu_if.unit menu,
    ery_cal_if.dst cal,
    ery_oot_if.dst oot,
    ery_cand_if.dst jets,
    ery_sums_if.src sums
);

  localparam int GROUP_SUM_W = TOWER_ET_W + $clog2(ROWS_PER_GROUP);
  localparam int QUARTER_COLS = 4;
  localparam int QUARTERS = CORE_COLS / QUARTER_COLS;
  localparam int QUARTER_W = COL_SUM_W + $clog2(QUARTER_COLS);
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_GROUPS - 1);

  // Cycles from the last group on the calibrated stream to the Ex and Ey results
  localparam int TOWER_STAGES = 4;
  localparam int XY_STAGES = 9;
  localparam int XY_DONE_LAG = TOWER_STAGES + XY_STAGES;

  // Cycles from the last group's jet candidates to the full HT
  localparam int HT_STAGES = 4;

  // Write the results once HT is complete, and read them so that the output
  // register presents them exactly SUMS_DEPTH cycles after the last group
  localparam int WRITE_LAG = LINE_BUF_DEPTH + SEED_DEPTH + HT_STAGES - XY_DONE_LAG;
  localparam int READ_LAG = SUMS_DEPTH - 1 - XY_DONE_LAG;
  localparam int SIDEBAND_SLOTS = 8;
  localparam int RESULT_SLOTS = 4;
  localparam int SLOT_INDEX_W = $clog2(SIDEBAND_SLOTS);
  localparam int RESULT_INDEX_W = $clog2(RESULT_SLOTS);

  typedef logic [ROWS_PER_GROUP-1:0][CORE_COLS-1:0][TOWER_ET_W-1:0] core_et_t;
  typedef logic [ROWS_PER_GROUP-1:0][CORE_COLS-1:0] core_flags_t;
  typedef logic [CORE_COLS-1:0][COL_SUM_W-1:0] column_sums_t;

  // Active menu
  logic [TOWER_ET_W-1:0] active_tower_thr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_tower_thr <= MENU_RESET.sum_tower_thr;
    end else if (cal.sb.valid && cal.sb.menu_switch) begin
      active_tower_thr <= menu.shadow.sum_tower_thr;
    end
  end

  // Stage 1: tower ET
  logic tower_valid;
  logic [GROUP_W-1:0] tower_group;
  core_et_t tower_et;
  core_flags_t tower_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tower_valid <= 1'b0;
      tower_group <= '0;
    end else begin
      tower_valid <= cal.sb.valid;
      tower_group <= cal.sb.group;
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

  // Stage 2: tower threshold
  logic counted_valid;
  logic [GROUP_W-1:0] counted_group;
  core_et_t counted_et;
  core_flags_t counted_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_valid <= 1'b0;
      counted_group <= '0;
    end else begin
      counted_valid <= tower_valid;
      counted_group <= tower_group;
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < CORE_COLS; col++) begin
        logic counted;
        counted = tower_valid && tower_et[row][col] >= active_tower_thr;
        counted_et[row][col]  <= counted ? tower_et[row][col] : '0;
        counted_sat[row][col] <= counted && tower_sat[row][col];
      end
    end
  end

  // Stage 3: column sums of the row group
  logic group_valid;
  logic [GROUP_W-1:0] group_index;
  logic [CORE_COLS-1:0][GROUP_SUM_W-1:0] group_sum;
  logic group_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
      group_index <= '0;
    end else begin
      group_valid <= counted_valid;
      group_index <= counted_group;
    end
  end

  always_ff @(posedge clk) begin
    for (int col = 0; col < CORE_COLS; col++) begin
      logic [GROUP_SUM_W-1:0] total;
      total = '0;
      for (int row = 0; row < ROWS_PER_GROUP; row++) begin
        total += GROUP_SUM_W'(counted_et[row][col]);
      end
      group_sum[col] <= total;
    end
    group_sat <= |counted_sat;
  end

  // Stage 4: column sums of the crossing
  column_sums_t column_sum;
  logic column_sat;
  logic column_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_done <= 1'b0;
    end else begin
      column_done <= group_valid && group_index == LAST_GROUP;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      for (int col = 0; col < CORE_COLS; col++) begin
        column_sum[col] <= (group_index == '0 ? '0 : column_sum[col]) + COL_SUM_W'(group_sum[col]);
      end
      column_sat <= (group_index != '0 && column_sat) || group_sat;
    end
  end

  // ET in two adder stages
  logic [QUARTERS-1:0][QUARTER_W-1:0] quarter_sum;
  logic quarter_sat;
  logic quarter_done;
  logic [SUM_ET_W-1:0] et_total;
  logic et_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quarter_done <= 1'b0;
    end else begin
      quarter_done <= column_done;
    end
  end

  always_ff @(posedge clk) begin
    if (column_done) begin
      for (int quarter = 0; quarter < QUARTERS; quarter++) begin
        logic [QUARTER_W-1:0] total;
        total = '0;
        for (int col = 0; col < QUARTER_COLS; col++) begin
          total += QUARTER_W'(column_sum[QUARTER_COLS*quarter+col]);
        end
        quarter_sum[quarter] <= total;
      end
      quarter_sat <= column_sat;
    end
  end

  always_ff @(posedge clk) begin
    if (quarter_done) begin
      logic [SUM_ET_W-1:0] total;
      total = '0;
      for (int quarter = 0; quarter < QUARTERS; quarter++) begin
        total += SUM_ET_W'(quarter_sum[quarter]);
      end
      et_total <= total;
      et_sat   <= quarter_sat;
    end
  end

  // Ex and Ey over the following crossing
  logic xy_done;
  logic signed [SUM_XY_W-1:0] ex_total;
  logic signed [SUM_XY_W-1:0] ey_total;

  ery_sums_xy u_xy (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .start(column_done),
      .column_sum(column_sum),
      .done(xy_done),
      .ex(ex_total),
      .ey(ey_total)
  );

  // HT from the jet candidates
  logic [SUM_HT_W-1:0] ht_total;
  logic ht_sat;

  ery_sums_ht u_ht (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu),
      .jets(jets),
      .ht(ht_total),
      .ht_sat(ht_sat)
  );

  // Hold ET, Ex and Ey until HT is complete
  sums_t result;

  always_ff @(posedge clk) begin
    if (xy_done) begin
      result.et <= et_total;
      result.et_sat <= et_sat;
      result.ex <= ex_total;
      result.ex_sat <= et_sat;
      result.ey <= ey_total;
      result.ey_sat <= et_sat;
    end
  end

  always_comb begin
    result.ht = ht_total;
    result.ht_sat = ht_sat;
  end

  // Write and read pulses
  logic [READ_LAG:1] done_delay;
  logic write_pulse;
  logic read_pulse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_delay <= '0;
    end else begin
      done_delay <= {done_delay[READ_LAG-1:1], xy_done};
    end
  end

  assign write_pulse = done_delay[WRITE_LAG];
  assign read_pulse  = done_delay[READ_LAG];

  // Out-of-time totals of each crossing
  // The next crossing's group 0 follows the last group by 3 cycles, so the total is written
  // to its crossing's slot with the last group rather than kept in the running sum.
  oot_counts_t oot_running;
  oot_counts_t oot_total;
  oot_counts_t [SIDEBAND_SLOTS-1:0] oot_slot;
  logic [SLOT_INDEX_W-1:0] oot_write;

  always_comb begin
    oot_total = oot.sb.group == '0 ? '0 : oot_running;
    oot_total.flagged += OOT_COUNT_W'(oot.counts.flagged);
    oot_total.rejected += OOT_COUNT_W'(oot.counts.rejected);
    oot_total.rejected_et += OOT_ET_W'(oot.counts.rejected_et);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oot_write <= '0;
    end else if (oot.sb.valid && oot.sb.group == LAST_GROUP) begin
      oot_write <= oot_write + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (oot.sb.valid) begin
      oot_running <= oot_total;
    end
    if (oot.sb.valid && oot.sb.group == LAST_GROUP) begin
      oot_slot[oot_write] <= oot_total;
    end
  end

  // Crossings in flight
  sideband_t [SIDEBAND_SLOTS-1:0] sideband_slot;
  sums_t [RESULT_SLOTS-1:0] result_slot;
  logic [SLOT_INDEX_W-1:0] sideband_write;
  logic [SLOT_INDEX_W-1:0] result_write;
  logic [SLOT_INDEX_W-1:0] slot_read;
  logic crossing_start;

  assign crossing_start = cal.sb.valid && cal.sb.group == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sideband_write <= '0;
      result_write <= '0;
      slot_read <= '0;
    end else begin
      if (crossing_start) begin
        sideband_write <= sideband_write + 1'b1;
      end
      if (write_pulse) begin
        result_write <= result_write + 1'b1;
      end
      if (read_pulse) begin
        slot_read <= slot_read + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (crossing_start) begin
      sideband_slot[sideband_write] <= cal.sb;
    end
    if (write_pulse) begin
      result_slot[result_write[RESULT_INDEX_W-1:0]] <= result;
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sums.sb   <= '0;
      sums.sums <= '0;
      sums.oot  <= '0;
    end else if (read_pulse) begin
      sums.sb   <= sideband_slot[slot_read];
      sums.sums <= result_slot[slot_read[RESULT_INDEX_W-1:0]];
      sums.oot  <= oot_slot[slot_read];
    end else begin
      sums.sb   <= '0;
      sums.sums <= '0;
      sums.oot  <= '0;
    end
  end

endmodule
