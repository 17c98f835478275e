// Tau finder with isolation cone

module ery_tau
  import ery_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic            [INSTANCE_W-1:0] instance_id,
          ery_menu_if.unit                  menu,
          ery_hood_if.dst                   hood,
          ery_win_if.dst                    cone,
          ery_rho_if.dst                    rho,
          ery_cand_if.src                   cand
);

  localparam int CENTRE_ROWS = ROWS_PER_GROUP;
  localparam int LOCAL_POS_W = $clog2(POSITIONS);
  localparam int ET_ROW_FIRST = HOOD_ROW_CENTRE - 1;
  localparam int ET_ROWS = CENTRE_ROWS + 2;
  localparam int CORE_TERMS = 9;
  localparam int CORE_SUM_W = TOWER_ET_W + 4;
  localparam int TAPS = WIN_MAX;
  localparam int COEF_W = 4;
  localparam int RING_OPERANDS = TAPS * COEF_W + 1;
  // The weights add up to at most 72 densities (three core rows of 6, six outer rows of 9)
  localparam int RING_SCALED_W = RHO_W + 7;
  localparam int RING_W = RING_SCALED_W - RHO_FRAC;
  localparam int DIFF_W = WSUM_W + 2;
  localparam int PRODUCT_W = TAU_ET_W + TAU_CUT_W;
  localparam int QUADS = POSITIONS / 4;
  localparam int QUAD_COLS = CORE_COLS / 2;
  localparam logic [GROUP_W-1:0] FIRST_GROUP = '0;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_GROUPS - 1);

  // Cycles after the neighbourhood at which each stage is registered
  localparam int STAGE_SEED = 2;
  localparam int STAGE_QUAD = 3;
  localparam int STAGE_RING = 3;
  localparam int STAGE_CUT = 4;
  localparam int STAGE_ISO = 5;
  localparam int STAGE_CAND = 6;

  // The cone sums of a group and the density of the group after it arrive together
  localparam int CONE_DELAY = WIN_SUM_DEPTH - LINE_BUF_DEPTH;
  localparam int RHO_DELAY = WIN_SUM_DEPTH - 1 - LINE_BUF_DEPTH;

  if (TAU_DEPTH != STAGE_CAND) begin : g_bad_depth
    $error("TAU_DEPTH (%0d) must equal the stages of the unit (%0d)", TAU_DEPTH, STAGE_CAND);
  end

  if (CONE_DELAY != STAGE_QUAD - 1 || CONE_DELAY != STAGE_RING - 1 || RHO_DELAY != STAGE_SEED - 1)
  begin : g_bad_inputs
    $error(
        "cone sums at %0d and densities at %0d cycles do not fit the quad and ring stage",
        CONE_DELAY,
        RHO_DELAY
    );
  end

  typedef logic [TOWER_ET_W-1:0] et_t;
  typedef logic [CENTRE_ROWS-1:0][RHO_W-1:0] group_rho_t;

  // One candidate of a 2 x 2 quad, which holds at most one seed
  typedef struct packed {
    logic                sat;
    logic [TAU_ET_W-1:0] et;
    logic [1:0]          corner;
  } quad_value_t;

  // Ring pileup weight of each cone row, N_c - 3 on the core rows and N_c beyond them
  function automatic logic [TAPS-1:0][COEF_W-1:0] ring_weights(input logic [SIZE_CODE_W-1:0] size,
                                                               input logic enable);
    logic [TAPS-1:0][COEF_W-1:0] weight;
    logic [COEF_W-1:0] width;
    width = COEF_W'(2 * int'(size) + 3);
    for (int tap = 0; tap < TAPS; tap++) begin
      automatic int distance = (tap > WIN_HALF_MAX) ? tap - WIN_HALF_MAX : WIN_HALF_MAX - tap;
      if (!enable || distance > int'(size) + 1) begin
        weight[tap] = '0;
      end else if (distance <= 1) begin
        weight[tap] = width - COEF_W'(3);
      end else begin
        weight[tap] = width;
      end
    end
    return weight;
  endfunction

  // Delay the sideband
  sideband_t [TAU_DEPTH:0] sideband;
  logic      [TAU_DEPTH:0] switch_marker;

  ery_sb_delay #(
      .DEPTH(TAU_DEPTH)
  ) u_sb_delay (
      .clk(clk),
      .rst_n(rst_n),
      .sb(hood.sb),
      .sideband(sideband),
      .switch_marker(switch_marker)
  );

  // Load each active menu copy the cycle before the marker reaches the stage that uses it
  et_t                    seed_thr;
  logic [   TAU_ET_W-1:0] tau_thr;
  logic [  TAU_CUT_W-1:0] iso_cut;
  logic [SIZE_CODE_W-1:0] ring_cone;
  logic                   ring_enable;
  logic [TAU_SHIFT_W-1:0] iso_shift;
  logic                   iso_only;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seed_thr    <= MENU_RESET.tau_seed_thr;
      tau_thr     <= MENU_RESET.tau_thr;
      iso_cut     <= MENU_RESET.tau_iso_cut;
      ring_cone   <= MENU_RESET.tau_cone;
      ring_enable <= MENU_RESET.tau_pu_enable;
      iso_shift   <= MENU_RESET.tau_iso_shift;
      iso_only    <= MENU_RESET.tau_iso_only;
    end else begin
      if (switch_marker[STAGE_SEED-2]) begin
        seed_thr    <= menu.shadow.tau_seed_thr;
        ring_cone   <= menu.shadow.tau_cone;
        ring_enable <= menu.shadow.tau_pu_enable;
      end
      if (switch_marker[STAGE_CUT-2]) begin
        tau_thr <= menu.shadow.tau_thr;
        iso_cut <= menu.shadow.tau_iso_cut;
      end
      if (switch_marker[STAGE_ISO-2]) begin
        iso_shift <= menu.shadow.tau_iso_shift;
      end
      if (switch_marker[STAGE_CAND-2]) begin
        iso_only <= menu.shadow.tau_iso_only;
      end
    end
  end

  logic instance_zero;

  assign instance_zero = instance_id == '0;

  // Add tower ET around the centre rows
  et_t  [ET_ROWS-1:0][NUM_COLS-1:0] tower_et;
  logic [ET_ROWS-1:0][NUM_COLS-1:0] tower_sat;

  always_ff @(posedge clk) begin
    for (int row = 0; row < ET_ROWS; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        tower_et[row][col] <= TOWER_ET_W'(hood.rows[ET_ROW_FIRST+row][col].em)
                            + TOWER_ET_W'(hood.rows[ET_ROW_FIRST+row][col].had);
        tower_sat[row][col] <= hood.rows[ET_ROW_FIRST+row][col].sat;
      end
    end
  end

  // Compare with the neighbours and with the first tower of the row
  logic [  POSITIONS-1:0]               column_seed;
  logic [  POSITIONS-1:0]               row_pass;
  logic [CENTRE_ROWS-1:0][NUM_COLS-1:1] equal_first;

  always_ff @(posedge clk) begin
    for (int row = 0; row < CENTRE_ROWS; row++) begin
      for (int col = 1; col < NUM_COLS; col++) begin
        equal_first[row][col] <= tower_et[row+1][col] == tower_et[row+1][0];
      end
      for (int phi = 0; phi < CORE_COLS; phi++) begin
        automatic int   col = CORE_COL_FIRST + phi;
        automatic et_t  centre = tower_et[row+1][col];
        automatic logic column_pass = 1'b1;

        for (int step = -1; step <= 1; step++) begin
          column_pass &= centre > tower_et[row][col+step];
          column_pass &= centre >= tower_et[row+2][col+step];
        end

        column_seed[row*CORE_COLS+phi] <= (centre != '0) && (centre >= seed_thr) && column_pass;
        row_pass[row*CORE_COLS+phi] <= (centre > tower_et[row+1][col-1])
                                    && (centre >= tower_et[row+1][col+1]);
      end
    end
  end

  // Add the 3 x 3 core of every centre
  logic [POSITIONS-1:0][TAU_ET_W-1:0] core_next;
  logic [POSITIONS-1:0]               core_sat_next;

  for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_core
    localparam int ROW = pos / CORE_COLS;
    localparam int COL = CORE_COL_FIRST + pos % CORE_COLS;
    logic [CORE_TERMS-1:0][CORE_SUM_W-1:0] operands;
    logic [CORE_TERMS-1:0]                 term_sat;
    logic [CORE_SUM_W-1:0]                 partial_sum;
    logic [CORE_SUM_W-1:0]                 partial_carry;

    for (genvar term = 0; term < CORE_TERMS; term++) begin : g_term
      assign operands[term] = CORE_SUM_W'(tower_et[ROW+term/3][COL-1+term%3]);
      assign term_sat[term] = tower_sat[ROW+term/3][COL-1+term%3];
    end

    ery_wsum_csa #(
        .OPERANDS(CORE_TERMS),
        .WIDTH(CORE_SUM_W)
    ) u_csa (
        .operands(operands),
        .sum(partial_sum),
        .carry(partial_carry)
    );

    assign core_next[pos] = TAU_ET_W'(partial_sum + partial_carry);
    assign core_sat_next[pos] = |term_sat;
  end

  logic [POSITIONS-1:0][TAU_ET_W-1:0] tau_et_seed;
  logic [POSITIONS-1:0]               tau_sat_seed;

  always_ff @(posedge clk) begin
    tau_et_seed  <= core_next;
    tau_sat_seed <= core_sat_next;
  end

  // Decode the row weights a stage ahead, to keep the decoder and its fan-out off the ring path
  logic [TAPS-1:0][COEF_W-1:0] weight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight <= ring_weights(MENU_RESET.tau_cone, MENU_RESET.tau_pu_enable);
    end else begin
      weight <= ring_weights(ring_cone, ring_enable);
    end
  end

  // Keep the densities of the centre group and the group before it
  group_rho_t centre_rho;
  group_rho_t before_rho;

  always_ff @(posedge clk) begin
    centre_rho <= rho.rho;
    before_rho <= centre_rho;
  end

  // Drop the rows outside the crossing
  logic [HOOD_ROWS-1:0][RHO_W-1:0] history_rho;

  assign history_rho = {
    sideband[STAGE_RING-1].group != LAST_GROUP ? rho.rho : '0,
    centre_rho,
    sideband[STAGE_RING-1].group != FIRST_GROUP ? before_rho : '0
  };

  // Weigh the densities of the cone rows and round once
  logic [CENTRE_ROWS-1:0][RING_W-1:0] ring_next;

  for (genvar row = 0; row < CENTRE_ROWS; row++) begin : g_ring
    logic [RING_OPERANDS-1:0][RING_SCALED_W-1:0] operands;
    logic [RING_SCALED_W-1:0] partial_sum;
    logic [RING_SCALED_W-1:0] partial_carry;
    logic [RING_SCALED_W-1:0] scaled;

    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      for (genvar bit_index = 0; bit_index < COEF_W; bit_index++) begin : g_bit
        assign operands[tap*COEF_W+bit_index] = weight[tap][bit_index]
            ? RING_SCALED_W'(history_rho[row+tap]) << bit_index : '0;
      end
    end
    assign operands[RING_OPERANDS-1] = RING_SCALED_W'(1) << (RHO_FRAC - 1);

    ery_wsum_csa #(
        .OPERANDS(RING_OPERANDS),
        .WIDTH(RING_SCALED_W)
    ) u_csa (
        .operands(operands),
        .sum(partial_sum),
        .carry(partial_carry)
    );

    assign scaled = partial_sum + partial_carry;
    assign ring_next[row] = RING_W'(scaled >> RHO_FRAC);
  end

  // Register the ring pileup of each row
  logic [CENTRE_ROWS-1:0][RING_W-1:0] ring_pileup;

  always_ff @(posedge clk) begin
    ring_pileup <= ring_next;
  end

  // Finish the seeds and keep the one candidate of each quad
  logic        [QUADS-1:0][       3:0] quad_hits;
  logic        [QUADS-1:0]             quad_seed_next;
  quad_value_t [QUADS-1:0]             quad_value_next;
  logic        [QUADS-1:0][WSUM_W-1:0] quad_cone_next;

  always_comb begin
    for (int quad = 0; quad < QUADS; quad++) begin
      quad_seed_next[quad]  = 1'b0;
      quad_value_next[quad] = '0;
      quad_cone_next[quad]  = '0;
      for (int corner = 0; corner < 4; corner++) begin
        automatic int   row = 2 * (quad / QUAD_COLS) + corner / 2;
        automatic int   phi = 2 * (quad % QUAD_COLS) + corner % 2;
        automatic int   pos = row * CORE_COLS + phi;
        automatic logic seed;

        // A full equal row seeds only at core phi 0 of instance 0, to give one seed per ring
        if (instance_zero && (&equal_first[row])) begin
          seed = column_seed[pos] && (phi == 0);
        end else begin
          seed = column_seed[pos] && row_pass[pos];
        end
        quad_hits[quad][corner] = seed;

        // Select by AND-OR, because the tie rule leaves at most one seed in the quad
        quad_seed_next[quad] |= quad_hits[quad][corner];
        quad_value_next[quad] |= quad_hits[quad][corner]
            ? {tau_sat_seed[pos], tau_et_seed[pos], 2'(corner)} : '0;
        quad_cone_next[quad] |= quad_hits[quad][corner] ? cone.et[pos] : '0;
      end
    end
  end

  logic        [QUADS-1:0]             quad_seed;
  quad_value_t [QUADS-1:0]             quad_value;
  logic        [QUADS-1:0][WSUM_W-1:0] quad_cone;

  always_ff @(posedge clk) begin
    quad_seed  <= quad_seed_next;
    quad_value <= quad_value_next;
    quad_cone  <= quad_cone_next;
  end

  // Apply the tau threshold, subtract the core from the cone, scale the cut
  logic        [QUADS-1:0]                seed_found;
  logic        [QUADS-1:0][   DIFF_W-1:0] outer_et;
  logic        [QUADS-1:0][PRODUCT_W-1:0] cut_product;
  logic        [QUADS-1:0][   RING_W-1:0] quad_ring;
  quad_value_t [QUADS-1:0]                value_cut;

  always_ff @(posedge clk) begin
    value_cut <= quad_value;
    for (int quad = 0; quad < QUADS; quad++) begin
      seed_found[quad]  <= quad_seed[quad] && (quad_value[quad].et >= tau_thr);
      outer_et[quad]    <= DIFF_W'(quad_cone[quad]) - DIFF_W'(quad_value[quad].et);
      cut_product[quad] <= PRODUCT_W'(iso_cut) * PRODUCT_W'(quad_value[quad].et);
      quad_ring[quad]   <= ring_pileup[2*(quad/QUAD_COLS)+int'(quad_value[quad].corner[1])];
    end
  end

  // Subtract the ring pileup. The cut limit is shifted down rather than the isolation up, which is
  // exact for integers (2^s * I <= L exactly when I <= L >> s) and keeps the shift off the compare.
  logic        [QUADS-1:0]                candidate_found;
  logic        [QUADS-1:0][   DIFF_W-1:0] isolation;
  logic        [QUADS-1:0][PRODUCT_W-1:0] iso_limit;
  quad_value_t [QUADS-1:0]                value_iso;

  always_ff @(posedge clk) begin
    candidate_found <= seed_found;
    value_iso       <= value_cut;
    for (int quad = 0; quad < QUADS; quad++) begin
      isolation[quad] <= outer_et[quad] - DIFF_W'(quad_ring[quad]);
      iso_limit[quad] <= cut_product[quad] >> iso_shift;
    end
  end

  // Apply the isolation cut
  logic        [QUADS-1:0] isolated;
  logic        [QUADS-1:0] out_valid;
  logic        [QUADS-1:0] out_iso;
  quad_value_t [QUADS-1:0] out_value;

  // A negative isolation counts as zero, which every limit passes
  for (genvar quad = 0; quad < QUADS; quad++) begin : g_isolated
    assign isolated[quad] = isolation[quad][DIFF_W-1]
                         || (PRODUCT_W'(isolation[quad][DIFF_W-2:0]) <= iso_limit[quad]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      out_valid <= {QUADS{sideband[STAGE_CAND-1].valid}} & candidate_found
                 & (isolated | {QUADS{!iso_only}});
    end
  end

  always_ff @(posedge clk) begin
    out_iso   <= isolated;
    out_value <= value_iso;
  end

  // Spread each quad back to its positions, with items and sort keys
  always_comb begin
    for (int pos = 0; pos < POSITIONS; pos++) begin
      automatic int quad = (pos / CORE_COLS / 2) * QUAD_COLS + (pos % CORE_COLS) / 2;
      automatic logic [1:0] corner = 2'(2 * ((pos / CORE_COLS) % 2) + pos % 2);
      automatic logic [POS_W-1:0] index = {sideband[TAU_DEPTH].group, LOCAL_POS_W'(pos)};
      automatic quad_value_t value = out_value[quad];
      automatic tau_t item = '0;

      if (out_valid[quad] && value.corner == corner) begin
        item.valid = 1'b1;
        item.et = value.et;
        item.phi = index[PHI_W-1:0];
        item.eta = index[POS_W-1:PHI_W];
        item.iso = out_iso[quad];
        item.sat = value.sat;
        cand.key[pos] = {WSUM_W'(item.et), ~index};
      end else begin
        cand.key[pos] = '0;
      end
      cand.item[pos] = item;
    end
  end

  assign cand.sb = sideband[TAU_DEPTH];

endmodule
