// Ring-wide object lists: jets first, the other lists once their beats are in

interface ery_gl_list_if;
  import ery_gl_pkg::*;

  // Jets
  logic jet_valid;
  logic [GL_TAG_W-1:0] jet_tag;
  logic jet_first;
  logic jet_new_menu;
  gl_jet_t [GL_JETS-1:0] jets;
  logic [GL_JET_COUNT_W-1:0] jet_count;

  // E/gamma, taus and large-radius jets
  logic obj_valid;
  logic [GL_TAG_W-1:0] obj_tag;
  logic obj_first;
  logic obj_new_menu;
  gl_eg_t [GL_EGS-1:0] egs;
  logic [GL_EG_COUNT_W-1:0] eg_count;
  gl_tau_t [GL_TAUS-1:0] taus;
  logic [GL_TAU_COUNT_W-1:0] tau_count;
  gl_lrj_t [GL_LRJS-1:0] lrjs;
  logic [GL_LRJ_COUNT_W-1:0] lrj_count;

  modport source(
      output jet_valid,
      output jet_tag,
      output jet_first,
      output jet_new_menu,
      output jets,
      output jet_count,
      output obj_valid,
      output obj_tag,
      output obj_first,
      output obj_new_menu,
      output egs,
      output eg_count,
      output taus,
      output tau_count,
      output lrjs,
      output lrj_count
  );

  modport sink(
      input jet_valid,
      input jet_tag,
      input jet_first,
      input jet_new_menu,
      input jets,
      input jet_count,
      input obj_valid,
      input obj_tag,
      input obj_first,
      input obj_new_menu,
      input egs,
      input eg_count,
      input taus,
      input tau_count,
      input lrjs,
      input lrj_count
  );
endinterface
