// Large-radius merging checker

module ery_lrmerge_chk
  import ery_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic       [INSTANCE_W-1:0]                            instance_id,
    input menu_t                                                  shadow,
    input sideband_t                                              in_sb,
    input jet_t       [  OUT_JETS-1:0]                            in_jets,
    input sideband_t                                              pieces_sb,
    input lrpiece_t   [  OUT_JETS-1:0]                            pieces_in,
    input sideband_t                                              out_sb,
    input lrjet_t     [OUT_LRJETS-1:0]                            out_jets,
    input logic       [ LRM_SIDES-1:0]                            out_absent,
    input nb_word_t                                               nb_low_out,
    input nb_word_t                                               nb_high_out,
    input nb_word_t                                               nb_low_in,
    input nb_word_t                                               nb_high_in,
    // Active menu copies and stage registers of the unit
    input logic       [LRM_CHECK_W-1:0]                           check_copy,
    input lrj_deta2_t                                             deta2_table,
    input logic       [ LRM_REACH:0][DPHI2_W-1:0]                 dphi2_table,
    input logic       [     DR2_W-1:0]                            cut,
    input logic                                                   merge,
    input logic       [    WSUM_W-1:0]                            lrj_thr,
    input logic       [ LRM_SIDES-1:0]                            absent_take,
    input logic       [ LRM_SIDES-1:0][OUT_JETS-1:0]              kept_own,
    input logic       [ LRM_SIDES-1:0][OUT_JETS-1:0]              kept_other,
    input logic       [ LRM_SIDES-1:0][OUT_JETS-1:0][OUT_JETS-1:0] merged
);

  localparam int JETS = OUT_JETS;
  localparam int DEPTH = LRJET_DEPTH + LRMERGE_DEPTH;
  // Cycles after the objects at which the unit holds each checked register
  localparam int AT_TABLE = 3;
  localparam int AT_NEAR = 4;
  localparam int AT_TAKE = NB_PIECES_STAGE + 2;
  localparam int AT_KEPT = AT_TAKE + 4;
  localparam int AT_ORDER = DEPTH - 1;

  typedef struct packed {
    logic                              merge;
    logic [WSUM_W-1:0]                 thr;
    logic [DR2_W-1:0]                  cut;
    lrj_deta2_t                        deta2;
    logic [LRM_REACH:0][DPHI2_W-1:0]   dphi2;
  } merge_menu_t;

  function automatic merge_menu_t merge_fields(input menu_t source);
    merge_menu_t fields;
    fields.merge = source.lrj_merge;
    fields.thr = source.lrj_thr;
    fields.cut = source.lrj_cut;
    fields.deta2 = source.lrj_deta2;
    fields.dphi2 = source.dphi2[LRM_REACH:0];
    return fields;
  endfunction

  // Check word, one message bit at a time
  function automatic logic [LRM_CHECK_W-1:0] menu_check(input merge_menu_t fields);
    logic [LRM_CHECK_W-1:0] crc;
    crc = LRM_CHECK_INIT;
    for (int position = 0; position < 1 + DR2_W + LRJ_DETA_ENTRIES * DETA2_W
                                       + (LRM_REACH + 1) * DPHI2_W; position++) begin
      logic message_bit;
      if (position == 0) message_bit = fields.merge;
      else if (position <= DR2_W) message_bit = fields.cut[DR2_W-position];
      else if (position <= DR2_W + LRJ_DETA_ENTRIES * DETA2_W) begin
        automatic int offset = position - 1 - DR2_W;
        message_bit = fields.deta2[offset/DETA2_W][DETA2_W-1-offset%DETA2_W];
      end else begin
        automatic int offset = position - 1 - DR2_W - LRJ_DETA_ENTRIES * DETA2_W;
        message_bit = fields.dphi2[offset/DPHI2_W][DPHI2_W-1-offset%DPHI2_W];
      end
      if (crc[LRM_CHECK_W-1] ^ message_bit) crc = (crc << 1) ^ LRM_CHECK_POLY;
      else crc = crc << 1;
    end
    return crc;
  endfunction

  // Within R across the boundary of one side, from global phi
  function automatic bit near_cross(input jet_t own, input jet_t other, input int side,
                                    input merge_menu_t fields);
    int step;
    int eta_step;
    if (!own.valid || !other.valid) return 0;
    if ((int'(own.phi) >= HALF_COLS) != (side == SIDE_HIGH)) return 0;
    if ((int'(other.phi) >= HALF_COLS) == (side == SIDE_HIGH)) return 0;
    step = side == SIDE_HIGH ? CORE_COLS + int'(other.phi) - int'(own.phi)
                             : CORE_COLS + int'(own.phi) - int'(other.phi);
    eta_step = int'(own.eta) - int'(other.eta);
    if (eta_step < 0) eta_step = -eta_step;
    if (step > LRM_REACH) return 0;
    return int'(fields.deta2[eta_step]) + int'(fields.dphi2[step]) <= int'(fields.cut);
  endfunction

  // Ring order of a jet of the other side against an own jet, by ET, eta and global phi
  function automatic bit other_first(input jet_t own, input jet_t other, input int side,
                                     input int unit);
    int own_phi;
    int other_phi;
    if (own.et != other.et) return other.et > own.et;
    if (own.eta != other.eta) return other.eta < own.eta;
    own_phi = CORE_COLS * unit + int'(own.phi);
    other_phi = side == SIDE_HIGH ? CORE_COLS * ((unit + 1) % NUM_INSTANCES) + int'(other.phi)
                                  : CORE_COLS * ((unit + NUM_INSTANCES - 1) % NUM_INSTANCES)
                                    + int'(other.phi);
    return other_phi < own_phi;
  endfunction

  function automatic bit words_match(input nb_word_t word, input nb_kind_e kind,
                                     input sideband_t sb, input merge_menu_t fields);
    return word.valid && word.kind == kind && word.bcid == sb.bcid
        && word.check == menu_check(fields);
  endfunction

  // Latch the menu fields at the marker, as the menu in force for each crossing
  merge_menu_t menu_active;
  merge_menu_t menu_now;

  assign menu_now = in_sb.valid && in_sb.menu_switch ? merge_fields(shadow) : menu_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      menu_active <= merge_fields(MENU_RESET);
    end else begin
      menu_active <= menu_now;
    end
  end

  // Follow the sideband, menu, jets, entries and sampled words of each crossing
  sideband_t   [DEPTH:1]                    sb_at;
  merge_menu_t [DEPTH:1]                    menu_at;
  jet_t        [AT_KEPT:1][JETS-1:0]        jets_at;
  lrpiece_t    [AT_KEPT:LRJET_DEPTH+1][JETS-1:0] entries_at;
  nb_word_t    [AT_KEPT:NB_JETS_STAGE+1][LRM_SIDES-1:0]   jets_word_at;
  nb_word_t    [AT_KEPT:NB_PIECES_STAGE+1][LRM_SIDES-1:0] pieces_word_at;

  always_ff @(posedge clk) begin
    jets_at <= {jets_at[AT_KEPT-1:1], in_jets};
    entries_at <= {entries_at[AT_KEPT-1:LRJET_DEPTH+1], pieces_in};
    jets_word_at <= {jets_word_at[AT_KEPT-1:NB_JETS_STAGE+1], {nb_high_in, nb_low_in}};
    pieces_word_at <= {pieces_word_at[AT_KEPT-1:NB_PIECES_STAGE+1], {nb_high_in, nb_low_in}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_at   <= '0;
      menu_at <= {DEPTH{merge_fields(MENU_RESET)}};
    end else begin
      sb_at   <= {sb_at[DEPTH-1:1], in_sb};
      menu_at <= {menu_at[DEPTH-1:1], menu_now};
    end
  end

  // Depths of the entries and the list
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) out_sb == sb_at[DEPTH])
  else $error("list sideband (seq %0d) is not the objects sideband %0d cycles earlier", out_sb.seq, DEPTH);

  a_entries_depth :
  assert property (@(posedge clk) disable iff (!rst_n) pieces_sb == sb_at[LRJET_DEPTH])
  else $error("entries sideband (seq %0d) is not the objects sideband %0d cycles earlier",
              pieces_sb.seq, LRJET_DEPTH);

  for (genvar slot = 0; slot < JETS; slot++) begin : g_entry
    a_entries_jets :
    assert property (@(posedge clk) disable iff (!rst_n)
      pieces_sb.valid |-> pieces_in[slot].jet == jets_at[LRJET_DEPTH][slot])
    else $error("entry %0d of seq %0d does not carry the jet of its crossing", slot, pieces_sb.seq);
  end

  // Menu copies change only with the marker of their stage
  a_menu_check :
  assert property (@(posedge clk) disable iff (!rst_n) check_copy == menu_check(menu_at[1]))
  else $error("check word copy %h is not that of the menu of its crossing", check_copy);

  a_menu_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
    deta2_table == menu_at[AT_TABLE].deta2 && dphi2_table == menu_at[AT_TABLE].dphi2)
  else $error("merging tables are not the menu of their crossing");

  a_menu_cut :
  assert property (@(posedge clk) disable iff (!rst_n) cut == menu_at[AT_NEAR].cut)
  else $error("merging cut is not the menu of its crossing");

  a_menu_merge :
  assert property (@(posedge clk) disable iff (!rst_n) merge == menu_at[AT_TAKE-1].merge)
  else $error("LRJ_MERGE copy is not the menu of its crossing");

  a_menu_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) lrj_thr == menu_at[AT_ORDER-1].thr)
  else $error("large-radius threshold is not the menu of its crossing");

  // Mark a jet word due while an earlier crossing's piece word is still to come
  logic jets_withheld;

  always_comb begin
    jets_withheld = 1'b0;
    for (int gap = 1; gap <= NB_PIECES_STAGE - NB_JETS_STAGE; gap++) begin
      jets_withheld |= sb_at[NB_JETS_STAGE+gap].valid;
    end
  end

  // Words on the outputs only in their cycles, with the crossing's header and halves
  for (genvar side = 0; side < LRM_SIDES; side++) begin : g_side
    nb_word_t out_word;
    nb_word_t jets_word;
    nb_word_t pieces_word;
    logic     take;
    logic     [JETS-1:0] own_seed;
    logic     [JETS-1:0] own_subjet;
    logic     [JETS-1:0] other_seed;
    logic     [JETS-1:0] other_moves;
    logic     [JETS-1:0][JETS-1:0] near;
    logic     [JETS-1:0][JETS-1:0] yields;

    assign out_word = side == SIDE_HIGH ? nb_high_out : nb_low_out;

    always_comb begin
      jets_word = '0;
      jets_word.valid = 1'b1;
      jets_word.kind = NB_JETS;
      jets_word.bcid = sb_at[NB_JETS_STAGE].bcid;
      jets_word.check = menu_check(menu_at[NB_JETS_STAGE]);
      pieces_word = jets_word;
      pieces_word.kind = NB_PIECES;
      pieces_word.bcid = sb_at[NB_PIECES_STAGE].bcid;
      pieces_word.check = menu_check(menu_at[NB_PIECES_STAGE]);
      for (int slot = 0; slot < JETS; slot++) begin
        automatic jet_t jet = jets_at[NB_JETS_STAGE][slot];
        automatic lrpiece_t entry = entries_at[NB_PIECES_STAGE][slot];
        if (jet.valid && (int'(jet.phi) >= HALF_COLS) == (side == SIDE_HIGH)) begin
          jets_word.slots[slot] = jet;
        end
        if (entry.jet.valid && (int'(entry.jet.phi) >= HALF_COLS) == (side == SIDE_HIGH)) begin
          pieces_word.slots[slot] = entry.piece;
        end
      end
    end

    a_words_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      !sb_at[NB_JETS_STAGE].valid && !sb_at[NB_PIECES_STAGE].valid |-> out_word == '0)
    else $error("side %0d word is not zero outside the cycles of a crossing's words", side);

    a_jets_word :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb_at[NB_JETS_STAGE].valid && !jets_withheld |-> out_word == jets_word)
    else $error("side %0d jet word of seq %0d is not the crossing's jets", side,
                sb_at[NB_JETS_STAGE].seq);

    // A withheld jet word leaves the cycle to the earlier crossing's piece word, or to zero
    a_jets_withheld :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb_at[NB_JETS_STAGE].valid && jets_withheld
      |-> out_word == (sb_at[NB_PIECES_STAGE].valid ? pieces_word : '0))
    else $error("side %0d sends a word in the jet word cycle of seq %0d, which must be withheld",
                side, sb_at[NB_JETS_STAGE].seq);

    a_pieces_word :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb_at[NB_PIECES_STAGE].valid |-> out_word == pieces_word)
    else $error("side %0d piece word of seq %0d is not the crossing's pieces", side,
                sb_at[NB_PIECES_STAGE].seq);

    // A side is taken exactly when merging is on and both words match the crossing
    assign take = menu_at[AT_TAKE].merge
        && words_match(jets_word_at[AT_TAKE][side], NB_JETS, sb_at[AT_TAKE], menu_at[AT_TAKE])
        && words_match(pieces_word_at[AT_TAKE][side], NB_PIECES, sb_at[AT_TAKE], menu_at[AT_TAKE]);

    a_take :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb_at[AT_TAKE].valid |-> absent_take[side] == (menu_at[AT_TAKE].merge && !take))
    else $error("side %0d of seq %0d is %s against its words", side, sb_at[AT_TAKE].seq,
                absent_take[side] ? "absent" : "taken");

    a_taken_words :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb_at[AT_TAKE].valid && menu_at[AT_TAKE].merge && !absent_take[side]
      |-> jets_word_at[AT_TAKE][side].bcid == sb_at[AT_TAKE].bcid
          && pieces_word_at[AT_TAKE][side].bcid == sb_at[AT_TAKE].bcid
          && jets_word_at[AT_TAKE][side].check == menu_check(menu_at[AT_TAKE])
          && pieces_word_at[AT_TAKE][side].check == menu_check(menu_at[AT_TAKE]))
    else $error("side %0d taken with a crossing ID or check word not of seq %0d", side,
                sb_at[AT_TAKE].seq);

    // Pieces of both halves and their distances, from the crossing's own records
    always_comb begin
      automatic logic taken_now = menu_at[AT_KEPT].merge
          && words_match(jets_word_at[AT_KEPT][side], NB_JETS, sb_at[AT_KEPT], menu_at[AT_KEPT])
          && words_match(pieces_word_at[AT_KEPT][side], NB_PIECES, sb_at[AT_KEPT],
                         menu_at[AT_KEPT]);
      for (int slot = 0; slot < JETS; slot++) begin
        automatic lrpiece_t entry = entries_at[AT_KEPT][slot];
        automatic piece_t other = piece_t'(pieces_word_at[AT_KEPT][side].slots[slot]);
        automatic logic in_half = entry.jet.valid
            && (int'(entry.jet.phi) >= HALF_COLS) == (side == SIDE_HIGH);
        own_seed[slot] = in_half && entry.piece.kind == PIECE_SEED;
        own_subjet[slot] = in_half && entry.piece.kind == PIECE_SUBJET;
        other_seed[slot] = taken_now && other.kind == PIECE_SEED;
        other_moves[slot] = taken_now && (other.kind == PIECE_SUBJET
                                          || (other.kind == PIECE_SEED && !kept_other[side][slot]));
        for (int far = 0; far < JETS; far++) begin
          near[slot][far] = taken_now && near_cross(
              jets_at[AT_KEPT][slot], jet_t'(jets_word_at[AT_KEPT][side].slots[far]), side,
              menu_at[AT_KEPT]);
          yields[slot][far] = other_first(jets_at[AT_KEPT][slot],
                                          jet_t'(jets_word_at[AT_KEPT][side].slots[far]), side,
                                          int'(instance_id));
        end
      end
    end

    // Kept seeds are own seeds, and an absent side keeps every own seed of its half
    a_kept_seeds :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb_at[AT_KEPT].valid |-> (kept_own[side] & ~own_seed) == '0
                               && (kept_other[side] & ~other_seed) == '0)
    else $error("side %0d of seq %0d keeps a piece that is not a seed", side, sb_at[AT_KEPT].seq);

    a_absent_keeps :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb_at[AT_KEPT].valid && other_seed == '0 |-> kept_own[side] == own_seed)
    else $error("side %0d of seq %0d loses an own seed with no seed on the other side", side,
                sb_at[AT_KEPT].seq);

    for (genvar own = 0; own < JETS; own++) begin : g_own
      logic [JETS-1:0] near_kept_other;
      logic [JETS-1:0] blockers;

      for (genvar other = 0; other < JETS; other++) begin : g_other
        assign near_kept_other[other] = kept_other[side][other] && near[own][other];
        assign blockers[other] = near_kept_other[other] && yields[own][other];

        // No kept seed lies within R of a kept seed of the other side
        a_kept_apart :
        assert property (@(posedge clk) disable iff (!rst_n)
          sb_at[AT_KEPT].valid |-> !(kept_own[side][own] && kept_other[side][other]
                                     && near[own][other]))
        else $error("side %0d of seq %0d keeps own seed %0d within R of other seed %0d", side,
                    sb_at[AT_KEPT].seq, own, other);

        // A piece merges only into a near kept seed, and only when it is not kept
        a_merge_target :
        assert property (@(posedge clk) disable iff (!rst_n)
          sb_at[AT_KEPT].valid && merged[side][own][other]
          |-> kept_own[side][own] && near[own][other] && other_moves[other])
        else $error("side %0d of seq %0d merges other piece %0d into own %0d wrongly", side,
                    sb_at[AT_KEPT].seq, other, own);
      end

      // An own seed is either reported or merged across, never both and never lost
      a_own_seed_fate :
      assert property (@(posedge clk) disable iff (!rst_n)
        sb_at[AT_KEPT].valid && own_seed[own] |-> kept_own[side][own] != (|near_kept_other))
      else $error("side %0d of seq %0d: own seed %0d is %s", side, sb_at[AT_KEPT].seq, own,
                  kept_own[side][own] ? "kept next to a kept seed" : "dropped with no kept seed near");

      // A dropped own seed has a kept seed of the other side ahead of it in ring order
      a_own_dropped_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        sb_at[AT_KEPT].valid && own_seed[own] && !kept_own[side][own] |-> |blockers)
      else $error("side %0d of seq %0d drops own seed %0d with no earlier kept seed near", side,
                  sb_at[AT_KEPT].seq, own);
    end

    for (genvar other = 0; other < JETS; other++) begin : g_column
      logic [JETS-1:0] targets;
      logic [JETS-1:0] near_kept_own;

      logic [JETS-1:0] blockers;

      for (genvar own = 0; own < JETS; own++) begin : g_own
        assign targets[own] = merged[side][own][other];
        assign near_kept_own[own] = kept_own[side][own] && near[own][other];
        assign blockers[own] = near_kept_own[own] && !yields[own][other];
      end

      // A dropped seed of the other side has a kept own seed ahead of it in ring order
      a_other_dropped_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        sb_at[AT_KEPT].valid && other_seed[other] && !kept_other[side][other] |-> |blockers)
      else $error("side %0d of seq %0d drops other seed %0d with no earlier kept seed near", side,
                  sb_at[AT_KEPT].seq, other);

      // Every other piece left over merges into exactly one near kept own seed, if any
      a_merge_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        sb_at[AT_KEPT].valid |-> $onehot0(targets)
                                 && (|targets) == (other_moves[other] && |near_kept_own))
      else $error("side %0d of seq %0d: other piece %0d merges into %0d seeds", side,
                  sb_at[AT_KEPT].seq, other, $countones(targets));
    end
  end

  // The list is in non-increasing ET, empty slots are zero, absent sides need merging on
  a_absent_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_absent != '0 |-> out_sb.valid && menu_at[DEPTH].merge)
  else $error("absent sides %b without merging or outside the list's cycle", out_absent);

  for (genvar slot = 0; slot < OUT_LRJETS; slot++) begin : g_slot
    a_empty_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      !out_jets[slot].valid |-> out_jets[slot] == '0)
    else $error("empty list slot %0d is not zero", slot);

    a_valid_in_crossing :
    assert property (@(posedge clk) disable iff (!rst_n) out_jets[slot].valid |-> out_sb.valid)
    else $error("list slot %0d is valid outside the cycle of its crossing", slot);

    if (slot > 0) begin : g_order
      a_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        out_jets[slot].valid
        |-> out_jets[slot-1].valid && out_jets[slot-1].et >= out_jets[slot].et)
      else $error("list slot %0d is above slot %0d or follows an empty slot", slot, slot - 1);
    end
  end

