// Global frame builder

module ery_gl_frame
  import ery_pkg::*;
  import ery_gl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Menu and crossing results
    ery_gl_menu_if.unit menu,
    ery_gl_xing_if.sink xing,
    ery_gl_list_if.sink lists,
    ery_gl_sum_if.sink sums,
    ery_gl_trig_if.sink trig,
    ery_gl_count_if.source counts,

    // Global frame
    output logic                 gl_valid,
    output logic                 gl_sof,
    output logic [GL_BEAT_W-1:0] gl_data,
    output logic                 gl_request
);

  localparam int BEAT_SLOTS = 2 ** GL_BEAT_IDX_W;
  localparam int MENU_ID_W = 16;
  localparam int FRAME_USED_W = 1245;
  localparam int TOP_SPARE_W = GL_FRAME_W - FRAME_USED_W;
  localparam logic [GL_BEAT_IDX_W-1:0] LAST_BEAT = GL_BEAT_IDX_W'(GL_BEATS - 1);

  // xing.start is in E(n) + 2 and the output register adds one more cycle
  localparam int LAUNCH_STAGES = GL_LATENCY - 3;

  // Global frame F, most significant field first
  typedef struct packed {
    logic [TOP_SPARE_W-1:0]     spare_top;
    logic                       anomaly_flag;
    logic [ANOMALY_SCORE_W-1:0] score;
    logic                       mht_sat;
    logic [GL_ANGLE_W-1:0]      mht_phi;
    logic [GL_MHT_W-1:0]        mht;
    logic                       met_sat;
    logic [GL_ANGLE_W-1:0]      met_phi;
    logic [GL_MET_W-1:0]        met;
    logic                       ey_sat;
    logic [GL_EXY_W-1:0]        ey;
    logic                       ex_sat;
    logic [GL_EXY_W-1:0]        ex;
    logic                       ht_sat;
    logic [GL_HT_W-1:0]         ht;
    logic                       et_sat;
    logic [GL_ET_W-1:0]         et;
    gl_lrj_t [GL_LRJS-1:0]      lrjs;
    gl_tau_t [GL_TAUS-1:0]      taus;
    gl_eg_t [GL_EGS-1:0]        egs;
    gl_jet_t [GL_JETS-1:0]      jets;
    logic [GL_CONDS-1:0]        accepted;
    logic [GL_CONDS-1:0]        passed;
    logic                       spare_63;
    logic [GL_LRJ_COUNT_W-1:0]  lrj_count;
    logic                       spare_59;
    logic [GL_TAU_COUNT_W-1:0]  tau_count;
    logic [GL_EG_COUNT_W-1:0]   eg_count;
    logic [GL_JET_COUNT_W-1:0]  jet_count;
    logic [1:0]                 spare_46;
    logic [GL_INPUTS-1:0]       cut;
    logic [1:0]                 spare_38;
    logic [GL_INPUTS-1:0]       absent;
    logic [MENU_ID_W-1:0]       menu_id;
    logic                       spare_15;
    logic                       request;
    logic                       first;
    logic                       bcid_locked;
    logic [BCID_W-1:0]          bcid;
  } frame_t;

  if ($bits(frame_t) != GL_FRAME_W) begin : g_layout_check
    $error("global frame layout holds %0d bits", $bits(frame_t));
  end

  // Crossing fields of an entry
  typedef struct packed {
    logic [BCID_W-1:0]    bcid;
    logic                 bcid_locked;
    logic                 first;
    logic [MENU_ID_W-1:0] menu_id;
    logic [GL_INPUTS-1:0] absent;
  } start_t;

  // Store entry, the frame less its spare bits and trigger word
  typedef struct packed {
    start_t                     start;
    logic [GL_INPUTS-1:0]       cut;
    gl_jet_t [GL_JETS-1:0]      jets;
    logic [GL_JET_COUNT_W-1:0]  jet_count;
    gl_eg_t [GL_EGS-1:0]        egs;
    logic [GL_EG_COUNT_W-1:0]   eg_count;
    gl_tau_t [GL_TAUS-1:0]      taus;
    logic [GL_TAU_COUNT_W-1:0]  tau_count;
    gl_lrj_t [GL_LRJS-1:0]      lrjs;
    logic [GL_LRJ_COUNT_W-1:0]  lrj_count;
    logic [GL_ET_W-1:0]         et;
    logic                       et_sat;
    logic [GL_HT_W-1:0]         ht;
    logic                       ht_sat;
    logic [GL_EXY_W-1:0]        ex;
    logic                       ex_sat;
    logic [GL_EXY_W-1:0]        ey;
    logic                       ey_sat;
    logic [ANOMALY_SCORE_W-1:0] score;
    logic                       anomaly_flag;
    logic [GL_MET_W-1:0]        met;
    logic [GL_ANGLE_W-1:0]      met_phi;
    logic                       met_sat;
    logic [GL_MHT_W-1:0]        mht;
    logic [GL_ANGLE_W-1:0]      mht_phi;
    logic                       mht_sat;
  } entry_t;

  // Store and menu
  entry_t                                     store_q          [GL_TAGS];
  logic    [    MENU_ID_W-1:0]                start_menu_id;

  // Lists with the slots beyond their counts cleared
  gl_jet_t [      GL_JETS-1:0]                jets;
  gl_eg_t  [       GL_EGS-1:0]                egs;
  gl_tau_t [      GL_TAUS-1:0]                taus;
  gl_lrj_t [      GL_LRJS-1:0]                lrjs;

  // Launch and beats
  logic    [LAUNCH_STAGES-1:0]                launch_q;
  logic    [LAUNCH_STAGES-1:0][ GL_TAG_W-1:0] launch_tag_q;
  logic                                       launch;
  logic                                       sending_q;
  logic    [GL_BEAT_IDX_W-1:0]                index_q;
  logic    [     GL_TAG_W-1:0]                tag_q;
  logic                                       frame_valid;
  logic    [GL_BEAT_IDX_W-1:0]                frame_index;
  logic    [     GL_TAG_W-1:0]                frame_tag;
  entry_t                                     entry;
  frame_t                                     frame;
  logic    [   BEAT_SLOTS-1:0][GL_BEAT_W-1:0] frame_beats;
  logic                                       frame_last;

  // Take the menu ID of the crossing's menu at its start
  assign start_menu_id = xing.new_menu ? menu.shadow.menu_id : menu.active.menu_id;

  // Clear the slots from each count on
  always_comb begin
    for (int j = 0; j < GL_JETS; j++) begin
      jets[j] = GL_JET_COUNT_W'(j) < lists.jet_count ? lists.jets[j] : '0;
    end
    for (int e = 0; e < GL_EGS; e++) begin
      egs[e] = GL_EG_COUNT_W'(e) < lists.eg_count ? lists.egs[e] : '0;
    end
    for (int t = 0; t < GL_TAUS; t++) begin
      taus[t] = GL_TAU_COUNT_W'(t) < lists.tau_count ? lists.taus[t] : '0;
    end
    for (int l = 0; l < GL_LRJS; l++) begin
      lrjs[l] = GL_LRJ_COUNT_W'(l) < lists.lrj_count ? lists.lrjs[l] : '0;
    end
  end

  // Fill each store entry as the parts of its crossing arrive.
  // The entries have no reset, because every part is written before the launch reads them.
  for (genvar tag = 0; tag < GL_TAGS; tag++) begin : g_store
    always_ff @(posedge clk) begin
      if (xing.start && xing.start_tag == GL_TAG_W'(tag)) begin
        store_q[tag].start <= '{
            bcid: xing.bcid,
            bcid_locked: xing.bcid_locked,
            first: xing.first,
            menu_id: start_menu_id,
            absent: xing.absent
        };
      end
      if (xing.done && xing.done_tag == GL_TAG_W'(tag)) begin
        store_q[tag].cut <= xing.cut;
      end
      if (lists.jet_valid && lists.jet_tag == GL_TAG_W'(tag)) begin
        store_q[tag].jets <= jets;
        store_q[tag].jet_count <= lists.jet_count;
      end
      if (lists.obj_valid && lists.obj_tag == GL_TAG_W'(tag)) begin
        store_q[tag].egs <= egs;
        store_q[tag].eg_count <= lists.eg_count;
        store_q[tag].taus <= taus;
        store_q[tag].tau_count <= lists.tau_count;
        store_q[tag].lrjs <= lrjs;
        store_q[tag].lrj_count <= lists.lrj_count;
      end
      if (sums.sums_valid && sums.sums_tag == GL_TAG_W'(tag)) begin
        store_q[tag].et <= sums.et;
        store_q[tag].et_sat <= sums.et_sat;
        store_q[tag].ht <= sums.ht;
        store_q[tag].ht_sat <= sums.ht_sat;
        store_q[tag].ex <= sums.ex;
        store_q[tag].ex_sat <= sums.ex_sat;
        store_q[tag].ey <= sums.ey;
        store_q[tag].ey_sat <= sums.ey_sat;
        store_q[tag].score <= sums.score;
        store_q[tag].anomaly_flag <= sums.anomaly_flag;
      end
      if (sums.miss_valid && sums.miss_tag == GL_TAG_W'(tag)) begin
        store_q[tag].met <= sums.met;
        store_q[tag].met_phi <= sums.met_phi;
        store_q[tag].met_sat <= sums.met_sat;
        store_q[tag].mht <= sums.mht;
        store_q[tag].mht_phi <= sums.mht_phi;
        store_q[tag].mht_sat <= sums.mht_sat;
      end
    end
  end

  // Delay each crossing start to the cycle before its beat 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_q <= '0;
    end else begin
      launch_q <= {launch_q[LAUNCH_STAGES-2:0], xing.start};
    end
  end

  // Carry the tags without reset, since launch_q qualifies them
  always_ff @(posedge clk) begin
    launch_tag_q <= {launch_tag_q[LAUNCH_STAGES-2:0], xing.start_tag};
  end

  assign launch = launch_q[LAUNCH_STAGES-1];

  // Select the beat to send
  assign frame_valid = launch || sending_q;
  assign frame_index = launch ? '0 : index_q;
  assign frame_tag = launch ? launch_tag_q[LAUNCH_STAGES-1] : tag_q;

  // Read the entry by tag so that no index runs past the store
  always_comb begin
    entry = '0;
    for (int tag = 0; tag < GL_TAGS; tag++) begin
      entry |= frame_tag == GL_TAG_W'(tag) ? store_q[tag] : '0;
    end
  end

  // Rebuild the frame around the entry.
  // The trigger word is read from ery_gl_decide, which holds it from E(n) + 35 until the word of
  // the next crossing, at least 10 cycles later and so after beat 0 in E(n) + 39.
  always_comb begin
    frame = '0;
    frame.bcid = entry.start.bcid;
    frame.bcid_locked = entry.start.bcid_locked;
    frame.first = entry.start.first;
    frame.menu_id = entry.start.menu_id;
    frame.absent = entry.start.absent;
    frame.request = |trig.accepted;
    frame.cut = entry.cut;
    frame.jet_count = entry.jet_count;
    frame.eg_count = entry.eg_count;
    frame.tau_count = entry.tau_count;
    frame.lrj_count = entry.lrj_count;
    frame.passed = trig.passed;
    frame.accepted = trig.accepted;
    frame.jets = entry.jets;
    frame.egs = entry.egs;
    frame.taus = entry.taus;
    frame.lrjs = entry.lrjs;
    frame.et = entry.et;
    frame.et_sat = entry.et_sat;
    frame.ht = entry.ht;
    frame.ht_sat = entry.ht_sat;
    frame.ex = entry.ex;
    frame.ex_sat = entry.ex_sat;
    frame.ey = entry.ey;
    frame.ey_sat = entry.ey_sat;
    frame.met = entry.met;
    frame.met_phi = entry.met_phi;
    frame.met_sat = entry.met_sat;
    frame.mht = entry.mht;
    frame.mht_phi = entry.mht_phi;
    frame.mht_sat = entry.mht_sat;
    frame.score = entry.score;
    frame.anomaly_flag = entry.anomaly_flag;
  end

  // Pad the frame to every value of the beat index
  assign frame_beats = (BEAT_SLOTS * GL_BEAT_W)'(frame);
  assign frame_last  = sending_q && index_q == LAST_BEAT;

  // Step through the ten beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sending_q <= 1'b0;
      index_q <= '0;
      tag_q <= '0;
    end else begin
      sending_q <= frame_valid && frame_index != LAST_BEAT;
      index_q <= frame_valid ? frame_index + 1'b1 : '0;
      tag_q <= frame_tag;
    end
  end

  // Drive the frame, zero between frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gl_valid <= 1'b0;
      gl_sof <= 1'b0;
      gl_data <= '0;
      gl_request <= 1'b0;
    end else begin
      gl_valid <= frame_valid;
      gl_sof <= launch;
      gl_data <= frame_valid ? frame_beats[frame_index] : '0;
      gl_request <= launch && frame.request;
    end
  end

  // Report beat 0 and the end of the first frame of a new menu
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counts.sent <= 1'b0;
      counts.passed <= '0;
      counts.accepted <= '0;
      counts.request <= 1'b0;
      counts.menu_done <= 1'b0;
    end else begin
      counts.sent <= launch;
      counts.passed <= launch ? frame.passed : '0;
      counts.accepted <= launch ? frame.accepted : '0;
      counts.request <= launch && frame.request;
      counts.menu_done <= frame_last && frame.first;
    end
  end

endmodule
