// Condition unit with plain ports

module ery_gl_decide_ports
  import ery_pkg::*;
  import ery_gl_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  gl_menu_t                                shadow,
    input  gl_menu_t                                active,
    input  logic                                    menu_load,
    input  logic                                    jet_valid,
    input  logic        [       GL_TAG_W-1:0]       jet_tag,
    input  logic                                    jet_first,
    input  logic                                    jet_new_menu,
    input  gl_jet_t     [        GL_JETS-1:0]       jets,
    input  logic        [ GL_JET_COUNT_W-1:0]       jet_count,
    input  logic                                    obj_valid,
    input  logic        [       GL_TAG_W-1:0]       obj_tag,
    input  logic                                    obj_first,
    input  logic                                    obj_new_menu,
    input  gl_eg_t      [         GL_EGS-1:0]       egs,
    input  logic        [  GL_EG_COUNT_W-1:0]       eg_count,
    input  gl_tau_t     [        GL_TAUS-1:0]       taus,
    input  logic        [ GL_TAU_COUNT_W-1:0]       tau_count,
    input  gl_lrj_t     [        GL_LRJS-1:0]       lrjs,
    input  logic        [ GL_LRJ_COUNT_W-1:0]       lrj_count,
    input  logic                                    sums_valid,
    input  logic        [       GL_TAG_W-1:0]       sums_tag,
    input  logic                                    sums_first,
    input  logic                                    sums_new_menu,
    input  logic        [        GL_ET_W-1:0]       et,
    input  logic                                    et_sat,
    input  logic        [        GL_HT_W-1:0]       ht,
    input  logic                                    ht_sat,
    input  logic        [ANOMALY_SCORE_W-1:0]       score,
    input  logic                                    anomaly_flag,
    input  logic                                    miss_valid,
    input  logic        [       GL_TAG_W-1:0]       miss_tag,
    input  logic                                    miss_first,
    input  logic                                    miss_new_menu,
    input  logic        [       GL_MET_W-1:0]       met,
    input  logic                                    met_sat,
    input  logic        [       GL_MHT_W-1:0]       mht,
    input  logic                                    mht_sat,
    output logic                                    trig_valid,
    output logic        [       GL_TAG_W-1:0]       trig_tag,
    output logic        [       GL_CONDS-1:0]       passed,
    output logic        [       GL_CONDS-1:0]       accepted
);

  ery_gl_menu_if menu ();
  ery_gl_list_if lists ();
  ery_gl_sum_if sums ();
  ery_gl_trig_if trig ();

  // Drive the interfaces
  assign menu.shadow = shadow;
  assign menu.active = active;
  assign menu.load = menu_load;
  assign lists.jet_valid = jet_valid;
  assign lists.jet_tag = jet_tag;
  assign lists.jet_first = jet_first;
  assign lists.jet_new_menu = jet_new_menu;
  assign lists.jets = jets;
  assign lists.jet_count = jet_count;
  assign lists.obj_valid = obj_valid;
  assign lists.obj_tag = obj_tag;
  assign lists.obj_first = obj_first;
  assign lists.obj_new_menu = obj_new_menu;
  assign lists.egs = egs;
  assign lists.eg_count = eg_count;
  assign lists.taus = taus;
  assign lists.tau_count = tau_count;
  assign lists.lrjs = lrjs;
  assign lists.lrj_count = lrj_count;
  assign sums.sums_valid = sums_valid;
  assign sums.sums_tag = sums_tag;
  assign sums.sums_first = sums_first;
  assign sums.sums_new_menu = sums_new_menu;
  assign sums.et = et;
  assign sums.et_sat = et_sat;
  assign sums.ht = ht;
  assign sums.ht_sat = ht_sat;
  assign sums.ex = '0;
  assign sums.ex_sat = 1'b0;
  assign sums.ey = '0;
  assign sums.ey_sat = 1'b0;
  assign sums.score = score;
  assign sums.anomaly_flag = anomaly_flag;
  assign sums.miss_valid = miss_valid;
  assign sums.miss_tag = miss_tag;
  assign sums.miss_first = miss_first;
  assign sums.miss_new_menu = miss_new_menu;
  assign sums.met = met;
  assign sums.met_phi = '0;
  assign sums.met_sat = met_sat;
  assign sums.mht = mht;
  assign sums.mht_phi = '0;
  assign sums.mht_sat = mht_sat;

  ery_gl_decide u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu),
      .lists(lists),
      .sums(sums),
      .trig(trig)
  );

  assign trig_valid = trig.valid;
  assign trig_tag = trig.tag;
  assign passed = trig.passed;
  assign accepted = trig.accepted;

endmodule