endmodule

bind ery_lrmerge ery_lrmerge_chk u_lrmerge_chk (
    .clk(clk),
    .rst_n(rst_n),
    .instance_id(instance_id),
    .shadow(menu.shadow),
    .in_sb(objects.sb),
    .in_jets(objects.jets),
    .pieces_sb(pieces.sb),
    .pieces_in(pieces.pieces),
    .out_sb(lrjets.sb),
    .out_jets(lrjets.jets),
    .out_absent(lrjets.absent),
    .nb_low_out(nb_low_out),
    .nb_high_out(nb_high_out),
    .nb_low_in(nb_low_in),
    .nb_high_in(nb_high_in),
    .check_copy(check_copy),
    .deta2_table(deta2_table),
    .dphi2_table(dphi2_table),
    .cut(cut),
    .merge(merge),
    .lrj_thr(lrj_thr),
    .absent_take(absent_take),
    .kept_own({g_side[SIDE_HIGH].u_side.kept, g_side[SIDE_LOW].u_side.kept}),
    .kept_other({
      g_side[SIDE_HIGH].u_side.kept_other_at[STAGE_KEPT],
      g_side[SIDE_LOW].u_side.kept_other_at[STAGE_KEPT]
    }),
    .merged({g_side[SIDE_HIGH].u_side.merged, g_side[SIDE_LOW].u_side.merged})
);
