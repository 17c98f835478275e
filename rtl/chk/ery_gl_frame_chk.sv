// Global frame checker

module ery_gl_frame_chk
  import ery_pkg::*;
  import ery_gl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Crossing context
    input logic                 xing_start,
    input logic [ GL_TAG_W-1:0] xing_start_tag,
    input logic [   BCID_W-1:0] xing_bcid,
    input logic                 xing_bcid_locked,
    input logic                 xing_first,
    input logic                 xing_new_menu,
    input logic [GL_INPUTS-1:0] xing_absent,
    input logic                 xing_done,
    input logic [ GL_TAG_W-1:0] xing_done_tag,
    input logic [GL_INPUTS-1:0] xing_cut,
    input logic [         15:0] shadow_menu_id,
    input logic [         15:0] active_menu_id,

    // Lists
    input logic                         jet_valid,
    input logic    [      GL_TAG_W-1:0] jet_tag,
    input logic                         jet_first,
    input gl_jet_t [       GL_JETS-1:0] jets,
    input logic    [GL_JET_COUNT_W-1:0] jet_count,
    input logic                         obj_valid,
    input logic    [      GL_TAG_W-1:0] obj_tag,
    input logic                         obj_first,
    input gl_eg_t  [        GL_EGS-1:0] egs,
    input logic    [ GL_EG_COUNT_W-1:0] eg_count,
    input gl_tau_t [       GL_TAUS-1:0] taus,
    input logic    [GL_TAU_COUNT_W-1:0] tau_count,
    input gl_lrj_t [       GL_LRJS-1:0] lrjs,
    input logic    [GL_LRJ_COUNT_W-1:0] lrj_count,

    // Sums and missing energy
    input logic                       sums_valid,
    input logic [       GL_TAG_W-1:0] sums_tag,
    input logic                       sums_first,
    input logic [        GL_ET_W-1:0] et,
    input logic                       et_sat,
    input logic [        GL_HT_W-1:0] ht,
    input logic                       ht_sat,
    input logic [       GL_EXY_W-1:0] ex,
    input logic                       ex_sat,
    input logic [       GL_EXY_W-1:0] ey,
    input logic                       ey_sat,
    input logic [ANOMALY_SCORE_W-1:0] score,
    input logic                       anomaly_flag,
    input logic                       miss_valid,
    input logic [       GL_TAG_W-1:0] miss_tag,
    input logic                       miss_first,
    input logic [       GL_MET_W-1:0] met,
    input logic [     GL_ANGLE_W-1:0] met_phi,
    input logic                       met_sat,
    input logic [       GL_MHT_W-1:0] mht,
    input logic [     GL_ANGLE_W-1:0] mht_phi,
    input logic                       mht_sat,

    // Trigger word
    input logic                trig_valid,
    input logic [GL_TAG_W-1:0] trig_tag,
    input logic [GL_CONDS-1:0] trig_passed,
    input logic [GL_CONDS-1:0] trig_accepted,

    // Counter events
    input logic                count_sent,
    input logic [GL_CONDS-1:0] count_passed,
    input logic [GL_CONDS-1:0] count_accepted,
    input logic                count_request,
    input logic                count_menu_done,

    // Global frame
    input logic                 gl_valid,
    input logic                 gl_sof,
    input logic [GL_BEAT_W-1:0] gl_data,
    input logic                 gl_request
);

  localparam int START_TO_FRAME = GL_LATENCY - 2;

  // Parts of a crossing seen since its start
  typedef enum int {
    PART_START,
    PART_DONE,
    PART_JETS,
    PART_OBJECTS,
    PART_SUMS,
    PART_MISS,
    PART_TRIG,
    PARTS
  } part_e;

  logic [GL_TAGS-1:0] open_q;
  int arrivals_q[GL_TAGS][PARTS];
  logic [GL_TAGS-1:0] first_q;
  logic [GL_TAGS-1:0] first_agrees_q;
  logic [GL_FRAME_W-1:0] partial_q[GL_TAGS][PARTS];
  logic [GL_FRAME_W-1:0] expect_frame[GL_TAGS];
  logic [15:0] menu_id_q;

  logic [GL_TAG_W-1:0] start_tags_q[START_TO_FRAME];
  logic [START_TO_FRAME-1:0] starts_q;
  logic [GL_TAG_W-1:0] frame_tag;
  logic [GL_TAG_W-1:0] sending_tag_q;
  int beat_q;
  logic all_parts;
  logic [GL_TAGS-1:0] busy_q;

  // Place a field at its bit offset of F
  function automatic void put(ref logic [GL_FRAME_W-1:0] frame, input int lsb, input int width,
                              input logic [63:0] value);
    for (int b = 0; b < width; b++) begin
      frame[lsb+b] = value[b];
    end
  endfunction

  // Record each part by its tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      first_q <= '0;
      first_agrees_q <= '0;
      menu_id_q <= '0;
      for (int t = 0; t < GL_TAGS; t++) begin
        for (int p = 0; p < PARTS; p++) begin
          partial_q[t][p]  <= '0;
          arrivals_q[t][p] <= 0;
        end
      end
    end else begin
      if (xing_start) begin
        automatic logic [GL_FRAME_W-1:0] frame = '0;
        automatic logic [15:0] menu_id = xing_first ? shadow_menu_id : menu_id_q;
        put(frame, 0, 12, 64'(xing_bcid));
        put(frame, 12, 1, 64'(xing_bcid_locked));
        put(frame, 13, 1, 64'(xing_first));
        put(frame, 16, 16, 64'(menu_id));
        put(frame, 32, 6, 64'(xing_absent));
        for (int p = 0; p < PARTS; p++) begin
          partial_q[xing_start_tag][p]  <= '0;
          arrivals_q[xing_start_tag][p] <= 0;
        end
        partial_q[xing_start_tag][PART_START]  <= frame;
        arrivals_q[xing_start_tag][PART_START] <= 1;
        if (xing_first) begin
          menu_id_q <= shadow_menu_id;
        end
        open_q[xing_start_tag] <= 1'b1;
        first_q[xing_start_tag] <= xing_first;
        first_agrees_q[xing_start_tag] <= 1'b1;
      end
      if (xing_done) begin
        automatic logic [GL_FRAME_W-1:0] frame = '0;
        put(frame, 40, 6, 64'(xing_cut));
        partial_q[xing_done_tag][PART_DONE]  <= frame;
        arrivals_q[xing_done_tag][PART_DONE] <= arrivals_q[xing_done_tag][PART_DONE] + 1;
      end
      if (jet_valid) begin
        automatic logic [GL_FRAME_W-1:0] frame = '0;
        put(frame, 48, 4, 64'(jet_count));
        for (int j = 0; j < GL_JETS; j++) begin
          put(frame, 128 + 34 * j, 34, j < int'(jet_count) ? 64'(jets[j]) : 64'(0));
        end
        partial_q[jet_tag][PART_JETS]  <= frame;
        arrivals_q[jet_tag][PART_JETS] <= arrivals_q[jet_tag][PART_JETS] + 1;
        if (jet_first != first_q[jet_tag]) first_agrees_q[jet_tag] <= 1'b0;
      end
      if (obj_valid) begin
        automatic logic [GL_FRAME_W-1:0] frame = '0;
        put(frame, 52, 4, 64'(eg_count));
        put(frame, 56, 3, 64'(tau_count));
        put(frame, 60, 3, 64'(lrj_count));
        for (int e = 0; e < GL_EGS; e++) begin
          put(frame, 536 + 29 * e, 29, e < int'(eg_count) ? 64'(egs[e]) : 64'(0));
        end
        for (int t = 0; t < GL_TAUS; t++) begin
          put(frame, 768 + 32 * t, 32, t < int'(tau_count) ? 64'(taus[t]) : 64'(0));
        end
        for (int l = 0; l < GL_LRJS; l++) begin
          put(frame, 896 + 34 * l, 34, l < int'(lrj_count) ? 64'(lrjs[l]) : 64'(0));
        end
        partial_q[obj_tag][PART_OBJECTS]  <= frame;
        arrivals_q[obj_tag][PART_OBJECTS] <= arrivals_q[obj_tag][PART_OBJECTS] + 1;
        if (obj_first != first_q[obj_tag]) first_agrees_q[obj_tag] <= 1'b0;
      end
      if (sums_valid) begin
        automatic logic [GL_FRAME_W-1:0] frame = '0;
        put(frame, 1032, 26, 64'(et));
        put(frame, 1058, 1, 64'(et_sat));
        put(frame, 1059, 33, 64'(ht));
        put(frame, 1092, 1, 64'(ht_sat));
        put(frame, 1093, 27, 64'(ex));
        put(frame, 1120, 1, 64'(ex_sat));
        put(frame, 1121, 27, 64'(ey));
        put(frame, 1148, 1, 64'(ey_sat));
        put(frame, 1228, 16, 64'(score));
        put(frame, 1244, 1, 64'(anomaly_flag));
        partial_q[sums_tag][PART_SUMS]  <= frame;
        arrivals_q[sums_tag][PART_SUMS] <= arrivals_q[sums_tag][PART_SUMS] + 1;
        if (sums_first != first_q[sums_tag]) first_agrees_q[sums_tag] <= 1'b0;
      end
      if (miss_valid) begin
        automatic logic [GL_FRAME_W-1:0] frame = '0;
        put(frame, 1149, 27, 64'(met));
        put(frame, 1176, 12, 64'(met_phi));
        put(frame, 1188, 1, 64'(met_sat));
        put(frame, 1189, 26, 64'(mht));
        put(frame, 1215, 12, 64'(mht_phi));
        put(frame, 1227, 1, 64'(mht_sat));
        partial_q[miss_tag][PART_MISS]  <= frame;
        arrivals_q[miss_tag][PART_MISS] <= arrivals_q[miss_tag][PART_MISS] + 1;
        if (miss_first != first_q[miss_tag]) first_agrees_q[miss_tag] <= 1'b0;
      end
      if (trig_valid) begin
        automatic logic [GL_FRAME_W-1:0] frame = '0;
        put(frame, 14, 1, 64'(trig_accepted != '0));
        put(frame, 64, 32, 64'(trig_passed));
        put(frame, 96, 32, 64'(trig_accepted));
        partial_q[trig_tag][PART_TRIG]  <= frame;
        arrivals_q[trig_tag][PART_TRIG] <= arrivals_q[trig_tag][PART_TRIG] + 1;
      end
      if (count_sent) begin
        open_q[frame_tag] <= 1'b0;
      end
    end
  end

  // Follow each start to its frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starts_q <= '0;
      for (int s = 0; s < START_TO_FRAME; s++) begin
        start_tags_q[s] <= '0;
      end
      sending_tag_q <= '0;
      beat_q <= GL_BEATS;
    end else begin
      starts_q <= {starts_q[START_TO_FRAME-2:0], xing_start};
      start_tags_q[0] <= xing_start_tag;
      for (int s = 1; s < START_TO_FRAME; s++) begin
        start_tags_q[s] <= start_tags_q[s-1];
      end
      if (gl_sof) begin
        sending_tag_q <= frame_tag;
        beat_q <= 1;
      end else if (beat_q < GL_BEATS) begin
        beat_q <= beat_q + 1;
      end
    end
  end

  assign frame_tag = start_tags_q[START_TO_FRAME-1];

  // Hold each entry busy from its start until the last beat of its frame is on gl_data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      if (gl_valid && beat_q == GL_BEATS - 1) begin
        busy_q[sending_tag_q] <= 1'b0;
      end
      if (xing_start) begin
        busy_q[xing_start_tag] <= 1'b1;
      end
    end
  end

  // Merge the parts of each crossing
  always_comb begin
    for (int t = 0; t < GL_TAGS; t++) begin
      expect_frame[t] = '0;
      for (int p = 0; p < PARTS; p++) begin
        expect_frame[t] |= partial_q[t][p];
      end
    end
  end

  always_comb begin
    all_parts = 1'b1;
    for (int p = 0; p < PARTS; p++) begin
      if (arrivals_q[frame_tag][p] != 1) all_parts = 1'b0;
    end
  end

  // Check the frame timing
  a_frame_latency :
  assert property (@(posedge clk) disable iff (!rst_n) gl_sof == starts_q[START_TO_FRAME-1])
  else $error("gl_sof %0b, not %0d cycles after xing.start", $sampled(gl_sof), START_TO_FRAME);

  a_beats_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) gl_valid == (gl_sof || beat_q < GL_BEATS))
  else $error("gl_valid %0b at beat %0d of a frame", $sampled(gl_valid), $sampled(beat_q));

  a_sof_every_tenth :
  assert property (@(posedge clk) disable iff (!rst_n) gl_sof |-> beat_q >= GL_BEATS)
  else $error("gl_sof inside a frame at beat %0d", $sampled(beat_q));

  a_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !gl_valid |-> gl_data == '0)
  else $error("gl_data not zero between frames");

  a_request_sof :
  assert property (@(posedge clk) disable iff (!rst_n) gl_request |-> gl_sof)
  else $error("gl_request without gl_sof");

  // Check that a start never takes an entry whose frame is still being sent
  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    xing_start |-> xing_start_tag < GL_TAG_W'(GL_TAGS) && !busy_q[xing_start_tag])
  else $error("crossing start overwrites the entry of tag %0d in flight", $sampled(xing_start_tag));

  a_part_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!xing_done || busy_q[xing_done_tag]) && (!jet_valid || busy_q[jet_tag])
        && (!obj_valid || busy_q[obj_tag]) && (!sums_valid || busy_q[sums_tag])
        && (!miss_valid || busy_q[miss_tag]) && (!trig_valid || busy_q[trig_tag]))
  else $error("a crossing part arrived for an entry with no crossing in flight");

  // Check that the trigger word of the launched crossing is still held at beat 0
  a_trig_held :
  assert property (@(posedge clk) disable iff (!rst_n) gl_sof |-> $past(trig_tag) == frame_tag)
  else $error("trigger word of another tag held at beat 0 of tag %0d", $sampled(frame_tag));

  // Check that every part of the frame came once under its tag
  a_parts_in :
  assert property (@(posedge clk) disable iff (!rst_n) gl_sof |-> open_q[frame_tag] && all_parts)
  else $error("frame of tag %0d sent without each of its parts exactly once", $sampled(frame_tag));

  a_first_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) gl_sof |-> first_agrees_q[frame_tag])
  else $error("first flags of tag %0d disagree with xing.first", $sampled(frame_tag));

  // Check the layout beat by beat
  a_beat0_layout :
  assert property (@(posedge clk) disable iff (!rst_n)
    gl_sof |-> gl_data == expect_frame[frame_tag][127:0] && gl_request == expect_frame[frame_tag][14])
  else $error("beat 0 of tag %0d differs from its fields", $sampled(frame_tag));

  a_beat_layout :
  assert property (@(posedge clk) disable iff (!rst_n)
    gl_valid && !gl_sof |-> gl_data == expect_frame[sending_tag_q][128*beat_q+:128])
  else
    $error(
        "beat %0d of tag %0d differs from its fields", $sampled(beat_q), $sampled(sending_tag_q)
    );

  // Check the counter events
  a_count_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_sent == gl_sof && count_request == gl_request
        && count_passed == (gl_sof ? gl_data[95:64] : '0)
        && count_accepted == (gl_sof ? gl_data[127:96] : '0))
  else $error("beat 0 counter events differ from the frame");

  a_menu_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_menu_done == (gl_valid && beat_q == GL_BEATS - 1 && expect_frame[sending_tag_q][13]))
  else $error("menu_done %0b not at the last beat of a first frame", $sampled(count_menu_done));

  logic [15:0] sending_menu_id;

  assign sending_menu_id = expect_frame[sending_tag_q][31:16];

  a_menu_done_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_menu_done |=> active_menu_id == $past(sending_menu_id))
  else $error("active menu loaded with menu ID %h", $sampled(active_menu_id));

  // The copy that the unit read at the crossing start must hold its menu's ID
  logic [15:0] start_menu_id;

  assign start_menu_id = xing_first ? shadow_menu_id : menu_id_q;

  a_menu_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    xing_start |-> (xing_new_menu ? shadow_menu_id : active_menu_id) == start_menu_id)
  else $error("crossing start read the %s menu ID, its menu has %h",
              $sampled(xing_new_menu) ? "shadow" : "active", $sampled(start_menu_id));

  // Cover a frame of a new menu and a request
  c_first_frame :
  cover property (@(posedge clk) disable iff (!rst_n) count_menu_done);

  c_request :
  cover property (@(posedge clk) disable iff (!rst_n) gl_request);

endmodule

bind ery_gl_frame ery_gl_frame_chk u_gl_frame_chk (
    .clk(clk),
    .rst_n(rst_n),
    .xing_start(xing.start),
    .xing_start_tag(xing.start_tag),
    .xing_bcid(xing.bcid),
    .xing_bcid_locked(xing.bcid_locked),
    .xing_first(xing.first),
    .xing_new_menu(xing.new_menu),
    .xing_absent(xing.absent),
    .xing_done(xing.done),
    .xing_done_tag(xing.done_tag),
    .xing_cut(xing.cut),
    .shadow_menu_id(menu.shadow.menu_id),
    .active_menu_id(menu.active.menu_id),
    .jet_valid(lists.jet_valid),
    .jet_tag(lists.jet_tag),
    .jet_first(lists.jet_first),
    .jets(lists.jets),
    .jet_count(lists.jet_count),
    .obj_valid(lists.obj_valid),
    .obj_tag(lists.obj_tag),
    .obj_first(lists.obj_first),
    .egs(lists.egs),
    .eg_count(lists.eg_count),
    .taus(lists.taus),
    .tau_count(lists.tau_count),
    .lrjs(lists.lrjs),
    .lrj_count(lists.lrj_count),
    .sums_valid(sums.sums_valid),
    .sums_tag(sums.sums_tag),
    .sums_first(sums.sums_first),
    .et(sums.et),
    .et_sat(sums.et_sat),
    .ht(sums.ht),
    .ht_sat(sums.ht_sat),
    .ex(sums.ex),
    .ex_sat(sums.ex_sat),
    .ey(sums.ey),
    .ey_sat(sums.ey_sat),
    .score(sums.score),
    .anomaly_flag(sums.anomaly_flag),
    .miss_valid(sums.miss_valid),
    .miss_tag(sums.miss_tag),
    .miss_first(sums.miss_first),
    .met(sums.met),
    .met_phi(sums.met_phi),
    .met_sat(sums.met_sat),
    .mht(sums.mht),
    .mht_phi(sums.mht_phi),
    .mht_sat(sums.mht_sat),
    .trig_valid(trig.valid),
    .trig_tag(trig.tag),
    .trig_passed(trig.passed),
    .trig_accepted(trig.accepted),
    .count_sent(counts.sent),
    .count_passed(counts.passed),
    .count_accepted(counts.accepted),
    .count_request(counts.request),
    .count_menu_done(counts.menu_done),
    .gl_valid(gl_valid),
    .gl_sof(gl_sof),
    .gl_data(gl_data),
    .gl_request(gl_request)
);
