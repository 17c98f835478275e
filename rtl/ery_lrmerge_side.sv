// Large-radius merging at one boundary

module ery_lrmerge_side
  import ery_pkg::*;
#(
    parameter int SIDE = SIDE_LOW
) (
    input logic                  clk,
    input logic [INSTANCE_W-1:0] instance_id,

    // Neighbour words of this boundary, into flops
    // verilator lint_off UNUSEDSIGNAL
    // The spare header bits carry nothing
    input nb_word_t nb_in,
    // verilator lint_on UNUSEDSIGNAL

    // Own words of this boundary as sent, and the crossing's header at the sampling stages
    input logic     [     OUT_JETS-1:0][NB_SLOT_W-1:0] own_slots,
    input logic     [       BCID_W-1:0] jets_bcid,
    input logic     [  LRM_CHECK_W-1:0] jets_check,
    input logic     [       BCID_W-1:0] pieces_bcid,
    input logic     [  LRM_CHECK_W-1:0] pieces_check,
    input lrpiece_t [     OUT_JETS-1:0] own_pieces,

    // Active menu copies
    input lrj_deta2_t                        deta2_table,
    input logic       [LRM_REACH:0][DPHI2_W-1:0] dphi2_table,
    input logic       [    DR2_W-1:0]              cut,
    input logic                                  merge,

    output logic                               absent,
    output logic   [OUT_JETS-1:0]              kept,
    output logic   [OUT_JETS-1:0][OUT_JETS-1:0] merged,
    output piece_t [OUT_JETS-1:0]              other_pieces
);

  localparam int JETS = OUT_JETS;
  localparam logic OWN_HALF = SIDE == SIDE_HIGH;
  localparam int ROUNDS = 2 * JETS;
  localparam int ROUND_STAGES = 4;
  localparam int ROUNDS_PER_STAGE = ROUNDS / ROUND_STAGES;

  // Cycles after the objects at which each stage is registered
  localparam int STAGE_JETS = NB_JETS_STAGE + 1;
  localparam int STAGE_ORDER = STAGE_JETS + 1;
  localparam int STAGE_TABLE = STAGE_ORDER + 1;
  localparam int STAGE_NEAR = STAGE_TABLE + 1;
  localparam int STAGE_PIECES = NB_PIECES_STAGE + 1;
  localparam int STAGE_TAKE = STAGE_PIECES + 1;
  localparam int STAGE_KEPT = STAGE_TAKE + ROUND_STAGES;

  if (ROUNDS_PER_STAGE * ROUND_STAGES < ROUNDS) begin : g_bad_rounds
    $error("%0d stages of %0d rounds miss the %0d rounds", ROUND_STAGES, ROUNDS_PER_STAGE, ROUNDS);
  end

  typedef logic [JETS-1:0][JETS-1:0] matrix_t;

  function automatic logic [DPHI2_W-1:0] dphi2_at(input logic [PHI_W-1:0] step);
    return step[PHI_W-1] ? dphi2_table[LRM_REACH] : dphi2_table[step[PHI_W-2:0]];
  endfunction

  // Sample the neighbour every cycle
  logic                            sampled_valid;
  nb_kind_e                        sampled_kind;
  logic     [      BCID_W-1:0]     sampled_bcid;
  logic     [ LRM_CHECK_W-1:0]     sampled_check;
  jet_t     [        JETS-1:0]     other_jets;
  piece_t   [        JETS-1:0]     other_slots;

  always_ff @(posedge clk) begin
    sampled_valid <= nb_in.valid;
    sampled_kind  <= nb_in.kind;
    sampled_bcid  <= nb_in.bcid;
    sampled_check <= nb_in.check;
    other_jets    <= nb_in.slots;
  end

  assign other_slots = other_jets;

  // Check the jet word and keep the own jets of this half
  logic jets_ok;

  assign jets_ok = sampled_valid && sampled_kind == NB_JETS && sampled_bcid == jets_bcid
                && sampled_check == jets_check;

  logic [STAGE_PIECES:STAGE_ORDER] jets_ok_at;
  jet_t [JETS-1:0] own_jets_at;

  always_ff @(posedge clk) begin
    own_jets_at <= own_slots;
    jets_ok_at  <= {jets_ok_at[STAGE_PIECES-1:STAGE_ORDER], jets_ok};
  end

  // Compare every own jet with every jet of the other side
  // The other side's global phi is lower except across the ring's closing boundary.
  logic other_lower;

  assign other_lower = SIDE == SIDE_HIGH ? instance_id == INSTANCE_W'(NUM_INSTANCES - 1)
                                         : instance_id != '0;

  matrix_t                     reach_order;
  matrix_t                     before_order;
  logic    [JETS-1:0][JETS-1:0][ETA_W-1:0] eta_distance;
  logic    [JETS-1:0][JETS-1:0][PHI_W-1:0] phi_distance;

  always_ff @(posedge clk) begin
    for (int own = 0; own < JETS; own++) begin
      for (int other = 0; other < JETS; other++) begin
        automatic logic [ETA_W-1:0] own_eta = own_jets_at[own].eta;
        automatic logic [ETA_W-1:0] other_eta = other_jets[other].eta;
        automatic logic [PHI_W-1:0] own_phi = own_jets_at[own].phi;
        automatic logic [PHI_W-1:0] other_phi = other_jets[other].phi;
        automatic logic [PHI_W-1:0] step = SIDE == SIDE_HIGH ? other_phi - own_phi
                                                             : own_phi - other_phi;
        reach_order[own][other] <= own_jets_at[own].valid && own_phi[PHI_W-1] == OWN_HALF
            && other_jets[other].valid && other_phi[PHI_W-1] != OWN_HALF
            && step <= PHI_W'(LRM_REACH);
        before_order[own][other] <= {other_jets[other].et, ~other_eta, other_lower}
                                  > {own_jets_at[own].et, ~own_eta, !other_lower};
        eta_distance[own][other] <= own_eta >= other_eta ? own_eta - other_eta
                                                         : other_eta - own_eta;
        phi_distance[own][other] <= step;
      end
    end
  end

  // Read the tables
  matrix_t                     reach_table;
  matrix_t                     before_table;
  logic    [JETS-1:0][JETS-1:0][DETA2_W-1:0] pair_deta2;
  logic    [JETS-1:0][JETS-1:0][DPHI2_W-1:0] pair_dphi2;

  always_ff @(posedge clk) begin
    reach_table  <= reach_order;
    before_table <= before_order;
    for (int own = 0; own < JETS; own++) begin
      for (int other = 0; other < JETS; other++) begin
        pair_deta2[own][other] <= deta2_table[eta_distance[own][other]];
        pair_dphi2[own][other] <= dphi2_at(phi_distance[own][other]);
      end
    end
  end

  // Add the entries and compare with the cut
  matrix_t near_next;
  matrix_t yields_next;
  matrix_t leads_next;

  always_comb begin
    for (int own = 0; own < JETS; own++) begin
      for (int other = 0; other < JETS; other++) begin
        automatic logic [DR2_W-1:0] distance = DR2_W'(pair_deta2[own][other])
                                             + DR2_W'(pair_dphi2[own][other]);
        near_next[own][other] = reach_table[own][other] && distance <= cut;
      end
    end
    yields_next = near_next & before_table;
    leads_next  = near_next & ~before_table;
  end

  // Hold the pairs until the seeds are resolved
  matrix_t yields_at[STAGE_NEAR:STAGE_KEPT];
  matrix_t leads_at [STAGE_NEAR:STAGE_KEPT];

  always_ff @(posedge clk) begin
    yields_at[STAGE_NEAR] <= yields_next;
    leads_at[STAGE_NEAR]  <= leads_next;
    for (int stage = STAGE_NEAR + 1; stage <= STAGE_KEPT; stage++) begin
      yields_at[stage] <= yields_at[stage-1];
      leads_at[stage]  <= leads_at[stage-1];
    end
  end

  // Take the side when both words match the crossing and the menu merges
  logic pieces_ok;
  logic take;

  assign pieces_ok = sampled_valid && sampled_kind == NB_PIECES && sampled_bcid == pieces_bcid
                  && sampled_check == pieces_check;
  assign take = merge && jets_ok_at[STAGE_PIECES] && pieces_ok;

  logic   [JETS-1:0] own_seed_next;
  logic   [JETS-1:0] other_seed_next;
  logic   [JETS-1:0] other_subjet_next;

  always_comb begin
    for (int slot = 0; slot < JETS; slot++) begin
      own_seed_next[slot] = own_pieces[slot].piece.kind == PIECE_SEED
          && own_pieces[slot].jet.valid && own_pieces[slot].jet.phi[PHI_W-1] == OWN_HALF;
      other_seed_next[slot] = take && other_slots[slot].kind == PIECE_SEED;
      other_subjet_next[slot] = take && other_slots[slot].kind == PIECE_SUBJET;
    end
  end

  logic   [JETS-1:0] own_seed_at   [STAGE_TAKE:STAGE_KEPT];
  logic   [JETS-1:0] other_seed_at [STAGE_TAKE:STAGE_KEPT];
  logic   [JETS-1:0] other_subjet_at[STAGE_TAKE:STAGE_KEPT];
  piece_t [JETS-1:0] other_at      [STAGE_TAKE:STAGE_KEPT];

  always_ff @(posedge clk) begin
    absent <= merge && !take;
    own_seed_at[STAGE_TAKE]     <= own_seed_next;
    other_seed_at[STAGE_TAKE]   <= other_seed_next;
    other_subjet_at[STAGE_TAKE] <= other_subjet_next;
    other_at[STAGE_TAKE]        <= other_slots;
    for (int stage = STAGE_TAKE + 1; stage <= STAGE_KEPT; stage++) begin
      own_seed_at[stage]     <= own_seed_at[stage-1];
      other_seed_at[stage]   <= other_seed_at[stage-1];
      other_subjet_at[stage] <= other_subjet_at[stage-1];
      other_at[stage]        <= other_at[stage-1];
    end
  end

  // Resolve the seeds of both sides in unrolled rounds
  // Each round recomputes every seed from the other side's previous round. A chain of
  // blocking seeds alternates sides and holds at most 2 x 12 seeds, so 24 rounds from the
  // seeds themselves give the exact result of taking them in ring order.
  logic [JETS-1:0] kept_own_at  [STAGE_TAKE+1:STAGE_KEPT];
  logic [JETS-1:0] kept_other_at[STAGE_TAKE+1:STAGE_KEPT];

  for (genvar stage = STAGE_TAKE; stage < STAGE_KEPT; stage++) begin : g_round_stage
    logic [JETS-1:0] own_start;
    logic [JETS-1:0] other_start;
    logic [JETS-1:0] own_next;
    logic [JETS-1:0] other_next;

    if (stage == STAGE_TAKE) begin : g_first
      assign own_start   = own_seed_at[stage];
      assign other_start = other_seed_at[stage];
    end else begin : g_next
      assign own_start   = kept_own_at[stage];
      assign other_start = kept_other_at[stage];
    end

    always_comb begin
      automatic logic [JETS-1:0] own_round = own_start;
      automatic logic [JETS-1:0] other_round = other_start;
      for (int round = 0; round < ROUNDS_PER_STAGE; round++) begin
        automatic logic [JETS-1:0] own_step;
        automatic logic [JETS-1:0] other_step;
        for (int own = 0; own < JETS; own++) begin
          own_step[own] = own_seed_at[stage][own] && !(|(yields_at[stage][own] & other_round));
        end
        for (int other = 0; other < JETS; other++) begin
          automatic logic blocked = 1'b0;
          for (int own = 0; own < JETS; own++) begin
            blocked |= leads_at[stage][own][other] && own_round[own];
          end
          other_step[other] = other_seed_at[stage][other] && !blocked;
        end
        own_round   = own_step;
        other_round = other_step;
      end
      own_next   = own_round;
      other_next = other_round;
    end

    always_ff @(posedge clk) begin
      kept_own_at[stage+1]   <= own_next;
      kept_other_at[stage+1] <= other_next;
    end
  end

  // Merge every piece left on the other side into its first near kept own seed
  matrix_t near_kept;

  always_comb begin
    near_kept = yields_at[STAGE_KEPT] | leads_at[STAGE_KEPT];
    for (int other = 0; other < JETS; other++) begin
      automatic logic moves = other_subjet_at[STAGE_KEPT][other]
          || (other_seed_at[STAGE_KEPT][other] && !kept_other_at[STAGE_KEPT][other]);
      automatic logic found = 1'b0;
      for (int own = 0; own < JETS; own++) begin
        automatic logic hit = kept_own_at[STAGE_KEPT][own] && near_kept[own][other];
        merged[own][other] = moves && hit && !found;
        found |= hit;
      end
    end
  end

  assign kept = kept_own_at[STAGE_KEPT];
  assign other_pieces = other_at[STAGE_KEPT];

endmodule
