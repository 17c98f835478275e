// Overlap removal

module ery_olr
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ery_menu_if.unit menu,
    ery_sorted_if.dst jets,
    ery_sorted_if.dst egs,
    ery_ram_access_if.owner table_access,
    ery_olr_if.src objects
);

  localparam int ROW_W = $clog2(EG_SORT_K);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(EG_SORT_K - 1);

  typedef struct packed {
    logic enable;
    logic jet_priority;
    logic qual_et;
    logic qual_iso;
    logic qual_hoe;
    logic [EG_ET_W-1:0] min_et;
    logic [DR2_W-1:0] cut;
    logic bank;
    logic [CORE_COLS-1:0][DPHI2_W-1:0] dphi2;
    logic [OBJ_COUNT_W-1:0] jet_count;
    logic [OBJ_COUNT_W-1:0] eg_count;
  } olr_menu_t;

  typedef struct packed {
    logic enable;
    logic qual_et;
    logic qual_iso;
    logic qual_hoe;
    logic [EG_ET_W-1:0] min_et;
    logic [DR2_W-1:0] cut;
  } policy_t;

  typedef struct packed {
    logic valid;
    logic [EG_ET_W-1:0] et;
    logic iso;
    logic hoe;
  } row_eg_t;

  localparam olr_menu_t RESET_FIELDS = '{
      enable: MENU_RESET.olr_enable,
      jet_priority: MENU_RESET.olr_jet_priority,
      qual_et: MENU_RESET.olr_qual_et,
      qual_iso: MENU_RESET.olr_qual_iso,
      qual_hoe: MENU_RESET.olr_qual_hoe,
      min_et: MENU_RESET.olr_eg_min_et,
      cut: MENU_RESET.olr_cut,
      bank: MENU_RESET.olr_bank,
      dphi2: MENU_RESET.dphi2,
      jet_count: MENU_RESET.jet_count,
      eg_count: MENU_RESET.eg_count
  };

  // Hold the e/gamma list until the jet list of its crossing arrives
  eg_t [EG_SORT_K-1:0] eg_waiting;

  if (EG_LIST_WAIT < 0) begin : g_bad_wait
    $error("EG_LIST_WAIT is %0d, so the e/gamma list would come after the jet list", EG_LIST_WAIT);
  end else if (EG_LIST_WAIT > XING_CYCLES) begin : g_long_wait
    $error(
        "EG_LIST_WAIT is %0d, longer than the crossing that one hold register covers", EG_LIST_WAIT
    );
  end else if (EG_LIST_WAIT == 0) begin : g_no_wait
    assign eg_waiting = egs.item;
  end else begin : g_wait
    // Lists come at least a crossing apart, so one register covers the wait. At a wait of a
    // whole crossing the next list loads in the cycle that the jet list reads the held one.
    always_ff @(posedge clk) begin
      if (egs.sb.valid) begin
        eg_waiting <= egs.item;
      end
    end
  end

  // Capture the lists and the active menu
  jet_t [JET_SORT_K-1:0] jet_list;
  eg_t [EG_SORT_K-1:0] eg_list;
  sideband_t list_sb;
  olr_menu_t active;
  logic list_load;

  assign list_load = jets.sb.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= RESET_FIELDS;
    end else if (list_load && jets.sb.menu_switch) begin
      active <= '{
          enable: menu.shadow.olr_enable,
          jet_priority: menu.shadow.olr_jet_priority,
          qual_et: menu.shadow.olr_qual_et,
          qual_iso: menu.shadow.olr_qual_iso,
          qual_hoe: menu.shadow.olr_qual_hoe,
          min_et: menu.shadow.olr_eg_min_et,
          cut: menu.shadow.olr_cut,
          bank: menu.shadow.olr_bank,
          dphi2: menu.shadow.dphi2,
          jet_count: menu.shadow.jet_count,
          eg_count: menu.shadow.eg_count
      };
    end
  end

  always_ff @(posedge clk) begin
    if (list_load) begin
      jet_list <= jets.item;
      eg_list  <= eg_waiting;
      list_sb  <= jets.sb;
    end
  end

  // Issue one e/gamma row per cycle
  logic row_busy;
  logic [ROW_W-1:0] row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_busy <= 1'b0;
      row <= '0;
    end else if (list_load) begin
      row_busy <= 1'b1;
      row <= '0;
    end else if (row_busy) begin
      row <= row + 1'b1;
      if (row == LAST_ROW) begin
        row_busy <= 1'b0;
      end
    end
  end

  logic [DETA_RAM_W-1:0] row_data;

  // The matrix owns the RAM in its cycles; register-file requests take the others
  ery_ram_shared #(
      .DEPTH(DETA_RAM_WORDS),
      .ROW_W(DETA_RAM_W)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .owner_read(row_busy),
      .owner_address({active.bank, eg_list[row].eta}),
      .active_bank(active.bank),
      .row_data(row_data),
      .access(table_access)
  );

  // Row stage 1: phi distance while the RAM reads
  logic read_valid;
  logic read_first;
  logic read_last;
  logic [ROW_W-1:0] read_index;
  row_eg_t read_eg;
  logic [JET_SORT_K-1:0][PHI_W-1:0] read_phi_distance;
  logic [JET_SORT_K-1:0] read_jet_valid;
  policy_t read_policy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_first <= 1'b0;
      read_last  <= 1'b0;
    end else begin
      read_valid <= row_busy;
      read_first <= row_busy && row == '0;
      read_last  <= row_busy && row == LAST_ROW;
    end
  end

  always_ff @(posedge clk) begin
    for (int jet = 0; jet < JET_SORT_K; jet++) begin
      read_phi_distance[jet] <= eg_list[row].phi >= jet_list[jet].phi
                              ? eg_list[row].phi - jet_list[jet].phi
                              : jet_list[jet].phi - eg_list[row].phi;
      read_jet_valid[jet] <= jet_list[jet].valid;
    end
    read_index <= row;
    read_eg <= '{
        valid: eg_list[row].valid,
        et: eg_list[row].et,
        iso: eg_list[row].iso,
        hoe: eg_list[row].hoe
    };
    read_policy <= '{
        enable: active.enable,
        qual_et: active.qual_et,
        qual_iso: active.qual_iso,
        qual_hoe: active.qual_hoe,
        min_et: active.min_et,
        cut: active.cut
    };
  end

  // Row stage 2: table entries of the pairs
  logic pair_valid;
  logic pair_first;
  logic pair_last;
  logic [ROW_W-1:0] pair_index;
  row_eg_t pair_eg;
  logic [JET_SORT_K-1:0] pair_jet_valid;
  logic [JET_SORT_K-1:0][DETA2_W-1:0] pair_deta2;
  logic [JET_SORT_K-1:0][DPHI2_W-1:0] pair_dphi2;
  policy_t pair_policy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
      pair_first <= 1'b0;
      pair_last  <= 1'b0;
    end else begin
      pair_valid <= read_valid;
      pair_first <= read_first;
      pair_last  <= read_last;
    end
  end

  always_ff @(posedge clk) begin
    for (int jet = 0; jet < JET_SORT_K; jet++) begin
      pair_deta2[jet] <= row_data[DETA2_W*jet_list[jet].eta+:DETA2_W];
      pair_dphi2[jet] <= active.dphi2[read_phi_distance[jet]];
    end
    pair_index <= read_index;
    pair_eg <= read_eg;
    pair_jet_valid <= read_jet_valid;
    pair_policy <= read_policy;
  end

  // Hand the lists over before the next crossing replaces them
  jet_t [JET_SORT_K-1:0] kept_jets;
  eg_t [EG_SORT_K-1:0] kept_egs;
  sideband_t kept_sb;
  logic kept_jet_priority;
  logic [OBJ_COUNT_W-1:0] kept_jet_count;
  logic [OBJ_COUNT_W-1:0] kept_eg_count;

  always_ff @(posedge clk) begin
    if (row_busy && row == LAST_ROW) begin
      kept_jets <= jet_list;
      kept_egs <= eg_list;
      kept_sb <= list_sb;
      kept_jet_priority <= active.jet_priority;
      kept_jet_count <= active.jet_count;
      kept_eg_count <= active.eg_count;
    end
  end

  // Match matrix
  logic match_done;
  logic [JET_SORT_K-1:0] jet_removed;
  logic [EG_SORT_K-1:0] eg_removed;

  ery_olr_match #(
      .NUM_EGS (EG_SORT_K),
      .NUM_JETS(JET_SORT_K)
  ) u_match (
      .clk(clk),
      .rst_n(rst_n),
      .row_valid(pair_valid),
      .row_first(pair_first),
      .row_last(pair_last),
      .row_index(pair_index),
      .eg_valid(pair_eg.valid),
      .eg_et(pair_eg.et),
      .eg_iso(pair_eg.iso),
      .eg_hoe(pair_eg.hoe),
      .enable(pair_policy.enable),
      .qual_et(pair_policy.qual_et),
      .qual_iso(pair_policy.qual_iso),
      .qual_hoe(pair_policy.qual_hoe),
      .min_et(pair_policy.min_et),
      .cut(pair_policy.cut),
      .jet_valid(pair_jet_valid),
      .deta2(pair_deta2),
      .dphi2(pair_dphi2),
      .jet_priority(kept_jet_priority),
      .done(match_done),
      .jet_removed(jet_removed),
      .eg_removed(eg_removed)
  );

  // Survivors in order
  logic [JET_SORT_K-1:0] jet_keep;
  logic [ EG_SORT_K-1:0] eg_keep;

  always_comb begin
    for (int jet = 0; jet < JET_SORT_K; jet++) begin
      jet_keep[jet] = kept_jets[jet].valid && !jet_removed[jet];
    end
    for (int eg = 0; eg < EG_SORT_K; eg++) begin
      eg_keep[eg] = kept_egs[eg].valid && !eg_removed[eg];
    end
  end

  logic [OUT_JETS-1:0][JET_W-1:0] jet_slots;
  logic [ OUT_EGS-1:0][ EG_W-1:0] eg_slots;

  ery_olr_compact #(
      .ITEMS  (JET_SORT_K),
      .OUTPUTS(OUT_JETS),
      .ITEM_W (JET_W)
  ) u_jet_compact (
      .clk  (clk),
      .rst_n(rst_n),
      .start(match_done),
      .keep (jet_keep),
      .count(kept_jet_count),
      .items(kept_jets),
      .slots(jet_slots)
  );

  ery_olr_compact #(
      .ITEMS  (EG_SORT_K),
      .OUTPUTS(OUT_EGS),
      .ITEM_W (EG_W)
  ) u_eg_compact (
      .clk  (clk),
      .rst_n(rst_n),
      .start(match_done),
      .keep (eg_keep),
      .count(kept_eg_count),
      .items(kept_egs),
      .slots(eg_slots)
  );

  // Sideband beside the compaction stages
  logic [1:0] compact_stage;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compact_stage <= '0;
      objects.sb <= '0;
    end else begin
      compact_stage <= {compact_stage[0], match_done};
      objects.sb <= compact_stage[1] ? kept_sb : '0;
    end
  end

  assign objects.jets = jet_slots;
  assign objects.egs  = eg_slots;

endmodule
