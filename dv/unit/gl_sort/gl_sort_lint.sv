// Lint top for the global lists

module gl_sort_lint
  import ery_gl_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        beat_valid,
    input  logic    [ GL_BEAT_IDX_W-1:0]                beat_index,
    input  logic    [      GL_TAG_W-1:0]                beat_tag,
    input  logic                                        beat_first,
    input  logic                                        beat_new_menu,
    input  logic                                        menu_load,
    input  logic    [     GL_INPUTS-1:0][GL_BEAT_W-1:0] beat_data,
    output logic                                        jet_valid,
    output logic    [      GL_TAG_W-1:0]                jet_tag,
    output logic                                        jet_first,
    output logic                                        jet_new_menu,
    output gl_jet_t [       GL_JETS-1:0]                jets,
    output logic    [GL_JET_COUNT_W-1:0]                jet_count,
    output logic                                        obj_valid,
    output logic    [      GL_TAG_W-1:0]                obj_tag,
    output logic                                        obj_first,
    output logic                                        obj_new_menu,
    output gl_eg_t  [        GL_EGS-1:0]                egs,
    output logic    [ GL_EG_COUNT_W-1:0]                eg_count,
    output gl_tau_t [       GL_TAUS-1:0]                taus,
    output logic    [GL_TAU_COUNT_W-1:0]                tau_count,
    output gl_lrj_t [       GL_LRJS-1:0]                lrjs,
    output logic    [GL_LRJ_COUNT_W-1:0]                lrj_count
);

  ery_gl_menu_if menu ();
  ery_gl_beat_if beats ();
  ery_gl_list_if lists ();

  assign beats.valid = beat_valid;
  assign beats.beat  = beat_index;
  assign beats.tag   = beat_tag;
  assign beats.first = beat_first;
  assign beats.new_menu = beat_new_menu;
  assign menu.load   = menu_load;
  assign beats.data  = beat_data;

  assign jet_valid   = lists.jet_valid;
  assign jet_tag     = lists.jet_tag;
  assign jet_first   = lists.jet_first;
  assign jet_new_menu = lists.jet_new_menu;
  assign jets        = lists.jets;
  assign jet_count   = lists.jet_count;
  assign obj_valid   = lists.obj_valid;
  assign obj_tag     = lists.obj_tag;
  assign obj_first   = lists.obj_first;
  assign obj_new_menu = lists.obj_new_menu;
  assign egs         = lists.egs;
  assign eg_count    = lists.eg_count;
  assign taus        = lists.taus;
  assign tau_count   = lists.tau_count;
  assign lrjs        = lists.lrjs;
  assign lrj_count   = lists.lrj_count;

  ery_gl_sort u_sort (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu),
      .beats(beats),
      .lists(lists)
  );

endmodule
