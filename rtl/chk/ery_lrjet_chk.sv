// Large-radius jet checker

module ery_lrjet_chk
  import ery_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input menu_t                                          shadow,
    input sideband_t                                      in_sb,
    input jet_t       [  OUT_JETS-1:0]                    in_jets,
    input sideband_t                                      out_sb,
    input lrjet_t     [OUT_LRJETS-1:0]                    out_jets,
    // Active menu copies and stage registers of the unit
    input logic       [    WSUM_W-1:0]                    subjet_thr,
    input logic       [    WSUM_W-1:0]                    seed_thr,
    input lrj_deta2_t                                     deta2_table,
    input logic       [ CORE_COLS-1:0][      DPHI2_W-1:0] dphi2_table,
    input logic       [     DR2_W-1:0]                    cut,
    input logic       [    WSUM_W-1:0]                    lrj_thr,
    input logic       [  OUT_JETS-1:0]                    seed,
    input logic       [  OUT_JETS-1:0][     OUT_JETS-1:0] member,
    input logic       [  OUT_JETS-1:0]                    seed_sum,
    input logic       [  OUT_JETS-1:0][    LRJ_SUM_W-1:0] sum,
    input logic       [  OUT_JETS-1:0][LRJ_SUBJETS_W-1:0] subjets
);

  localparam int JETS = OUT_JETS;
  // Cycles after the objects at which the unit holds each checked register
  localparam int AT_TABLE = 1;
  localparam int AT_NEAR = 2;
  localparam int AT_SEED = 4;
  localparam int AT_MEMBER = 5;
  localparam int AT_SUM = 6;
  localparam int AT_THRESHOLD = 6;

  typedef struct packed {
    logic [WSUM_W-1:0]                 subjet_thr;
    logic [WSUM_W-1:0]                 seed_thr;
    logic [WSUM_W-1:0]                 thr;
    logic [DR2_W-1:0]                  cut;
    lrj_deta2_t                        deta2;
    logic [CORE_COLS-1:0][DPHI2_W-1:0] dphi2;
  } lrj_menu_t;

  function automatic lrj_menu_t lrj_fields(input menu_t source);
    lrj_menu_t fields;
    fields.subjet_thr = source.lrj_subjet_thr;
    fields.seed_thr = source.lrj_seed_thr;
    fields.thr = source.lrj_thr;
    fields.cut = source.lrj_cut;
    fields.deta2 = source.lrj_deta2;
    fields.dphi2 = source.dphi2;
    return fields;
  endfunction

  function automatic bit near_pair(input jet_t one, input jet_t other, input lrj_menu_t fields);
    int eta_step;
    int phi_step;
    eta_step = int'(one.eta) - int'(other.eta);
    phi_step = int'(one.phi) - int'(other.phi);
    if (eta_step < 0) eta_step = -eta_step;
    if (phi_step < 0) phi_step = -phi_step;
    return int'(fields.deta2[eta_step]) + int'(fields.dphi2[phi_step]) <= int'(fields.cut);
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
        "list sideband (seq %0d, valid %0d) is not the objects sideband %0d cycles earlier",
        out_sb.seq,
        out_sb.valid,
        LRJET_DEPTH
    );

  // Menu copies change only with the marker of their stage
  a_menu_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    subjet_thr == menu_at[AT_TABLE].subjet_thr && seed_thr == menu_at[AT_TABLE].seed_thr
    && deta2_table == menu_at[AT_TABLE].deta2 && dphi2_table == menu_at[AT_TABLE].dphi2)
  else $error("large-radius thresholds or tables are not the menu of their crossing");

  a_menu_cut :
  assert property (@(posedge clk) disable iff (!rst_n) cut == menu_at[AT_NEAR].cut)
  else $error("large-radius cut is not the menu of its crossing");

  a_menu_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) lrj_thr == menu_at[AT_THRESHOLD].thr)
  else $error("large-radius threshold is not the menu of its crossing");

  // No seed lies within R of a higher-ranked seed
  for (genvar first = 0; first < JETS; first++) begin : g_first
    for (genvar second = first + 1; second < JETS; second++) begin : g_second
      a_seed_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
        sb_at[AT_SEED].valid && seed[first] && seed[second]
        |-> !near_pair(
          jets_at[AT_SEED][first], jets_at[AT_SEED][second], menu_at[AT_SEED]
      ))
      else $error("seed %0d lies within R of seed %0d", second, first);
    end
  end

  for (genvar jet = 0; jet < JETS; jet++) begin : g_jet
    logic [JETS-1:0] owners;

    for (genvar owner = 0; owner < JETS; owner++) begin : g_owner
      assign owners[owner] = member[owner][jet];
    end

    // A subjet joins at most one seed
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) sb_at[AT_MEMBER].valid |-> $onehot0(
        owners
    ))
    else $error("jet %0d is counted in more than one large-radius jet", jet);

    // The sum holds at least the seed, and the count is the members
    a_sum_covers_seed :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb_at[AT_SUM].valid && seed_sum[jet] |-> sum[jet] >= LRJ_SUM_W'(jets_at[AT_SUM][jet].et))
    else $error("sum of seed %0d is below the seed ET", jet);

    a_subjet_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb_at[AT_SUM].valid && seed_sum[jet]
      |-> 32'(subjets[jet]) == $countones(
        member_before[jet]
    ))
    else $error("subjet count of seed %0d is not its number of members", jet);
  end

  // The list is in non-increasing ET and empty slots are zero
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

bind ery_lrjet ery_lrjet_chk u_lrjet_chk (
    .clk(clk),
    .rst_n(rst_n),
    .shadow(menu.shadow),
    .in_sb(objects.sb),
    .in_jets(objects.jets),
    .out_sb(lrjets.sb),
    .out_jets(lrjets.jets),
    .subjet_thr(subjet_thr),
    .seed_thr(seed_thr),
    .deta2_table(deta2_table),
    .dphi2_table(dphi2_table),
    .cut(cut),
    .lrj_thr(lrj_thr),
    .seed(seed),
    .member(member),
    .seed_sum(seed_sum),
    .sum(sum),
    .subjets(subjets)
);
