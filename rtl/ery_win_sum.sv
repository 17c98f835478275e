// Sliding window sums

module ery_win_sum
  import ery_pkg::*;
#(
    parameter bit CONE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    ery_menu_if.unit menu,
    ery_cal_if.dst cal,
    ery_win_if.src wsum
);

  localparam int TAPS = WIN_MAX;
  localparam int FRAC = CONE ? 0 : CAL_EXACT_FRAC;
  localparam int TOWER_W = CONE ? TOWER_ET_W : TOWER_EXACT_W;
  localparam int ROW_SUM_W = CONE ? ROW_BELOW_SUM_W : ROW_EXACT_SUM_W;
  localparam int COLUMN_SUM_W = CONE ? WSUM_W : WSUM_EXACT_W;
  localparam int COLUMN_OPERANDS = CONE ? TAPS : TAPS + 1;
  localparam int HISTORY_ROWS = HOOD_ROWS;
  localparam int SUM_STAGES = 4;
  localparam logic [GROUP_W-1:0] FIRST_GROUP = '0;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_GROUPS - 1);

  typedef logic [ROWS_PER_GROUP-1:0][CORE_COLS-1:0][ROW_SUM_W-1:0] group_row_sums_t;
  typedef logic [ROWS_PER_GROUP-1:0][CORE_COLS-1:0] group_core_flags_t;

  if (WIN_SUM_DEPTH != SUM_STAGES) begin : g_depth_error
    $error("window sums take %0d cycles, not WIN_SUM_DEPTH", SUM_STAGES);
  end

  // Taps inside a window of the given size code, centre tap at WIN_HALF_MAX
  function automatic logic [TAPS-1:0] size_taps(input logic [SIZE_CODE_W-1:0] size);
    logic [TAPS-1:0] taps;
    for (int tap = 0; tap < TAPS; tap++) begin
      taps[tap] = (tap >= WIN_HALF_MAX - int'(size) - 1) && (tap <= WIN_HALF_MAX + int'(size) + 1);
    end
    return taps;
  endfunction

  // Take the size from the tau cone field in the cone instance
  localparam logic [SIZE_CODE_W-1:0] SIZE_RESET = CONE ? MENU_RESET.tau_cone : MENU_RESET.jet_size;

  logic [SIZE_CODE_W-1:0] shadow_size;

  assign shadow_size = CONE ? menu.shadow.tau_cone : menu.shadow.jet_size;

  // Keep the active window size
  logic [SIZE_CODE_W-1:0] active_size;
  logic menu_load;
  logic [SIZE_CODE_W-1:0] size_now;

  // The marked group already uses the shadow size, so it bypasses the active copy.
  assign menu_load = cal.sb.valid & cal.sb.menu_switch;
  assign size_now  = menu_load ? shadow_size : active_size;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_size <= SIZE_RESET;
    end else if (menu_load) begin
      active_size <= shadow_size;
    end
  end

  // Add EM and hadronic ET
  // The jet windows add the residual too, which gives the exact tower ET at 1/1024 GeV.
  sideband_t sb_tower;
  logic [TAPS-1:0] taps_tower;
  logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0][TOWER_W-1:0] tower_et;
  logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] tower_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_tower   <= '0;
      taps_tower <= '0;
    end else begin
      sb_tower   <= cal.sb;
      taps_tower <= size_taps(size_now);
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        if (CONE) begin
          tower_et[row][col] <= TOWER_W'(cal.rows[row][col].em) + TOWER_W'(cal.rows[row][col].had);
        end else begin
          tower_et[row][col] <= (TOWER_W'(cal.rows[row][col].em) << FRAC)
                              + (TOWER_W'(cal.rows[row][col].had) << FRAC)
                              + TOWER_W'($signed(cal.residual[row][col]));
        end
        tower_sat[row][col] <= cal.rows[row][col].sat;
      end
    end
  end

  // Sum each row along phi
  sideband_t sb_row;
  logic [TAPS-1:0] taps_row;
  group_row_sums_t row_sum_next;
  group_core_flags_t row_sat_next;
  group_row_sums_t row_sum;
  group_core_flags_t row_sat;

  for (genvar row = 0; row < ROWS_PER_GROUP; row++) begin : g_row
    for (genvar core = 0; core < CORE_COLS; core++) begin : g_core
      logic [TAPS-1:0][ROW_SUM_W-1:0] operands;
      logic [TAPS-1:0] tap_sat;
      logic [ROW_SUM_W-1:0] partial_sum;
      logic [ROW_SUM_W-1:0] partial_carry;

      // Window column core + tap is centred on column core + HALO_COLS
      for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
        assign operands[tap] = taps_tower[tap] ? ROW_SUM_W'(tower_et[row][core+tap]) : '0;
        assign tap_sat[tap]  = taps_tower[tap] & tower_sat[row][core+tap];
      end

      ery_wsum_csa #(
          .OPERANDS(TAPS),
          .WIDTH(ROW_SUM_W)
      ) u_csa (
          .operands(operands),
          .sum(partial_sum),
          .carry(partial_carry)
      );

      assign row_sum_next[row][core] = partial_sum + partial_carry;
      assign row_sat_next[row][core] = |tap_sat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_row   <= '0;
      taps_row <= '0;
    end else begin
      sb_row   <= sb_tower;
      taps_row <= taps_tower;
    end
  end

  always_ff @(posedge clk) begin
    row_sum <= row_sum_next;
    row_sat <= row_sat_next;
  end

  // Keep the two groups before the newest
  sideband_t sb_centre;
  logic [TAPS-1:0] taps_centre;
  group_row_sums_t centre_sum;
  group_core_flags_t centre_sat;
  group_row_sums_t before_sum;
  group_core_flags_t before_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_centre   <= '0;
      taps_centre <= '0;
    end else begin
      sb_centre   <= sb_row;
      taps_centre <= taps_row;
    end
  end

  always_ff @(posedge clk) begin
    centre_sum <= row_sum;
    centre_sat <= row_sat;
    before_sum <= centre_sum;
    before_sat <= centre_sat;
  end

  // Drop the rows outside the crossing
  logic [HISTORY_ROWS-1:0][CORE_COLS-1:0][ROW_SUM_W-1:0] history_sum;
  logic [HISTORY_ROWS-1:0][CORE_COLS-1:0] history_sat;
  logic before_inside;
  logic after_inside;

  assign before_inside = sb_centre.group != FIRST_GROUP;
  assign after_inside  = sb_centre.group != LAST_GROUP;
  assign history_sum   = {after_inside ? row_sum : '0, centre_sum, before_inside ? before_sum : '0};
  assign history_sat   = {after_inside ? row_sat : '0, centre_sat, before_inside ? before_sat : '0};

  // Sum the row sums along eta
  // The jet windows round the exact sum once, with the half LSB as one more operand of the tree.
  sideband_t sb_window;
  logic [POSITIONS-1:0][WSUM_W-1:0] window_sum_next;
  logic [POSITIONS-1:0] window_sat_next;
  logic [POSITIONS-1:0][WSUM_W-1:0] window_sum;
  logic [POSITIONS-1:0] window_sat;

  for (genvar row = 0; row < ROWS_PER_GROUP; row++) begin : g_centre_row
    for (genvar core = 0; core < CORE_COLS; core++) begin : g_core
      localparam int POSITION = row * CORE_COLS + core;
      logic [COLUMN_OPERANDS-1:0][COLUMN_SUM_W-1:0] operands;
      logic [TAPS-1:0] tap_sat;
      logic [COLUMN_SUM_W-1:0] partial_sum;
      logic [COLUMN_SUM_W-1:0] partial_carry;
      logic [COLUMN_SUM_W-1:0] column_sum;

      // History row row + tap is centred on history row row + ROWS_PER_GROUP
      for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
        assign operands[tap] = taps_centre[tap] ? COLUMN_SUM_W'(history_sum[row+tap][core]) : '0;
        assign tap_sat[tap]  = taps_centre[tap] & history_sat[row+tap][core];
      end

      if (!CONE) begin : g_round
        assign operands[TAPS] = COLUMN_SUM_W'(1) << (FRAC - 1);
      end

      ery_wsum_csa #(
          .OPERANDS(COLUMN_OPERANDS),
          .WIDTH(COLUMN_SUM_W)
      ) u_csa (
          .operands(operands),
          .sum(partial_sum),
          .carry(partial_carry)
      );

      assign column_sum = partial_sum + partial_carry;
      assign window_sum_next[POSITION] = WSUM_W'(column_sum >> FRAC);
      assign window_sat_next[POSITION] = |tap_sat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_window <= '0;
    end else begin
      sb_window <= sb_centre;
    end
  end

  always_ff @(posedge clk) begin
    window_sum <= window_sum_next;
    window_sat <= window_sat_next;
  end

  assign wsum.sb  = sb_window;
  assign wsum.et  = window_sum;
  assign wsum.sat = window_sat;

endmodule
