// Input queue and frame builder with plain ports

module ery_gl_input_frame_ports
  import ery_pkg::*;
  import ery_gl_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        bx_strobe,
    input  logic                                        bc0,
    input  logic        [      GL_INPUTS-1:0]           in_valid,
    input  logic        [      GL_INPUTS-1:0]           in_sof,
    input  logic        [      GL_INPUTS-1:0][GL_BEAT_W-1:0] in_data,
    input  logic        [         BCID_W-1:0]           orbit_length,
    input  logic        [  FRAME_DELAY_W-1:0]           frame_delay,
    input  logic                                        resync,
    input  logic                                        menu_armed,
    output logic                                        menu_started,
    output logic                                        phase_locked,
    output logic                                        bcid_locked,
    output logic                                        strobe_err,
    output logic                                        bc0_err,
    output logic                                        skipped,
    output logic        [      GL_INPUTS-1:0]           missed,
    input  gl_menu_t                                    shadow,
    input  gl_menu_t                                    active,
    input  logic                                        menu_load,
    output logic                                        beats_valid,
    output logic        [  GL_BEAT_IDX_W-1:0]           beats_beat,
    output logic        [       GL_TAG_W-1:0]           beats_tag,
    output logic                                        beats_first,
    output logic                                        beats_new_menu,
    output logic        [      GL_INPUTS-1:0][GL_BEAT_W-1:0] beats_data,
    input  logic                                        jet_valid,
    input  logic        [       GL_TAG_W-1:0]           jet_tag,
    input  logic                                        jet_first,
    input  gl_jet_t     [        GL_JETS-1:0]           jets,
    input  logic        [ GL_JET_COUNT_W-1:0]           jet_count,
    input  logic                                        obj_valid,
    input  logic        [       GL_TAG_W-1:0]           obj_tag,
    input  logic                                        obj_first,
    input  gl_eg_t      [         GL_EGS-1:0]           egs,
    input  logic        [  GL_EG_COUNT_W-1:0]           eg_count,
    input  gl_tau_t     [        GL_TAUS-1:0]           taus,
    input  logic        [ GL_TAU_COUNT_W-1:0]           tau_count,
    input  gl_lrj_t     [        GL_LRJS-1:0]           lrjs,
    input  logic        [ GL_LRJ_COUNT_W-1:0]           lrj_count,
    input  logic                                        sums_valid,
    input  logic        [       GL_TAG_W-1:0]           sums_tag,
    input  logic                                        sums_first,
    input  logic        [        GL_ET_W-1:0]           et,
    input  logic                                        et_sat,
    input  logic        [        GL_HT_W-1:0]           ht,
    input  logic                                        ht_sat,
    input  logic signed [       GL_EXY_W-1:0]           ex,
    input  logic                                        ex_sat,
    input  logic signed [       GL_EXY_W-1:0]           ey,
    input  logic                                        ey_sat,
    input  logic        [ANOMALY_SCORE_W-1:0]           score,
    input  logic                                        anomaly_flag,
    input  logic                                        miss_valid,
    input  logic        [       GL_TAG_W-1:0]           miss_tag,
    input  logic                                        miss_first,
    input  logic        [       GL_MET_W-1:0]           met,
    input  logic        [     GL_ANGLE_W-1:0]           met_phi,
    input  logic                                        met_sat,
    input  logic        [       GL_MHT_W-1:0]           mht,
    input  logic        [     GL_ANGLE_W-1:0]           mht_phi,
    input  logic                                        mht_sat,
    input  logic                                        trig_valid,
    input  logic        [       GL_TAG_W-1:0]           trig_tag,
    input  logic        [       GL_CONDS-1:0]           trig_passed,
    input  logic        [       GL_CONDS-1:0]           trig_accepted,
    output logic                                        count_sent,
    output logic        [       GL_CONDS-1:0]           count_passed,
    output logic        [       GL_CONDS-1:0]           count_accepted,
    output logic                                        count_request,
    output logic                                        count_menu_done,
    output logic                                        gl_valid,
    output logic                                        gl_sof,
    output logic        [      GL_BEAT_W-1:0]           gl_data,
    output logic                                        gl_request
);

  ery_gl_ctrl_if ctrl ();
  ery_gl_menu_if menu ();
  ery_gl_beat_if beats ();
  ery_gl_xing_if xing ();
  ery_gl_list_if lists ();
  ery_gl_sum_if sums ();
  ery_gl_trig_if trig ();
  ery_gl_count_if counts ();

  // Drive the interfaces
  assign ctrl.orbit_length = orbit_length;
  assign ctrl.frame_delay = frame_delay;
  assign ctrl.resync = resync;
  assign ctrl.menu_armed = menu_armed;
  assign menu.shadow = shadow;
  assign menu.active = active;
  assign menu.load = menu_load;
  assign lists.jet_valid = jet_valid;
  assign lists.jet_tag = jet_tag;
  assign lists.jet_first = jet_first;
  assign lists.jets = jets;
  assign lists.jet_count = jet_count;
  assign lists.obj_valid = obj_valid;
  assign lists.obj_tag = obj_tag;
  assign lists.obj_first = obj_first;
  assign lists.egs = egs;
  assign lists.eg_count = eg_count;
  assign lists.taus = taus;
  assign lists.tau_count = tau_count;
  assign lists.lrjs = lrjs;
  assign lists.lrj_count = lrj_count;
  assign sums.sums_valid = sums_valid;
  assign sums.sums_tag = sums_tag;
  assign sums.sums_first = sums_first;
  assign sums.et = et;
  assign sums.et_sat = et_sat;
  assign sums.ht = ht;
  assign sums.ht_sat = ht_sat;
  assign sums.ex = ex;
  assign sums.ex_sat = ex_sat;
  assign sums.ey = ey;
  assign sums.ey_sat = ey_sat;
  assign sums.score = score;
  assign sums.anomaly_flag = anomaly_flag;
  assign sums.miss_valid = miss_valid;
  assign sums.miss_tag = miss_tag;
  assign sums.miss_first = miss_first;
  assign sums.met = met;
  assign sums.met_phi = met_phi;
  assign sums.met_sat = met_sat;
  assign sums.mht = mht;
  assign sums.mht_phi = mht_phi;
  assign sums.mht_sat = mht_sat;
  assign trig.valid = trig_valid;
  assign trig.tag = trig_tag;
  assign trig.passed = trig_passed;
  assign trig.accepted = trig_accepted;

  ery_gl_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .bc0(bc0),
      .in_valid(in_valid),
      .in_sof(in_sof),
      .in_data(in_data),
      .ctrl(ctrl),
      .menu(menu),
      .beats(beats),
      .xing(xing)
  );

  ery_gl_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu),
      .xing(xing),
      .lists(lists),
      .sums(sums),
      .trig(trig),
      .counts(counts),
      .gl_valid(gl_valid),
      .gl_sof(gl_sof),
      .gl_data(gl_data),
      .gl_request(gl_request)
  );

  // Bring out the status and events
  assign menu_started = ctrl.menu_started;
  assign phase_locked = ctrl.phase_locked;
  assign bcid_locked = ctrl.bcid_locked;
  assign strobe_err = ctrl.strobe_err;
  assign bc0_err = ctrl.bc0_err;
  assign skipped = ctrl.skipped;
  assign missed = ctrl.missed;
  assign beats_valid = beats.valid;
  assign beats_beat = beats.beat;
  assign beats_tag = beats.tag;
  assign beats_first = beats.first;
  assign beats_new_menu = beats.new_menu;
  assign beats_data = beats.data;
  assign count_sent = counts.sent;
  assign count_passed = counts.passed;
  assign count_accepted = counts.accepted;
  assign count_request = counts.request;
  assign count_menu_done = counts.menu_done;

endmodule
