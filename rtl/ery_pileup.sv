// Pileup subtraction

module ery_pileup
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ery_menu_if.unit menu,
    ery_cal_if.dst cal,
    ery_win_if.dst wsum,
    ery_win_if.src jet_et,
    ery_rho_if.src rho
);

  localparam int TAPS = WIN_MAX;
  localparam int PARTS = 3 * CORE_COLS + 1;
  localparam int RECIP_ENTRIES = 1 << COUNT_W;
  localparam int RHO_SHIFT = RECIP_FRAC + CAL_EXACT_FRAC - RHO_FRAC;
  localparam int PRODUCT_W = RHO_W + RHO_SHIFT;
  localparam int RHO_SUM_W = RHO_W + 4;
  localparam int WIN_SIZE_W = 4;
  localparam int SCALED_W = RHO_SUM_W + WIN_SIZE_W;
  localparam int PILEUP_W = SCALED_W - RHO_FRAC;
  localparam int DIFF_W = PILEUP_W + 1;
  localparam int SCALED_OPERANDS = TAPS * WIN_SIZE_W + 1;
  localparam int WINDOW_STAGES = 4;
  localparam int SUBTRACT_STAGES = 1;
  localparam logic [GROUP_W-1:0] FIRST_GROUP = '0;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_GROUPS - 1);

  typedef logic [ROWS_PER_GROUP-1:0][RHO_W-1:0] group_rho_t;

  // The window sums must arrive exactly when the pileup of their rows is ready
  if (WIN_SUM_DEPTH != WINDOW_STAGES || PILEUP_DEPTH != SUBTRACT_STAGES) begin : g_depth_error
    $error("pileup is ready %0d cycles after the calibrated stream", WINDOW_STAGES);
  end

  // Build the reciprocal table, RECIP[k] = round(2^20 / k)
  function automatic logic [RECIP_ENTRIES-1:0][RECIP_W-1:0] recip_table();
    logic [RECIP_ENTRIES-1:0][RECIP_W-1:0] table_value;
    table_value = '0;
    for (int count = 1; count <= CORE_COLS; count++) begin
      table_value[count] = RECIP_W'(((1 << (RECIP_FRAC + 1)) + count) / (2 * count));
    end
    return table_value;
  endfunction

  localparam logic [RECIP_ENTRIES-1:0][RECIP_W-1:0] RECIP = recip_table();

  // Taps inside a window of the given size code, centre tap at WIN_HALF_MAX
  function automatic logic [TAPS-1:0] size_taps(input logic [SIZE_CODE_W-1:0] size);
    logic [TAPS-1:0] taps;
    for (int tap = 0; tap < TAPS; tap++) begin
      taps[tap] = (tap >= WIN_HALF_MAX - int'(size) - 1) && (tap <= WIN_HALF_MAX + int'(size) + 1);
    end
    return taps;
  endfunction

  // Keep the active window size and enable
  logic [SIZE_CODE_W-1:0] active_size;
  logic active_enable;
  logic menu_load;
  logic [SIZE_CODE_W-1:0] size_now;
  logic enable_now;

  // The marked group already uses the shadow values, so they bypass the active copy.
  assign menu_load  = cal.sb.valid & cal.sb.menu_switch;
  assign size_now   = menu_load ? menu.shadow.jet_size : active_size;
  assign enable_now = menu_load ? menu.shadow.pu_enable : active_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_size   <= MENU_RESET.jet_size;
      active_enable <= MENU_RESET.pu_enable;
    end else if (menu_load) begin
      active_size   <= menu.shadow.jet_size;
      active_enable <= menu.shadow.pu_enable;
    end
  end

  // Count and sum the exact ET of the core towers below threshold
  // The residual's sign is not extended, to keep the tree short. Each tower adds 32 unless it is
  // below with a negative residual, and one constant takes 16 x 32 back. The tree wraps modulo
  // 2^23 and ends on the exact sum, which is below 16 x 524,224 < 2^23.
  logic [ROWS_PER_GROUP-1:0][ROW_EXACT_SUM_W-1:0] below_sum_next;
  logic [ROWS_PER_GROUP-1:0][RECIP_W-1:0] recip_next;

  for (genvar row = 0; row < ROWS_PER_GROUP; row++) begin : g_count
    logic [PARTS-1:0][ROW_EXACT_SUM_W-1:0] parts;
    logic [ROW_EXACT_SUM_W-1:0] partial_sum;
    logic [ROW_EXACT_SUM_W-1:0] partial_carry;
    logic [COUNT_W-1:0] count;

    always_comb begin
      count = '0;
      for (int core = 0; core < CORE_COLS; core++) begin
        logic [CAL_ET_W-1:0] em;
        logic [CAL_ET_W-1:0] had;
        logic [CAL_RESIDUAL_W-1:0] residual;
        logic below;
        em = cal.rows[row][CORE_COL_FIRST+core].em;
        had = cal.rows[row][CORE_COL_FIRST+core].had;
        residual = cal.residual[row][CORE_COL_FIRST+core];
        below = cal.rows[row][CORE_COL_FIRST+core].pu_below;
        parts[core] = below ? ROW_EXACT_SUM_W'({em, residual[CAL_EXACT_FRAC-1:0]}) : '0;
        parts[CORE_COLS+core] = below ? ROW_EXACT_SUM_W'(had) << CAL_EXACT_FRAC : '0;
        parts[2*CORE_COLS+core] =
            ROW_EXACT_SUM_W'(!(below && residual[CAL_RESIDUAL_W-1])) << CAL_EXACT_FRAC;
        count = count + COUNT_W'(below);
      end
      parts[PARTS-1] = -(ROW_EXACT_SUM_W'(CORE_COLS) << CAL_EXACT_FRAC);
    end

    ery_wsum_csa #(
        .OPERANDS(PARTS),
        .WIDTH(ROW_EXACT_SUM_W)
    ) u_csa (
        .operands(parts),
        .sum(partial_sum),
        .carry(partial_carry)
    );

    assign below_sum_next[row] = partial_sum + partial_carry;
    assign recip_next[row] = RECIP[count];
  end

  sideband_t sb_count;
  logic [SIZE_CODE_W-1:0] size_count;
  logic enable_count;
  logic [ROWS_PER_GROUP-1:0][ROW_EXACT_SUM_W-1:0] below_sum;
  logic [ROWS_PER_GROUP-1:0][RECIP_W-1:0] recip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_count     <= '0;
      size_count   <= '0;
      enable_count <= 1'b0;
    end else begin
      sb_count     <= cal.sb;
      size_count   <= size_now;
      enable_count <= enable_now;
    end
  end

  always_ff @(posedge clk) begin
    below_sum <= below_sum_next;
    recip <= recip_next;
  end

  // Multiply the sum by the reciprocal
  sideband_t sb_product;
  logic [SIZE_CODE_W-1:0] size_product;
  logic enable_product;
  logic [ROWS_PER_GROUP-1:0][PRODUCT_W-1:0] product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_product     <= '0;
      size_product   <= '0;
      enable_product <= 1'b0;
    end else begin
      sb_product     <= sb_count;
      size_product   <= size_count;
      enable_product <= enable_count;
    end
  end

  // Add the half LSB of the density in the multiplier's own tree, to keep the rounding add out
  // of the window stage. A sum of k towers is at most k x 524,224 and RECIP[k] is about 2^20 / k,
  // so the rounded product stays below 2^39 and its upper bits are dropped.
  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      product[row] <= PRODUCT_W'(below_sum[row]) * PRODUCT_W'(recip[row])
                    + (PRODUCT_W'(1) << (RHO_SHIFT - 1));
    end
  end

  // Round the newest product to the density
  group_rho_t newest_rho;

  always_comb begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      newest_rho[row] = RHO_W'(product[row] >> RHO_SHIFT);
    end
  end

  // Keep the two groups before the newest
  sideband_t sb_centre;
  logic [SIZE_CODE_W-1:0] size_centre;
  logic enable_centre;
  group_rho_t centre_rho;
  group_rho_t before_rho;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_centre     <= '0;
      size_centre   <= '0;
      enable_centre <= 1'b0;
    end else begin
      sb_centre     <= sb_product;
      size_centre   <= size_product;
      enable_centre <= enable_product;
    end
  end

  always_ff @(posedge clk) begin
    centre_rho <= newest_rho;
    before_rho <= centre_rho;
  end

  // Publish the density of each row for the tau isolation
  assign rho.sb  = sb_centre;
  assign rho.rho = centre_rho;

  // Drop the rows outside the crossing
  logic [HOOD_ROWS-1:0][RHO_W-1:0] history_rho;
  logic [TAPS-1:0] taps;
  logic [WIN_SIZE_W-1:0] width;

  assign history_rho = {
    sb_centre.group != LAST_GROUP ? newest_rho : '0,
    centre_rho,
    sb_centre.group != FIRST_GROUP ? before_rho : '0
  };
  assign taps = size_taps(size_centre);
  assign width = WIN_SIZE_W'(2 * size_centre + 3);

  // Sum the densities over the window rows, times the window size, and round
  logic [ROWS_PER_GROUP-1:0][PILEUP_W-1:0] pileup_next;

  for (genvar row = 0; row < ROWS_PER_GROUP; row++) begin : g_window
    logic [SCALED_OPERANDS-1:0][SCALED_W-1:0] operands;
    logic [SCALED_W-1:0] partial_sum;
    logic [SCALED_W-1:0] partial_carry;
    logic [SCALED_W-1:0] scaled;

    // Each bit of the window size adds the shifted density of every tap
    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      for (genvar bit_index = 0; bit_index < WIN_SIZE_W; bit_index++) begin : g_bit
        assign operands[tap*WIN_SIZE_W+bit_index] = taps[tap] && width[bit_index]
            ? SCALED_W'(history_rho[row+tap]) << bit_index : '0;
      end
    end
    assign operands[SCALED_OPERANDS-1] = SCALED_W'(1) << (RHO_FRAC - 1);

    ery_wsum_csa #(
        .OPERANDS(SCALED_OPERANDS),
        .WIDTH(SCALED_W)
    ) u_csa (
        .operands(operands),
        .sum(partial_sum),
        .carry(partial_carry)
    );

    assign scaled = partial_sum + partial_carry;
    assign pileup_next[row] = PILEUP_W'(scaled >> RHO_FRAC);
  end

  logic enable_pileup;
  logic [ROWS_PER_GROUP-1:0][PILEUP_W-1:0] pileup;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_pileup <= 1'b0;
    end else begin
      enable_pileup <= enable_centre;
    end
  end

  always_ff @(posedge clk) begin
    pileup <= pileup_next;
  end

  // Subtract the pileup from each window
  logic [POSITIONS-1:0][WSUM_W-1:0] jet_next;

  always_comb begin
    for (int position = 0; position < POSITIONS; position++) begin
      logic [DIFF_W-1:0] difference;
      difference = DIFF_W'(wsum.et[position]) - DIFF_W'(pileup[position/CORE_COLS]);
      if (!enable_pileup) begin
        jet_next[position] = wsum.et[position];
      end else if (difference[DIFF_W-1]) begin
        jet_next[position] = '0;
      end else begin
        jet_next[position] = WSUM_W'(difference);
      end
    end
  end

  // Register the jet ET
  sideband_t jet_sb;
  logic [POSITIONS-1:0][WSUM_W-1:0] jet_value;
  logic [POSITIONS-1:0] jet_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jet_sb <= '0;
    end else begin
      jet_sb <= wsum.sb;
    end
  end

  always_ff @(posedge clk) begin
    jet_value <= jet_next;
    jet_sat   <= wsum.sat;
  end

  assign jet_et.sb  = jet_sb;
  assign jet_et.et  = jet_value;
  assign jet_et.sat = jet_sat;

endmodule
