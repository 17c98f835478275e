// Large-radius jet merging across instance boundaries

module ery_lrmerge
  import ery_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [INSTANCE_W-1:0] instance_id,

          ery_menu_if.unit    menu,
          ery_olr_if.dst      objects,
          ery_lrpiece_if.dst  pieces,
          ery_lrjet_if.src    lrjets,

    // Neighbour words, from flops and into flops
    output nb_word_t nb_low_out,
    output nb_word_t nb_high_out,
    input  nb_word_t nb_low_in,
    input  nb_word_t nb_high_in
);

  localparam int JETS = OUT_JETS;
  localparam int PAIRS = JETS * (JETS - 1) / 2;
  localparam int RANK_W = $clog2(JETS);
  localparam int MEMBERS_W = $clog2((JETS + 1) * LRM_SUBJETS_MAX + 1);
  localparam int ROUNDED_W = LRM_SUM_W - LRJ_ET_SHIFT + 1;
  localparam logic [LRM_SUM_W:0] ROUND_HALF = (LRM_SUM_W + 1)'(1) << (LRJ_ET_SHIFT - 1);
  localparam int CHECK_BITS = 1 + DR2_W + LRJ_DETA_ENTRIES * DETA2_W + (LRM_REACH + 1) * DPHI2_W;

  // Cycles after the objects at which each stage is registered
  localparam int STAGE_JETS = NB_JETS_STAGE + 1;
  localparam int STAGE_TABLE = STAGE_JETS + 2;
  localparam int STAGE_NEAR = STAGE_TABLE + 1;
  localparam int STAGE_PIECES = NB_PIECES_STAGE + 1;
  localparam int STAGE_TAKE = STAGE_PIECES + 1;
  localparam int STAGE_KEPT = STAGE_TAKE + 4;
  localparam int STAGE_MERGE = STAGE_KEPT + 1;
  localparam int STAGE_SUM = STAGE_MERGE + 1;
  localparam int STAGE_ORDER = STAGE_SUM + 1;
  localparam int STAGE_LIST = STAGE_ORDER + 1;
  localparam int DEPTH = LRJET_DEPTH + LRMERGE_DEPTH;

  if (DEPTH != STAGE_LIST) begin : g_bad_depth
    $error("LRJET_DEPTH + LRMERGE_DEPTH (%0d) must equal the stages of the unit (%0d)", DEPTH,
           STAGE_LIST);
  end

  typedef logic [LRM_REACH:0][DPHI2_W-1:0] dphi2_reach_t;

  // Position of the pair (first, second), first < second, in the list of pairs
  function automatic int pair_index(input int first, input int second);
    return first * (2 * JETS - first - 1) / 2 + second - first - 1;
  endfunction

  typedef logic [LRM_CHECK_W-1:0][CHECK_BITS-1:0] check_masks_t;

  // CRC of a message, one bit at a time, for the constants below
  function automatic logic [LRM_CHECK_W-1:0] serial_check(input logic [CHECK_BITS-1:0] message,
                                                          input logic [LRM_CHECK_W-1:0] start);
    logic [LRM_CHECK_W-1:0] crc;
    crc = start;
    for (int position = CHECK_BITS - 1; position >= 0; position--) begin
      automatic logic feedback = crc[LRM_CHECK_W-1] ^ message[position];
      crc = {crc[LRM_CHECK_W-2:0], 1'b0} ^ (feedback ? LRM_CHECK_POLY : '0);
    end
    return crc;
  endfunction

  // Message bits that enter each bit of the check word
  function automatic check_masks_t check_masks();
    check_masks_t masks;
    for (int position = 0; position < CHECK_BITS; position++) begin
      automatic logic [LRM_CHECK_W-1:0] column = serial_check(CHECK_BITS'(1) << position, '0);
      for (int bit_index = 0; bit_index < LRM_CHECK_W; bit_index++) begin
        masks[bit_index][position] = column[bit_index];
      end
    end
    return masks;
  endfunction

  localparam logic [LRM_CHECK_W-1:0] CHECK_START = serial_check('0, LRM_CHECK_INIT);
  localparam check_masks_t CHECK_MASKS = check_masks();

  // CRC of the fields that the boundary rule reads, most significant bit of each first
  // The CRC is linear in the message, so each bit is one balanced XOR tree.
  function automatic logic [LRM_CHECK_W-1:0] check_word(
      input logic merge_field, input logic [DR2_W-1:0] cut_field, input lrj_deta2_t deta2_field,
      input dphi2_reach_t dphi2_field);
    logic [CHECK_BITS-1:0] message;
    logic [LRM_CHECK_W-1:0] crc;
    message = CHECK_BITS'({merge_field, cut_field});
    for (int entry = 0; entry < LRJ_DETA_ENTRIES; entry++) begin
      message = {message[CHECK_BITS-DETA2_W-1:0], deta2_field[entry]};
    end
    for (int entry = 0; entry <= LRM_REACH; entry++) begin
      message = {message[CHECK_BITS-DPHI2_W-1:0], dphi2_field[entry]};
    end
    for (int bit_index = 0; bit_index < LRM_CHECK_W; bit_index++) begin
      crc[bit_index] = CHECK_START[bit_index] ^ ^(message & CHECK_MASKS[bit_index]);
    end
    return crc;
  endfunction

  localparam logic [LRM_CHECK_W-1:0] CHECK_RESET = check_word(
      MENU_RESET.lrj_merge, MENU_RESET.lrj_cut, MENU_RESET.lrj_deta2, MENU_RESET.dphi2[LRM_REACH:0]);

  // Delay the sideband
  sideband_t [DEPTH:0] sideband;
  logic      [DEPTH:0] switch_marker;

  ery_sb_delay #(
      .DEPTH(DEPTH)
  ) u_sb_delay (
      .clk(clk),
      .rst_n(rst_n),
      .sb(objects.sb),
      .sideband(sideband),
      .switch_marker(switch_marker)
  );

  // Load each active menu copy the cycle before the marker reaches the stage that uses it
  // The jet words leave one cycle after the objects, so the check word of a marked crossing
  // is taken from the shadow menu in the marker's own cycle and kept as the copy. The shadow
  // menu cannot change while a switch is in flight.
  logic         [LRM_CHECK_W-1:0] check_shadow;
  logic         [LRM_CHECK_W-1:0] check_copy;
  logic         [LRM_CHECK_W-1:0] check_now;
  lrj_deta2_t                     deta2_table;
  dphi2_reach_t                   dphi2_table;
  logic         [      DR2_W-1:0] cut;
  logic                           merge;
  logic         [     WSUM_W-1:0] lrj_thr;

  assign check_shadow = check_word(
      menu.shadow.lrj_merge, menu.shadow.lrj_cut, menu.shadow.lrj_deta2, menu.shadow.dphi2[LRM_REACH:0]);
  assign check_now = switch_marker[0] ? check_shadow : check_copy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_copy  <= CHECK_RESET;
      deta2_table <= MENU_RESET.lrj_deta2;
      dphi2_table <= MENU_RESET.dphi2[LRM_REACH:0];
      cut         <= MENU_RESET.lrj_cut;
      merge       <= MENU_RESET.lrj_merge;
      lrj_thr     <= MENU_RESET.lrj_thr;
    end else begin
      check_copy <= check_now;
      if (switch_marker[STAGE_TABLE-2]) begin
        deta2_table <= menu.shadow.lrj_deta2;
        dphi2_table <= menu.shadow.dphi2[LRM_REACH:0];
      end
      if (switch_marker[STAGE_NEAR-2]) begin
        cut <= menu.shadow.lrj_cut;
      end
      if (switch_marker[STAGE_TAKE-2]) begin
        merge <= menu.shadow.lrj_merge;
      end
      if (switch_marker[STAGE_ORDER-2]) begin
        lrj_thr <= menu.shadow.lrj_thr;
      end
    end
  end

  // Keep the check word with its crossing
  logic [STAGE_PIECES:1][LRM_CHECK_W-1:0] check_at;

  always_ff @(posedge clk) begin
    check_at <= {check_at[STAGE_PIECES-1:1], check_now};
  end

  // Build the words of both boundaries
  nb_word_t [LRM_SIDES-1:0] jets_word;
  nb_word_t [LRM_SIDES-1:0] pieces_word;

  always_comb begin
    for (int side = 0; side < LRM_SIDES; side++) begin
      jets_word[side] = '0;
      jets_word[side].valid = 1'b1;
      jets_word[side].kind = NB_JETS;
      jets_word[side].bcid = objects.sb.bcid;
      jets_word[side].check = check_now;
      pieces_word[side] = '0;
      pieces_word[side].valid = 1'b1;
      pieces_word[side].kind = NB_PIECES;
      pieces_word[side].bcid = sideband[NB_PIECES_STAGE-1].bcid;
      pieces_word[side].check = check_at[NB_PIECES_STAGE-1];
      for (int slot = 0; slot < JETS; slot++) begin
        automatic jet_t jet = objects.jets[slot];
        automatic lrpiece_t entry = pieces.pieces[slot];
        if (jet.valid && jet.phi[PHI_W-1] == (side == SIDE_HIGH)) begin
          jets_word[side].slots[slot] = jet;
        end
        if (entry.jet.valid && entry.jet.phi[PHI_W-1] == (side == SIDE_HIGH)) begin
          pieces_word[side].slots[slot] = entry.piece;
        end
      end
    end
  end

  // Withhold the jet word of a crossing whose predecessor has not yet sent its piece word
  // Crossings that have frames start at least 10 cycles apart, since a lock within 10 cycles of
  // the last crossing start loses its first crossing, so close crossings never reach the ports.
  // The withholding only keeps the unit safe.
  logic jets_withheld;

  always_comb begin
    jets_withheld = 1'b0;
    for (int stage = NB_JETS_STAGE; stage < NB_PIECES_STAGE; stage++) begin
      jets_withheld |= sideband[stage].valid;
    end
  end

  // Send each word in its own cycle and zero otherwise
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nb_low_out  <= '0;
      nb_high_out <= '0;
    end else if (sideband[NB_PIECES_STAGE-1].valid) begin
      nb_low_out  <= pieces_word[SIDE_LOW];
      nb_high_out <= pieces_word[SIDE_HIGH];
    end else if (sideband[NB_JETS_STAGE-1].valid && !jets_withheld) begin
      nb_low_out  <= jets_word[SIDE_LOW];
      nb_high_out <= jets_word[SIDE_HIGH];
    end else begin
      nb_low_out  <= '0;
      nb_high_out <= '0;
    end
  end

  // Capture the own entries and carry them to the stages that use them
  lrpiece_t [JETS-1:0] entry_at[NB_PIECES_STAGE:STAGE_PIECES];
  piece_t   [JETS-1:0] piece_at[STAGE_PIECES+1:STAGE_KEPT];
  logic     [JETS-1:0][ETA_W-1:0] eta_at[STAGE_PIECES+1:STAGE_ORDER];
  logic     [JETS-1:0][PHI_W-1:0] phi_at[STAGE_PIECES+1:STAGE_ORDER];

  always_ff @(posedge clk) begin
    entry_at[NB_PIECES_STAGE] <= pieces.pieces;
    entry_at[STAGE_PIECES]    <= entry_at[NB_PIECES_STAGE];
    for (int slot = 0; slot < JETS; slot++) begin
      piece_at[STAGE_PIECES+1][slot] <= entry_at[STAGE_PIECES][slot].piece;
      eta_at[STAGE_PIECES+1][slot]   <= entry_at[STAGE_PIECES][slot].jet.eta;
      phi_at[STAGE_PIECES+1][slot]   <= entry_at[STAGE_PIECES][slot].jet.phi;
    end
    for (int stage = STAGE_PIECES + 2; stage <= STAGE_KEPT; stage++) begin
      piece_at[stage] <= piece_at[stage-1];
    end
    for (int stage = STAGE_PIECES + 2; stage <= STAGE_ORDER; stage++) begin
      eta_at[stage] <= eta_at[stage-1];
      phi_at[stage] <= phi_at[stage-1];
    end
  end

  // Resolve both boundaries
  nb_word_t [LRM_SIDES-1:0]                        nb_in;
  nb_word_t [LRM_SIDES-1:0]                        own_jets;
  logic     [LRM_SIDES-1:0]                        absent_take;
  logic     [LRM_SIDES-1:0][JETS-1:0]              kept_side;
  logic     [LRM_SIDES-1:0][JETS-1:0][JETS-1:0]    merged_side;
  piece_t   [LRM_SIDES-1:0][JETS-1:0]              other_side;

  assign nb_in[SIDE_LOW]     = nb_low_in;
  assign nb_in[SIDE_HIGH]    = nb_high_in;
  assign own_jets[SIDE_LOW]  = nb_low_out;
  assign own_jets[SIDE_HIGH] = nb_high_out;

  for (genvar side = 0; side < LRM_SIDES; side++) begin : g_side
    ery_lrmerge_side #(
        .SIDE(side)
    ) u_side (
        .clk(clk),
        .instance_id(instance_id),
        .nb_in(nb_in[side]),
        .own_slots(own_jets[side].slots),
        .jets_bcid(sideband[STAGE_JETS].bcid),
        .jets_check(check_at[STAGE_JETS]),
        .pieces_bcid(sideband[STAGE_PIECES].bcid),
        .pieces_check(check_at[STAGE_PIECES]),
        .own_pieces(entry_at[STAGE_PIECES]),
        .deta2_table(deta2_table),
        .dphi2_table(dphi2_table),
        .cut(cut),
        .merge(merge),
        .absent(absent_take[side]),
        .kept(kept_side[side]),
        .merged(merged_side[side]),
        .other_pieces(other_side[side])
    );
  end

  // Carry the absent sides to the list
  logic [STAGE_LIST-1:STAGE_TAKE+1][LRM_SIDES-1:0] absent_at;

  always_ff @(posedge clk) begin
    absent_at <= {absent_at[STAGE_LIST-2:STAGE_TAKE+1], absent_take};
  end

  // Reduce each kept seed and the pieces merged into it to a sum and a carry
  logic [JETS-1:0]                kept_next;
  logic [JETS-1:0][LRM_SUM_W-1:0] partial_sum_next;
  logic [JETS-1:0][LRM_SUM_W-1:0] partial_carry_next;
  logic [JETS-1:0][MEMBERS_W-1:0] partial_count_next;
  logic [JETS-1:0][MEMBERS_W-1:0] partial_count_carry_next;
  logic [JETS-1:0]                sat_next;

  for (genvar own = 0; own < JETS; own++) begin : g_own
    logic [JETS:0][LRM_SUM_W-1:0] sum_operands;
    logic [JETS:0][MEMBERS_W-1:0] count_operands;
    logic [JETS-1:0]              sat_operands;

    assign sum_operands[0]   = LRM_SUM_W'(piece_at[STAGE_KEPT][own].sum);
    assign count_operands[0] = MEMBERS_W'(piece_at[STAGE_KEPT][own].subjets);

    for (genvar other = 0; other < JETS; other++) begin : g_other
      logic from_low;
      logic from_high;
      assign from_low = merged_side[SIDE_LOW][own][other];
      assign from_high = merged_side[SIDE_HIGH][own][other];
      assign sum_operands[other+1] =
          (from_low ? LRM_SUM_W'(other_side[SIDE_LOW][other].sum) : '0)
          | (from_high ? LRM_SUM_W'(other_side[SIDE_HIGH][other].sum) : '0);
      assign count_operands[other+1] =
          (from_low ? MEMBERS_W'(other_side[SIDE_LOW][other].subjets) : '0)
          | (from_high ? MEMBERS_W'(other_side[SIDE_HIGH][other].subjets) : '0);
      assign sat_operands[other] = from_low && other_side[SIDE_LOW][other].sat
                                || from_high && other_side[SIDE_HIGH][other].sat;
    end

    ery_wsum_csa #(
        .OPERANDS(JETS + 1),
        .WIDTH(LRM_SUM_W)
    ) u_sum_csa (
        .operands(sum_operands),
        .sum(partial_sum_next[own]),
        .carry(partial_carry_next[own])
    );

    ery_wsum_csa #(
        .OPERANDS(JETS + 1),
        .WIDTH(MEMBERS_W)
    ) u_count_csa (
        .operands(count_operands),
        .sum(partial_count_next[own]),
        .carry(partial_count_carry_next[own])
    );

    assign kept_next[own] = kept_side[SIDE_LOW][own] || kept_side[SIDE_HIGH][own];
    assign sat_next[own]  = piece_at[STAGE_KEPT][own].sat || |sat_operands;
  end

  logic [JETS-1:0]                kept_merge;
  logic [JETS-1:0][LRM_SUM_W-1:0] partial_sum;
  logic [JETS-1:0][LRM_SUM_W-1:0] partial_carry;
  logic [JETS-1:0][MEMBERS_W-1:0] partial_count;
  logic [JETS-1:0][MEMBERS_W-1:0] partial_count_carry;
  logic [JETS-1:0]                sat_merge;

  always_ff @(posedge clk) begin
    kept_merge          <= kept_next;
    partial_sum         <= partial_sum_next;
    partial_carry       <= partial_carry_next;
    partial_count       <= partial_count_next;
    partial_count_carry <= partial_count_carry_next;
    sat_merge           <= sat_next;
  end

  // Finish the sums and clip the counts
  logic [JETS-1:0]                    kept_sum;
  logic [JETS-1:0][    LRM_SUM_W-1:0] sum;
  logic [JETS-1:0][LRJ_SUBJETS_W-1:0] subjets;
  logic [JETS-1:0]                    sat_sum;

  always_ff @(posedge clk) begin
    kept_sum <= kept_merge;
    sat_sum  <= sat_merge;
    for (int own = 0; own < JETS; own++) begin
      automatic logic [MEMBERS_W-1:0] count = partial_count[own] + partial_count_carry[own];
      sum[own]     <= partial_sum[own] + partial_carry[own];
      subjets[own] <= count > MEMBERS_W'(LRM_SUBJETS_MAX) ? LRJ_SUBJETS_W'(LRM_SUBJETS_MAX)
                                                         : LRJ_SUBJETS_W'(count);
    end
  end

  // Apply the threshold, compare the sums of every pair, round and clip
  logic   [ JETS-1:0] candidate;
  logic   [PAIRS-1:0] ahead;
  lrjet_t [ JETS-1:0] entry;

  always_ff @(posedge clk) begin
    for (int own = 0; own < JETS; own++) begin
      automatic
      logic [ROUNDED_W-1:0]
      rounded = ROUNDED_W'(({1'b0, sum[own]} + ROUND_HALF) >> LRJ_ET_SHIFT);
      automatic logic clipped = rounded[ROUNDED_W-1:LRJ_ET_W] != '0;
      candidate[own] <= kept_sum[own] && sum[own] >= LRM_SUM_W'(lrj_thr);
      entry[own] <= '{
          sat: sat_sum[own] || clipped,
          subjets: subjets[own],
          eta: eta_at[STAGE_ORDER-1][own],
          phi: phi_at[STAGE_ORDER-1][own],
          et: clipped ? '1 : rounded[LRJ_ET_W-1:0],
          valid: 1'b1
      };
    end
    for (int first = 0; first < JETS; first++) begin
      for (int second = first + 1; second < JETS; second++) begin
        ahead[pair_index(first, second)] <= sum[first] >= sum[second];
      end
    end
  end

  // Rank every candidate and place the best four
  logic   [      JETS-1:0][RANK_W-1:0] rank;
  lrjet_t [OUT_LRJETS-1:0]             list_next;

  always_comb begin
    for (int own = 0; own < JETS; own++) begin
      rank[own] = '0;
      for (int other = 0; other < JETS; other++) begin
        automatic logic outranks;
        if (other < own) begin
          outranks = ahead[pair_index(other, own)];
        end else if (other > own) begin
          outranks = !ahead[pair_index(own, other)];
        end else begin
          outranks = 1'b0;
        end
        rank[own] = rank[own] + RANK_W'(candidate[other] && outranks);
      end
    end
    for (int slot = 0; slot < OUT_LRJETS; slot++) begin
      list_next[slot] = '0;
      for (int own = 0; own < JETS; own++) begin
        if (candidate[own] && rank[own] == RANK_W'(slot)) begin
          list_next[slot] |= entry[own];
        end
      end
    end
  end

  // Clear the list in every reset cycle, because the stage before it can still be valid in the
  // first cycle of a reset
  always_ff @(posedge clk) begin
    if (rst_n && sideband[STAGE_LIST-1].valid) begin
      lrjets.jets   <= list_next;
      lrjets.absent <= absent_at[STAGE_LIST-1];
    end else begin
      lrjets.jets   <= '0;
      lrjets.absent <= '0;
    end
  end

  assign lrjets.sb = sideband[STAGE_LIST];

endmodule
