// Global object lists

module ery_gl_sort
  import ery_pkg::*;
  import ery_gl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ery_gl_menu_if.unit   menu,
    ery_gl_beat_if.sink   beats,
    ery_gl_list_if.source lists
);

  localparam int LANES = GL_BEAT_W / 32;
  localparam int JET_GROUPS = GL_JETS / LANES;
  localparam int EG_GROUPS = GL_EGS / LANES;
  localparam int JET_GROUP_W = $clog2(JET_GROUPS);

  logic jet_take;
  logic eg_take;
  logic tau_take;
  logic lrj_take;
  logic [JET_GROUP_W-1:0] jet_group;
  logic eg_group;

  logic [GL_INPUTS-1:0][LANES-1:0] jet_present;
  logic [GL_INPUTS-1:0][LANES-1:0][WSUM_W-1:0] jet_et;
  gl_jet_t [GL_INPUTS-1:0][LANES-1:0] jet_item;
  logic [GL_INPUTS-1:0][LANES-1:0] eg_present;
  logic [GL_INPUTS-1:0][LANES-1:0][EG_ET_W-1:0] eg_et;
  gl_eg_t [GL_INPUTS-1:0][LANES-1:0] eg_item;
  logic [GL_INPUTS-1:0][LANES-1:0] tau_present;
  logic [GL_INPUTS-1:0][LANES-1:0][TAU_ET_W-1:0] tau_et;
  gl_tau_t [GL_INPUTS-1:0][LANES-1:0] tau_item;
  logic [GL_INPUTS-1:0][LANES-1:0] lrj_present;
  logic [GL_INPUTS-1:0][LANES-1:0][LRJ_ET_W-1:0] lrj_et;
  gl_lrj_t [GL_INPUTS-1:0][LANES-1:0] lrj_item;

  logic [GL_TAG_W-1:0] jet_tag_q;
  logic jet_first_q;
  logic [GL_TAG_W-1:0] obj_tag_q;
  logic obj_first_q;

  // Pick the beats of each list
  assign jet_take = beats.valid && beats.beat >= GL_BEAT_IDX_W'(IN_JET_BEAT)
                    && beats.beat < GL_BEAT_IDX_W'(IN_JET_BEAT + JET_GROUPS);
  assign eg_take = beats.valid && beats.beat >= GL_BEAT_IDX_W'(IN_EG_BEAT)
                   && beats.beat < GL_BEAT_IDX_W'(IN_EG_BEAT + EG_GROUPS);
  assign tau_take = beats.valid && beats.beat == GL_BEAT_IDX_W'(IN_TAU_BEAT);
  assign lrj_take = beats.valid && beats.beat == GL_BEAT_IDX_W'(IN_LRJ_BEAT);
  assign jet_group = JET_GROUP_W'(beats.beat - GL_BEAT_IDX_W'(IN_JET_BEAT));
  assign eg_group = 1'(beats.beat - GL_BEAT_IDX_W'(IN_EG_BEAT));

  // Unpack the lanes into global slots, phi 16 i + p
  always_comb begin
    for (int i = 0; i < GL_INPUTS; i++) begin
      for (int l = 0; l < LANES; l++) begin
        automatic jet_t jet = jet_t'(beats.data[i][32*l+:JET_W]);
        automatic eg_t eg = eg_t'(beats.data[i][32*l+:EG_W]);
        automatic tau_t tau = tau_t'(beats.data[i][32*l+:TAU_W]);
        automatic lrjet_t lrj = lrjet_t'(beats.data[i][32*l+:LRJET_W]);
        automatic logic [INSTANCE_W-1:0] input_id = INSTANCE_W'(i);

        jet_present[i][l] = jet.valid;
        jet_et[i][l] = jet.et;
        jet_item[i][l] = '{sat: jet.sat, eta: jet.eta, phi: {input_id, jet.phi}, et: jet.et};

        eg_present[i][l] = eg.valid;
        eg_et[i][l] = eg.et;
        eg_item[i][l] = '{
            sat: eg.sat,
            hoe: eg.hoe,
            iso: eg.iso,
            eta: eg.eta,
            phi: {input_id, eg.phi},
            et: eg.et
        };

        tau_present[i][l] = tau.valid;
        tau_et[i][l] = tau.et;
        tau_item[i][l] = '{
            sat: tau.sat,
            iso: tau.iso,
            eta: tau.eta,
            phi: {input_id, tau.phi},
            et: tau.et
        };

        lrj_present[i][l] = lrj.valid;
        lrj_et[i][l] = lrj.et;
        lrj_item[i][l] = '{
            sat: lrj.sat,
            subjets: lrj.subjets,
            eta: lrj.eta,
            phi: {input_id, lrj.phi},
            et: lrj.et
        };
      end
    end
  end

  // Merge each list
  ery_gl_rank #(
      .N(GL_INPUTS),
      .S(GL_JETS),
      .K(GL_JETS),
      .LANES(LANES),
      .ET_W(WSUM_W),
      .ITEM_W(GL_JET_SLOT_W)
  ) u_jet (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(jet_take),
      .in_group(jet_group),
      .in_present(jet_present),
      .in_et(jet_et),
      .in_item(jet_item),
      .out_valid(lists.jet_valid),
      .out_count(lists.jet_count),
      .out_item(lists.jets)
  );

  // The e/gamma and tau lists finish before the large-radius list and wait for it
  /* verilator lint_off PINCONNECTEMPTY */
  ery_gl_rank #(
      .N(GL_INPUTS),
      .S(GL_EGS),
      .K(GL_EGS),
      .LANES(LANES),
      .ET_W(EG_ET_W),
      .ITEM_W(GL_EG_SLOT_W)
  ) u_eg (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(eg_take),
      .in_group(eg_group),
      .in_present(eg_present),
      .in_et(eg_et),
      .in_item(eg_item),
      .out_valid(),
      .out_count(lists.eg_count),
      .out_item(lists.egs)
  );

  ery_gl_rank #(
      .N(GL_INPUTS),
      .S(GL_TAUS),
      .K(GL_TAUS),
      .LANES(LANES),
      .ET_W(TAU_ET_W),
      .ITEM_W(GL_TAU_SLOT_W)
  ) u_tau (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tau_take),
      .in_group(1'b0),
      .in_present(tau_present),
      .in_et(tau_et),
      .in_item(tau_item),
      .out_valid(),
      .out_count(lists.tau_count),
      .out_item(lists.taus)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Time the object lists by the large-radius list, the last one in
  ery_gl_rank #(
      .N(GL_INPUTS),
      .S(GL_LRJS),
      .K(GL_LRJS),
      .LANES(LANES),
      .ET_W(LRJ_ET_W),
      .ITEM_W(GL_LRJ_SLOT_W)
  ) u_lrj (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(lrj_take),
      .in_group(1'b0),
      .in_present(lrj_present),
      .in_et(lrj_et),
      .in_item(lrj_item),
      .out_valid(lists.obj_valid),
      .out_count(lists.lrj_count),
      .out_item(lists.lrjs)
  );

  // Carry the crossing's tag from its last beat of each list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jet_tag_q   <= '0;
      jet_first_q <= 1'b0;
      obj_tag_q   <= '0;
      obj_first_q <= 1'b0;
    end else begin
      if (jet_take && jet_group == JET_GROUP_W'(JET_GROUPS - 1)) begin
        jet_tag_q   <= beats.tag;
        jet_first_q <= beats.first;
      end
      if (lrj_take) begin
        obj_tag_q   <= beats.tag;
        obj_first_q <= beats.first;
      end
    end
  end

  // Carry the crossing's new menu mark beside its tag, cleared when the active menu loads
  logic jet_new_menu_q;
  logic obj_new_menu_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jet_new_menu_q <= 1'b0;
      obj_new_menu_q <= 1'b0;
    end else begin
      if (jet_take && jet_group == JET_GROUP_W'(JET_GROUPS - 1)) begin
        jet_new_menu_q <= beats.new_menu && !menu.load;
      end else if (menu.load) begin
        jet_new_menu_q <= 1'b0;
      end
      if (lrj_take) begin
        obj_new_menu_q <= beats.new_menu && !menu.load;
      end else if (menu.load) begin
        obj_new_menu_q <= 1'b0;
      end
    end
  end

  assign lists.jet_new_menu = jet_new_menu_q;
  assign lists.obj_new_menu = obj_new_menu_q;

  assign lists.jet_tag   = jet_tag_q;
  assign lists.jet_first = jet_first_q;
  assign lists.obj_tag   = obj_tag_q;
  assign lists.obj_first = obj_first_q;

endmodule
