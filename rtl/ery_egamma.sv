// E/gamma cluster finder

module ery_egamma
  import ery_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic            [INSTANCE_W-1:0] instance_id,
          ery_menu_if.unit                  menu,
          ery_hood_if.dst                   hood,
          ery_cand_if.src                   cand
);

  localparam int CENTRE_ROWS = ROWS_PER_GROUP;
  localparam int LOCAL_POS_W = $clog2(POSITIONS);
  localparam int NEIGHBOURS = 4;
  localparam int RING_HALF = 2;
  localparam int RING_SPAN = 2 * RING_HALF + 1;
  localparam int RING_EDGE = RING_SPAN - 1;
  localparam int RING_TERMS = RING_SPAN * RING_SPAN - (RING_SPAN - 2) * (RING_SPAN - 2);
  localparam int RING_W = TOWER_ET_W + $clog2(RING_TERMS);
  localparam int RING_ROW_FIRST = HOOD_ROW_CENTRE - RING_HALF;
  localparam int RING_ROWS = CENTRE_ROWS + RING_EDGE;
  localparam int RING_COL_FIRST = CORE_COL_FIRST - RING_HALF;
  localparam int RING_COLS = CORE_COLS + RING_EDGE;
  localparam int COMPRESS_WAYS = 4;
  localparam int PRODUCT_W = EG_ET_W + EG_CUT_W;
  localparam int ISO_W = RING_W + EG_CUT_SHIFT;

  // Cycles after the neighbourhood at which the menu-dependent stages are registered
  localparam int STAGE_SEED = 1;
  localparam int STAGE_CAND = 2;

  if (EGAMMA_DEPTH != STAGE_CAND) begin : g_bad_depth
    $error("EGAMMA_DEPTH (%0d) must equal the stages of the unit (%0d)", EGAMMA_DEPTH, STAGE_CAND);
  end

  typedef logic [TOWER_ET_W-1:0] et_t;
  typedef logic [RING_W-1:0] ring_t;

  typedef struct packed {
    logic                sat;
    logic [CAL_ET_W-1:0] had;
    logic [CAL_ET_W-1:0] em;
  } part_t;

  typedef struct packed {
    ring_t sum;
    ring_t carry;
  } ring_pair_t;

  function automatic part_t part_at(int row, int col);
    return
    '{sat: hood.rows[row][col].sat, had: hood.rows[row][col].had, em: hood.rows[row][col].em}
    ;
  endfunction

  function automatic ring_pair_t full_add(ring_t a, ring_t b, ring_t c);
    ring_pair_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic ring_pair_t compress(ring_t a, ring_t b, ring_t c, ring_t d);
    ring_pair_t first;
    first = full_add(a, b, c);
    return full_add(first.sum, first.carry, d);
  endfunction

  // Delay the sideband
  sideband_t [EGAMMA_DEPTH:0] sideband;
  logic      [EGAMMA_DEPTH:0] switch_marker;

  ery_sb_delay #(
      .DEPTH(EGAMMA_DEPTH)
  ) u_sb_delay (
      .clk(clk),
      .rst_n(rst_n),
      .sb(hood.sb),
      .sideband(sideband),
      .switch_marker(switch_marker)
  );

  // Load each active menu copy the cycle before the marker reaches the stage that uses it
  logic [CAL_ET_W-1:0] seed_thr;
  logic [CAL_ET_W-1:0] seed_thr_now;
  logic [ EG_ET_W-1:0] eg_thr;
  logic [EG_CUT_W-1:0] hoe_cut;
  logic [EG_CUT_W-1:0] iso_cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seed_thr <= MENU_RESET.eg_seed_thr;
      eg_thr   <= MENU_RESET.eg_thr;
      hoe_cut  <= MENU_RESET.eg_hoe_cut;
      iso_cut  <= MENU_RESET.eg_iso_cut;
    end else begin
      if (switch_marker[STAGE_SEED-1]) begin
        seed_thr <= menu.shadow.eg_seed_thr;
      end
      if (switch_marker[STAGE_CAND-2]) begin
        eg_thr  <= menu.shadow.eg_thr;
        hoe_cut <= menu.shadow.eg_hoe_cut;
        iso_cut <= menu.shadow.eg_iso_cut;
      end
    end
  end

  // The seed stage takes the neighbourhood straight from the input, so the marked beat
  // bypasses the active copy of the seed threshold.
  assign seed_thr_now = switch_marker[STAGE_SEED-1] ? menu.shadow.eg_seed_thr : seed_thr;

  logic instance_zero;

  assign instance_zero = instance_id == '0;

  // Compare each centre row with its first tower, for the full-row rule
  logic [CENTRE_ROWS-1:0][NUM_COLS-1:1] equal_first;

  always_ff @(posedge clk) begin
    for (int row = 0; row < CENTRE_ROWS; row++) begin
      for (int col = 1; col < NUM_COLS; col++) begin
        equal_first[row][col] <= hood.rows[HOOD_ROW_CENTRE+row][col].em
                              == hood.rows[HOOD_ROW_CENTRE+row][0].em;
      end
    end
  end

  // Add tower ET around the centre rows
  et_t [RING_ROWS-1:0][RING_COLS-1:0] tower_et;

  always_ff @(posedge clk) begin
    for (int row = 0; row < RING_ROWS; row++) begin
      for (int col = 0; col < RING_COLS; col++) begin
        tower_et[row][col] <= TOWER_ET_W'(hood.rows[RING_ROW_FIRST+row][RING_COL_FIRST+col].em)
                            + TOWER_ET_W'(hood.rows[RING_ROW_FIRST+row][RING_COL_FIRST+col].had);
      end
    end
  end

  // Compare with the neighbours, add the cluster with its best neighbour
  logic [CENTRE_ROWS-1:0][CORE_COLS-1:0]              column_seed;
  logic [CENTRE_ROWS-1:0][CORE_COLS-1:0]              row_pass;
  logic [CENTRE_ROWS-1:0][CORE_COLS-1:0]              cluster_sat;
  logic [CENTRE_ROWS-1:0][CORE_COLS-1:0][EG_ET_W-1:0] cluster_et;
  logic [CENTRE_ROWS-1:0][CORE_COLS-1:0][EG_ET_W-1:0] cluster_had;

  always_ff @(posedge clk) begin
    for (int row = 0; row < CENTRE_ROWS; row++) begin
      for (int phi = 0; phi < CORE_COLS; phi++) begin
        automatic int hood_row = HOOD_ROW_CENTRE + row;
        automatic int col = CORE_COL_FIRST + phi;
        automatic part_t centre = part_at(hood_row, col);
        automatic part_t neighbour[NEIGHBOURS];
        automatic logic [NEIGHBOURS-1:0] first_best;
        automatic logic [EG_ET_W-1:0] et_sum[NEIGHBOURS];
        automatic logic [EG_ET_W-1:0] had_sum[NEIGHBOURS];
        automatic logic [EG_ET_W-1:0] et_best = '0;
        automatic logic [EG_ET_W-1:0] had_best = '0;
        automatic logic sat_best = 1'b0;
        automatic logic column_pass = 1'b1;

        // Compare with the rows above and below
        for (int step = -1; step <= 1; step++) begin
          column_pass &= centre.em > hood.rows[hood_row-1][col+step].em;
          column_pass &= centre.em >= hood.rows[hood_row+1][col+step].em;
        end

        column_seed[row][phi] <= (centre.em != '0) && (centre.em >= seed_thr_now) && column_pass;
        row_pass[row][phi] <= (centre.em > hood.rows[hood_row][col-1].em)
                           && (centre.em >= hood.rows[hood_row][col+1].em);

        // Ties go to the earlier neighbour in the order up, left, right, down
        neighbour[0] = part_at(hood_row - 1, col);
        neighbour[1] = part_at(hood_row, col - 1);
        neighbour[2] = part_at(hood_row, col + 1);
        neighbour[3] = part_at(hood_row + 1, col);
        for (int first = 0; first < NEIGHBOURS; first++) begin
          first_best[first] = 1'b1;
          for (int other = 0; other < NEIGHBOURS; other++) begin
            if (other < first) begin
              first_best[first] &= neighbour[first].em > neighbour[other].em;
            end else if (other > first) begin
              first_best[first] &= neighbour[first].em >= neighbour[other].em;
            end
          end
        end

        // Add the centre to every neighbour while the compares settle, then select by the
        // one-hot flag, to keep this stage one compare and one select deep after the input.
        for (int first = 0; first < NEIGHBOURS; first++) begin
          et_sum[first]  = EG_ET_W'(centre.em) + EG_ET_W'(neighbour[first].em);
          had_sum[first] = EG_ET_W'(centre.had) + EG_ET_W'(neighbour[first].had);
          et_best |= {EG_ET_W{first_best[first]}} & et_sum[first];
          had_best |= {EG_ET_W{first_best[first]}} & had_sum[first];
          sat_best |= first_best[first] & neighbour[first].sat;
        end

        cluster_et[row][phi]  <= et_best;
        cluster_had[row][phi] <= had_best;
        cluster_sat[row][phi] <= centre.sat || sat_best;
      end
    end
  end

  // Gather the isolation ring, 5 x 5 less the inner 3 x 3
  ring_t [CENTRE_ROWS-1:0][CORE_COLS-1:0][RING_TERMS-1:0] ring_terms;

  always_comb begin
    for (int row = 0; row < CENTRE_ROWS; row++) begin
      for (int phi = 0; phi < CORE_COLS; phi++) begin
        automatic int term = 0;

        for (int step = 0; step < RING_SPAN; step++) begin
          ring_terms[row][phi][term]   = RING_W'(tower_et[row][phi+step]);
          ring_terms[row][phi][term+1] = RING_W'(tower_et[row+RING_EDGE][phi+step]);
          term += 2;
        end
        for (int step = 1; step < RING_EDGE; step++) begin
          ring_terms[row][phi][term]   = RING_W'(tower_et[row+step][phi]);
          ring_terms[row][phi][term+1] = RING_W'(tower_et[row+step][phi+RING_EDGE]);
          term += 2;
        end
      end
    end
  end

  // Compress the ring to a sum and a carry
  ring_pair_t [CENTRE_ROWS-1:0][CORE_COLS-1:0] ring_saved;

  always_comb begin
    for (int row = 0; row < CENTRE_ROWS; row++) begin
      for (int phi = 0; phi < CORE_COLS; phi++) begin
        automatic ring_pair_t level_one[  RING_TERMS/COMPRESS_WAYS];
        automatic ring_pair_t level_two[RING_TERMS/COMPRESS_WAYS/2];

        for (int group = 0; group < RING_TERMS / COMPRESS_WAYS; group++) begin
          level_one[group] = compress(
            ring_terms[row][phi][COMPRESS_WAYS*group],
            ring_terms[row][phi][COMPRESS_WAYS*group+1],
            ring_terms[row][phi][COMPRESS_WAYS*group+2],
            ring_terms[row][phi][COMPRESS_WAYS*group+3]
          );
        end
        for (int group = 0; group < RING_TERMS / COMPRESS_WAYS / 2; group++) begin
          level_two[group] = compress(
            level_one[2*group].sum,
            level_one[2*group].carry,
            level_one[2*group+1].sum,
            level_one[2*group+1].carry
          );
        end
        ring_saved[row][phi] =
            compress(level_two[0].sum, level_two[0].carry, level_two[1].sum, level_two[1].carry);
      end
    end
  end

  // Finish the seed and the ring, apply the thresholds and cuts, format items and sort keys
  logic [GROUP_W-1:0] out_group;

  assign out_group = sideband[STAGE_CAND-1].group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand.item <= '0;
      cand.key  <= '0;
    end else begin
      for (int pos = 0; pos < POSITIONS; pos++) begin
        automatic int row = pos / CORE_COLS;
        automatic int phi = pos % CORE_COLS;
        automatic logic [POS_W-1:0] index = {out_group, LOCAL_POS_W'(pos)};
        automatic logic [PRODUCT_W-1:0] hoe_limit;
        automatic logic [PRODUCT_W-1:0] iso_limit;
        automatic ring_t ring_et;
        automatic logic seed;
        automatic eg_t item = '0;

        // A full equal row seeds only at core phi 0 of instance 0, to give one seed per ring
        if (instance_zero && (&equal_first[row])) begin
          seed = column_seed[row][phi] && (phi == 0);
        end else begin
          seed = column_seed[row][phi] && row_pass[row][phi];
        end

        hoe_limit = PRODUCT_W'(hoe_cut) * PRODUCT_W'(cluster_et[row][phi]);
        iso_limit = PRODUCT_W'(iso_cut) * PRODUCT_W'(cluster_et[row][phi]);
        ring_et   = ring_saved[row][phi].sum + ring_saved[row][phi].carry;

        if (sideband[STAGE_CAND-1].valid && seed && (cluster_et[row][phi] >= eg_thr)) begin
          item.valid = 1'b1;
          item.et = cluster_et[row][phi];
          item.phi = index[PHI_W-1:0];
          item.eta = index[POS_W-1:PHI_W];
          item.iso = {ring_et, EG_CUT_SHIFT'(0)} <= ISO_W'(iso_limit);
          item.hoe = PRODUCT_W'({cluster_had[row][phi], EG_CUT_SHIFT'(0)}) <= hoe_limit;
          item.sat = cluster_sat[row][phi];
          cand.key[pos] <= {WSUM_W'(item.et), ~index};
        end else begin
          cand.key[pos] <= '0;
        end
        cand.item[pos] <= item;
      end
    end
  end

  assign cand.sb = sideband[EGAMMA_DEPTH];

endmodule
