// Large-radius entry checker

module ery_lrjet_chk
  import ery_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input menu_t                                  shadow,
    input sideband_t                              in_sb,
    input jet_t       [ OUT_JETS-1:0]             in_jets,
    input sideband_t                              out_sb,
    input lrpiece_t   [ OUT_JETS-1:0]             out_entries,
    // Active menu copies and stage registers of the unit
    input logic       [   WSUM_W-1:0]             subjet_thr,
    input logic       [   WSUM_W-1:0]             seed_thr,
    input lrj_deta2_t                             deta2_table,
    input logic       [CORE_COLS-1:0][DPHI2_W-1:0] dphi2_table,
    input logic                                   merge,
    input logic       [    DR2_W-1:0]             cut,
    input logic       [ OUT_JETS-1:0][OUT_JETS-1:0] member
);

  localparam int JETS = OUT_JETS;
  // Cycles after the objects at which the unit holds each checked register
  localparam int AT_TABLE = 1;
  localparam int AT_NEAR = 2;
  localparam int AT_MEMBER = 5;

  typedef struct packed {
    logic [WSUM_W-1:0]                 subjet_thr;
    logic [WSUM_W-1:0]                 seed_thr;
    logic                              merge;
    logic [DR2_W-1:0]                  cut;
    lrj_deta2_t                        deta2;
    logic [CORE_COLS-1:0][DPHI2_W-1:0] dphi2;
  } lrj_menu_t;

  function automatic lrj_menu_t lrj_fields(input menu_t source);
    lrj_menu_t fields;
    fields.subjet_thr = source.lrj_subjet_thr;
    fields.seed_thr = source.lrj_seed_thr;
    fields.merge = source.lrj_merge;
    fields.cut = source.lrj_cut;
    fields.deta2 = source.lrj_deta2;
    fields.dphi2 = source.dphi2;
    return fields;
  endfunction

  function automatic int phi_steps(input jet_t one, input jet_t other);
    int step;
    step = int'(one.phi) - int'(other.phi);
    return step < 0 ? -step : step;
  endfunction

  function automatic bit near_pair(input jet_t one, input jet_t other, input lrj_menu_t fields);
    int eta_step;
    eta_step = int'(one.eta) - int'(other.eta);
    if (eta_step < 0) eta_step = -eta_step;
    if (fields.merge && phi_steps(one, other) > LRM_REACH) return 1'b0;
    return int'(fields.deta2[eta_step]) + int'(fields.dphi2[phi_steps(one, other)])
        <= int'(fields.cut);
  endfunction

  // Latch the menu fields at the marker, as the menu in force for each crossing
  lrj_menu_t menu_active;
  lrj_menu_t menu_now;

  assign menu_now = in_sb.valid && in_sb.menu_switch ? lrj_fields(shadow) : menu_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      menu_active <= lrj_fields(MENU_RESET);
    end else begin
      menu_active <= menu_now;
    end
  end

  // Follow the objects, sideband and menu of each crossing through the unit
  jet_t      [LRJET_DEPTH:1][JETS-1:0] jets_at;
  sideband_t [LRJET_DEPTH:1]           sb_at;
  lrj_menu_t [LRJET_DEPTH:1]           menu_at;
  logic      [     JETS-1:0][JETS-1:0] member_before;

  always_ff @(posedge clk) begin
    jets_at[1] <= in_jets;
    for (int stage = 2; stage <= LRJET_DEPTH; stage++) begin
      jets_at[stage] <= jets_at[stage-1];
    end
    member_before <= member;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_at   <= '0;
      menu_at <= {LRJET_DEPTH{lrj_fields(MENU_RESET)}};
    end else begin
      sb_at[1]   <= in_sb;
      menu_at[1] <= menu_now;
      for (int stage = 2; stage <= LRJET_DEPTH; stage++) begin
        sb_at[stage]   <= sb_at[stage-1];
        menu_at[stage] <= menu_at[stage-1];
      end
    end
  end

  // Depth and sequence number
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) out_sb == sb_at[LRJET_DEPTH])
  else
    $error(
        "entry sideband (seq %0d, valid %0d) is not the objects sideband %0d cycles earlier",
        out_sb.seq,
        out_sb.valid,
        LRJET_DEPTH
    );

  // Zero between crossings
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !out_sb.valid |-> out_entries == '0)
  else $error("entries are not zero outside the cycle of a crossing");

  // Menu copies change only with the marker of their stage
  a_menu_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    subjet_thr == menu_at[AT_TABLE].subjet_thr && seed_thr == menu_at[AT_TABLE].seed_thr
    && deta2_table == menu_at[AT_TABLE].deta2 && dphi2_table == menu_at[AT_TABLE].dphi2
    && merge == menu_at[AT_TABLE].merge)
  else $error("large-radius thresholds, tables or merge bit are not the menu of their crossing");

  a_menu_cut :
  assert property (@(posedge clk) disable iff (!rst_n) cut == menu_at[AT_NEAR].cut)
  else $error("large-radius cut is not the menu of its crossing");

  // No seed lies within R of a seed of lower rank index
  for (genvar first = 0; first < JETS; first++) begin : g_first
    for (genvar second = first + 1; second < JETS; second++) begin : g_second
      a_seed_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
        out_sb.valid && out_entries[first].piece.kind == PIECE_SEED
        && out_entries[second].piece.kind == PIECE_SEED
        |-> !near_pair(
          out_entries[first].jet, out_entries[second].jet, menu_at[LRJET_DEPTH]
      ))
      else $error("seed %0d lies within R of seed %0d", second, first);
    end
  end

  for (genvar jet = 0; jet < JETS; jet++) begin : g_jet
    logic [JETS-1:0] owners;
    logic [JETS-1:0] seeds_near;

    for (genvar owner = 0; owner < JETS; owner++) begin : g_owner
      assign owners[owner] = member[owner][jet];
      assign seeds_near[owner] = owner != jet
          && out_entries[owner].piece.kind == PIECE_SEED
          && near_pair(out_entries[owner].jet, out_entries[jet].jet, menu_at[LRJET_DEPTH]);

      // A member lies within R of its seed, and within the reach when merging is on
      if (owner != jet) begin : g_other
        a_member_near :
        assert property (@(posedge clk) disable iff (!rst_n)
          sb_at[AT_MEMBER].valid && member[owner][jet]
          |-> near_pair(
            jets_at[AT_MEMBER][owner], jets_at[AT_MEMBER][jet], menu_at[AT_MEMBER]
        ))
        else $error("jet %0d joined seed %0d without being within R of it", jet, owner);

        a_member_reach :
        assert property (@(posedge clk) disable iff (!rst_n)
          sb_at[AT_MEMBER].valid && menu_at[AT_MEMBER].merge && member[owner][jet]
          |-> phi_steps(
            jets_at[AT_MEMBER][owner], jets_at[AT_MEMBER][jet]
        ) <= LRM_REACH)
        else $error("jet %0d joined seed %0d from beyond the reach", jet, owner);
      end
    end

    // The jet is passed on unchanged
    a_jet_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_sb.valid |-> out_entries[jet].jet == jets_at[LRJET_DEPTH][jet])
    else $error("entry %0d does not carry jet %0d of the objects", jet, jet);

    // A subjet joins at most one seed
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) sb_at[AT_MEMBER].valid |-> $onehot0(
        owners
    ))
    else $error("jet %0d is counted in more than one large-radius jet", jet);

    // A piece belongs to a valid jet, and an empty entry has no piece
    a_piece_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_entries[jet].piece.kind != PIECE_NONE |-> out_entries[jet].jet.valid)
    else $error("entry %0d has a piece but no valid jet", jet);

    a_none_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_entries[jet].piece.kind == PIECE_NONE |-> out_entries[jet].piece == '0)
    else $error("entry %0d has no piece but a nonzero sum, count or saturation", jet);

    // The sum holds at least the seed, and the count is the members
    a_sum_covers_seed :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_entries[jet].piece.kind == PIECE_SEED
      |-> out_entries[jet].piece.sum >= LRJ_SUM_W'(out_entries[jet].jet.et))
    else $error("sum of seed %0d is below the seed ET", jet);

    a_subjet_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_entries[jet].piece.kind == PIECE_SEED
      |-> 32'(out_entries[jet].piece.subjets) == $countones(
        member_before[jet]
    ))
    else $error("subjet count of seed %0d is not its number of members", jet);

    // An unassigned subjet is alone, with no seed within R
    a_subjet_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_entries[jet].piece.kind == PIECE_SUBJET
      |-> seeds_near == '0 && out_entries[jet].piece.subjets == LRJ_SUBJETS_W'(1)
      && out_entries[jet].piece.sum == LRJ_SUM_W'(out_entries[jet].jet.et)
      && out_entries[jet].piece.sat == out_entries[jet].jet.sat)
    else $error("unassigned subjet %0d has a seed within R or is not its own piece", jet);
  end

endmodule

bind ery_lrjet ery_lrjet_chk u_lrjet_chk (
    .clk(clk),
    .rst_n(rst_n),
    .shadow(menu.shadow),
    .in_sb(objects.sb),
    .in_jets(objects.jets),
    .out_sb(pieces.sb),
    .out_entries(pieces.pieces),
    .subjet_thr(subjet_thr),
    .seed_thr(seed_thr),
    .deta2_table(deta2_table),
    .dphi2_table(dphi2_table),
    .merge(merge),
    .cut(cut),
    .member(member)
);
