// Large-radius jet finder

module ery_lrjet
  import ery_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          ery_menu_if.unit   menu,
          ery_olr_if.dst     objects,
          ery_lrpiece_if.src pieces
);

  localparam int JETS = OUT_JETS;
  localparam int PAIRS = JETS * (JETS - 1) / 2;

  // Cycles after the objects at which each stage is registered
  localparam int STAGE_TABLE = 2;
  localparam int STAGE_NEAR = 3;
  localparam int STAGE_ENTRY = 6;

  if (LRJET_DEPTH != STAGE_ENTRY) begin : g_bad_depth
    $error("LRJET_DEPTH (%0d) must equal the stages of the unit (%0d)", LRJET_DEPTH, STAGE_ENTRY);
  end

  typedef logic [JETS-1:0][JETS-1:0] matrix_t;

  // Position of the pair (first, second), first < second, in the list of pairs
  function automatic int pair_index(input int first, input int second);
    return first * (2 * JETS - first - 1) / 2 + second - first - 1;
  endfunction

  function automatic matrix_t pair_matrix(input logic [PAIRS-1:0] pairs);
    matrix_t matrix;
    matrix = '0;
    for (int first = 0; first < JETS; first++) begin
      for (int second = first + 1; second < JETS; second++) begin
        matrix[first][second] = pairs[pair_index(first, second)];
        matrix[second][first] = pairs[pair_index(first, second)];
      end
    end
    return matrix;
  endfunction

  // Delay the sideband
  sideband_t [LRJET_DEPTH:0] sideband;
  logic      [LRJET_DEPTH:0] switch_marker;

  ery_sb_delay #(
      .DEPTH(LRJET_DEPTH)
  ) u_sb_delay (
      .clk(clk),
      .rst_n(rst_n),
      .sb(objects.sb),
      .sideband(sideband),
      .switch_marker(switch_marker)
  );

  // Load each active menu copy the cycle before the marker reaches the stage that uses it
  logic       [   WSUM_W-1:0]              subjet_thr;
  logic       [   WSUM_W-1:0]              seed_thr;
  lrj_deta2_t                              deta2_table;
  logic       [CORE_COLS-1:0][DPHI2_W-1:0] dphi2_table;
  logic                                    merge;
  logic       [    DR2_W-1:0]              cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      subjet_thr  <= MENU_RESET.lrj_subjet_thr;
      seed_thr    <= MENU_RESET.lrj_seed_thr;
      deta2_table <= MENU_RESET.lrj_deta2;
      dphi2_table <= MENU_RESET.dphi2;
      merge       <= MENU_RESET.lrj_merge;
      cut         <= MENU_RESET.lrj_cut;
    end else begin
      if (switch_marker[STAGE_TABLE-2]) begin
        subjet_thr  <= menu.shadow.lrj_subjet_thr;
        seed_thr    <= menu.shadow.lrj_seed_thr;
        deta2_table <= menu.shadow.lrj_deta2;
        dphi2_table <= menu.shadow.dphi2;
        merge       <= menu.shadow.lrj_merge;
      end
      if (switch_marker[STAGE_NEAR-2]) begin
        cut <= menu.shadow.lrj_cut;
      end
    end
  end

  // Capture the jets and the distances of every pair
  jet_t [ JETS-1:0]            jet_capture;
  logic [PAIRS-1:0][ETA_W-1:0] eta_distance;
  logic [PAIRS-1:0][PHI_W-1:0] phi_distance;

  always_ff @(posedge clk) begin
    jet_capture <= objects.jets;
    for (int first = 0; first < JETS; first++) begin
      for (int second = first + 1; second < JETS; second++) begin
        automatic logic [ETA_W-1:0] eta_one = objects.jets[first].eta;
        automatic logic [ETA_W-1:0] eta_other = objects.jets[second].eta;
        automatic logic [PHI_W-1:0] phi_one = objects.jets[first].phi;
        automatic logic [PHI_W-1:0] phi_other = objects.jets[second].phi;
        eta_distance[pair_index(
            first, second
        )] <= eta_one >= eta_other ? eta_one - eta_other : eta_other - eta_one;
        phi_distance[pair_index(
            first, second
        )] <= phi_one >= phi_other ? phi_one - phi_other : phi_other - phi_one;
      end
    end
  end

  // Read the tables, apply the subjet and seed thresholds and mark pairs beyond the reach
  jet_t [ JETS-1:0]              jet_table;
  logic [ JETS-1:0]              subjet_table;
  logic [ JETS-1:0]              candidate_table;
  logic [PAIRS-1:0][DETA2_W-1:0] pair_deta2;
  logic [PAIRS-1:0][DPHI2_W-1:0] pair_dphi2;
  logic [PAIRS-1:0]              pair_far;

  always_ff @(posedge clk) begin
    jet_table <= jet_capture;
    for (int jet = 0; jet < JETS; jet++) begin
      automatic logic subjet = jet_capture[jet].valid && jet_capture[jet].et >= subjet_thr;
      subjet_table[jet]    <= subjet;
      candidate_table[jet] <= subjet && jet_capture[jet].et >= seed_thr;
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_deta2[pair] <= deta2_table[eta_distance[pair]];
      pair_dphi2[pair] <= dphi2_table[phi_distance[pair]];
      pair_far[pair]   <= merge && phi_distance[pair] > PHI_W'(LRM_REACH);
    end
  end

  // Add the table entries and compare with the cut
  logic [PAIRS-1:0][DR2_W-1:0] pair_distance;
  logic [PAIRS-1:0]            pair_near;

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_distance
    assign pair_distance[pair] = DR2_W'(pair_deta2[pair]) + DR2_W'(pair_dphi2[pair]);
    assign pair_near[pair] = pair_distance[pair] <= cut && !pair_far[pair];
  end

  jet_t [ JETS-1:0] jet_near;
  logic [ JETS-1:0] subjet_near;
  logic [ JETS-1:0] candidate_near;
  logic [PAIRS-1:0] near;

  always_ff @(posedge clk) begin
    jet_near       <= jet_table;
    subjet_near    <= subjet_table;
    candidate_near <= candidate_table;
    near           <= pair_near;
  end

  // Run the greedy chain in rank order
  matrix_t            near_matrix;
  logic    [JETS-1:0] seed_next;

  assign near_matrix = pair_matrix(near);

  always_comb begin
    automatic logic [JETS-1:0] chosen = '0;
    for (int jet = 0; jet < JETS; jet++) begin
      automatic logic blocked = 1'b0;
      for (int higher = 0; higher < jet; higher++) begin
        blocked |= chosen[higher] && near_matrix[higher][jet];
      end
      chosen[jet] = candidate_near[jet] && !blocked;
    end
    seed_next = chosen;
  end

  jet_t    [JETS-1:0] jet_chain;
  logic    [JETS-1:0] subjet_chain;
  logic    [JETS-1:0] seed;
  matrix_t            near_chain;

  always_ff @(posedge clk) begin
    jet_chain    <= jet_near;
    subjet_chain <= subjet_near;
    seed         <= seed_next;
    near_chain   <= near_matrix;
  end

  // Join each subjet to its lowest near seed
  matrix_t            reach;
  matrix_t            member_next;
  logic    [JETS-1:0] unassigned_next;

  always_comb begin
    for (int owner = 0; owner < JETS; owner++) begin
      for (int jet = 0; jet < JETS; jet++) begin
        reach[owner][jet] = seed[owner] && (owner == jet || near_chain[owner][jet]);
      end
    end
    for (int jet = 0; jet < JETS; jet++) begin
      automatic logic taken = 1'b0;
      for (int owner = 0; owner < JETS; owner++) begin
        member_next[owner][jet] = subjet_chain[jet] && reach[owner][jet] && !taken;
        taken |= reach[owner][jet];
      end
      unassigned_next[jet] = subjet_chain[jet] && !taken;
    end
  end

  // Reduce the ET of the members of each seed to a sum and a carry
  logic [JETS-1:0][LRJ_SUM_W-1:0] partial_sum_next;
  logic [JETS-1:0][LRJ_SUM_W-1:0] partial_carry_next;

  for (genvar owner = 0; owner < JETS; owner++) begin : g_csa
    logic [JETS-1:0][LRJ_SUM_W-1:0] operands;

    for (genvar jet = 0; jet < JETS; jet++) begin : g_operand
      assign operands[jet] = member_next[owner][jet] ? LRJ_SUM_W'(jet_chain[jet].et) : '0;
    end

    ery_wsum_csa #(
        .OPERANDS(JETS),
        .WIDTH(LRJ_SUM_W)
    ) u_csa (
        .operands(operands),
        .sum(partial_sum_next[owner]),
        .carry(partial_carry_next[owner])
    );
  end

  jet_t    [JETS-1:0]                jet_member;
  logic    [JETS-1:0]                seed_member;
  logic    [JETS-1:0]                unassigned;
  matrix_t                           member;
  logic    [JETS-1:0][LRJ_SUM_W-1:0] partial_sum;
  logic    [JETS-1:0][LRJ_SUM_W-1:0] partial_carry;

  always_ff @(posedge clk) begin
    jet_member    <= jet_chain;
    seed_member   <= seed;
    unassigned    <= unassigned_next;
    member        <= member_next;
    partial_sum   <= partial_sum_next;
    partial_carry <= partial_carry_next;
  end

  // Finish the sums and form the entry of every jet
  lrpiece_t [JETS-1:0] entry;

  always_comb begin
    for (int owner = 0; owner < JETS; owner++) begin
      automatic logic [LRJ_SUBJETS_W-1:0] count = '0;
      automatic logic sat = 1'b0;
      for (int jet = 0; jet < JETS; jet++) begin
        count = count + LRJ_SUBJETS_W'(member[owner][jet]);
        sat |= member[owner][jet] && jet_member[jet].sat;
      end
      entry[owner].jet = jet_member[owner];
      if (seed_member[owner]) begin
        entry[owner].piece = '{
            sat: sat,
            subjets: count,
            sum: partial_sum[owner] + partial_carry[owner],
            kind: PIECE_SEED
        };
      end else if (unassigned[owner]) begin
        entry[owner].piece = '{
            sat: jet_member[owner].sat,
            subjets: LRJ_SUBJETS_W'(1),
            sum: LRJ_SUM_W'(jet_member[owner].et),
            kind: PIECE_SUBJET
        };
      end else begin
        entry[owner].piece = '0;
      end
    end
  end

  // Clear the entries in reset as well, because a reset of one cycle would otherwise load
  // those of a crossing whose sideband it clears
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pieces.pieces <= '0;
    end else begin
      pieces.pieces <= sideband[STAGE_ENTRY-1].valid ? entry : '0;
    end
  end

  assign pieces.sb = sideband[STAGE_ENTRY];

endmodule
