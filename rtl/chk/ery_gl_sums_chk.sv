// Ring sums and missing energy checker

module ery_gl_sums_chk
  import ery_pkg::*;
  import ery_gl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [WSUM_W-1:0] shadow_mht_thr,
    input logic [WSUM_W-1:0] active_mht_thr,

    // Beats
    input logic                                beat_valid,
    input logic [GL_BEAT_IDX_W-1:0]            beat_index,
    input logic [GL_TAG_W-1:0]                 beat_tag,
    input logic                                beat_first,
    input logic [GL_INPUTS-1:0][GL_BEAT_W-1:0] beat_data,

    // Jet list
    input logic                        jet_valid,
    input logic [      GL_TAG_W-1:0]   jet_tag,
    input logic                        jet_first,
    input logic                        jet_new_menu,
    input gl_jet_t [GL_JETS-1:0]       jets,
    input logic [GL_JET_COUNT_W-1:0]   jet_count,

    // Ring sums
    input logic                              sums_valid,
    input logic        [       GL_TAG_W-1:0] sums_tag,
    input logic                              sums_first,
    input logic        [        GL_ET_W-1:0] et,
    input logic                              et_sat,
    input logic        [        GL_HT_W-1:0] ht,
    input logic                              ht_sat,
    input logic signed [       GL_EXY_W-1:0] ex,
    input logic                              ex_sat,
    input logic signed [       GL_EXY_W-1:0] ey,
    input logic                              ey_sat,
    input logic        [ANOMALY_SCORE_W-1:0] score,
    input logic                              anomaly_flag,

    // Missing ET and HT
    input logic                  miss_valid,
    input logic [  GL_TAG_W-1:0] miss_tag,
    input logic                  miss_first,
    input logic [  GL_MET_W-1:0] met,
    input logic [GL_ANGLE_W-1:0] met_phi,
    input logic                  met_sat,
    input logic [  GL_MHT_W-1:0] mht,
    input logic [GL_ANGLE_W-1:0] mht_phi,
    input logic                  mht_sat,

    // Both CORDIC copies
    input logic                miss_side_valid,
    input logic [GL_TAG_W:0]   met_side,
    input logic                mht_side_valid,
    input logic [GL_TAG_W:0]   mht_side
);

  // Allow results up to E + 14 and E + 34
  localparam int SUMS_LAG_MAX = 12;
  localparam int MISS_LAG_MAX = 32;
  localparam real PI = 3.14159265358979323846;

  typedef struct {
    longint unsigned start;
    logic [GL_TAG_W-1:0] tag;
    logic first;
    bit flag;
    longint et;
    bit et_sat;
    longint ht;
    bit ht_sat;
    longint ex;
    bit ex_sat;
    longint ey;
    bit ey_sat;
    longint score;
    bit sums_done;
    bit jets_seen;
    longint hx;
    longint hy;
    bit mht_sat;
  } crossing_t;

  // Round a reference coefficient half away from zero
  function automatic longint coefficient(input bit sine, input int index);
    real angle;
    real value;

    // Give zero past the ring as the table does. Such a phi comes only from a list left
    // undefined by an input out of order.
    if (index >= RING_PHI) begin
      return 0;
    end
    angle = 2.0 * PI * (real'(index) + 0.5) / real'(RING_PHI);
    value = 32768.0 * (sine ? $sin(angle) : $cos(angle));
    return value < 0.0 ? -longint'($floor(-value + 0.5)) : longint'($floor(value + 0.5));
  endfunction

  // Check magnitude and phi against the float vector
  function automatic bit within_bounds(input longint x, input longint y, input longint magnitude,
                                       input longint angle);
    real length;
    real error;
    real exact;
    length = $sqrt(real'(x) * real'(x) + real'(y) * real'(y));
    error  = real'(magnitude) - length;
    if (error > 1.0 + length / 65536.0 || -error > 1.0 + length / 65536.0) begin
      return 1'b0;
    end
    if (length >= 32.0) begin
      exact = $atan2(real'(y), real'(x)) * 4096.0 / (2.0 * PI);
      error = real'(angle) - exact;
      error = error - 4096.0 * $floor(error / 4096.0 + 0.5);
      if (error > 1.0 || error < -1.0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  longint unsigned cycle;
  logic [WSUM_W-1:0] active_thr;
  crossing_t crossings[$];
  int sums_lag;
  int miss_lag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      active_thr <= '0;
      sums_lag <= 0;
      miss_lag <= 0;
      crossings.delete();
    end else begin
      cycle <= cycle + 1;

      // Open a crossing at beat 0
      if (beat_valid && beat_index == '0) begin
        crossing_t crossing;
        crossing = '{default: 0};
        crossing.start = cycle;
        crossing.tag = beat_tag;
        crossing.first = beat_first;
        for (int input_index = 0; input_index < GL_INPUTS; input_index++) begin
          crossing.flag |= beat_data[input_index][IN_ANOMALY_FLAG_BIT];
        end
        crossings.push_back(crossing);
      end

      // Add the sums of beat 6 and the scores of beat 9
      if (beat_valid && beat_index == GL_BEAT_IDX_W'(IN_SUMS_BEAT)) begin
        a_sums_beat_open :
        assert (crossings.size() != 0)
        else $error("beat 6 of no crossing");
        if (crossings.size() != 0) begin
          for (int input_index = 0; input_index < GL_INPUTS; input_index++) begin
            logic [GL_BEAT_W-1:0] data;
            data = beat_data[input_index];
            crossings[$].et += longint'(data[22:0]);
            crossings[$].et_sat |= data[31];
            crossings[$].ht += longint'(data[61:32]);
            crossings[$].ht_sat |= data[63];
            crossings[$].ex += longint'(signed'(data[87:64]));
            crossings[$].ex_sat |= data[95];
            crossings[$].ey += longint'(signed'(data[119:96]));
            crossings[$].ey_sat |= data[127];
          end
        end
      end
      if (beat_valid && beat_index == GL_BEAT_IDX_W'(IN_SCORE_BEAT) && crossings.size() != 0) begin
        for (int input_index = 0; input_index < GL_INPUTS; input_index++) begin
          longint value;
          value = longint'(beat_data[input_index][79:64]);
          if (value > crossings[$].score) begin
            crossings[$].score = value;
          end
        end
      end

      // Build the MHT vector of the crossing with the jet list's tag
      if (jet_valid) begin
        automatic logic [WSUM_W-1:0] thr = jet_first ? shadow_mht_thr : active_thr;
        automatic int match = -1;
        if (jet_first) begin
          active_thr <= shadow_mht_thr;
        end

        // Check the copy that the unit reads for the crossing
        a_mht_thr_copy :
        assert ((jet_new_menu ? shadow_mht_thr : active_mht_thr) == thr)
        else $error("jet list of tag %0d reads the %s MHT threshold %h, its menu has %h", jet_tag,
                    jet_new_menu ? "shadow" : "active",
                    jet_new_menu ? shadow_mht_thr : active_mht_thr, thr);
        foreach (crossings[index]) begin
          if (crossings[index].tag == jet_tag && !crossings[index].jets_seen && match < 0) begin
            match = index;
          end
        end
        a_jets_matched :
        assert (match >= 0)
        else $error("jet list of tag %0d matches no crossing in flight", jet_tag);
        if (match >= 0) begin
          automatic longint ax = 0;
          automatic longint ay = 0;
          automatic bit saturated = 0;
          for (int slot = 0; slot < GL_JETS; slot++) begin
            if (slot < int'(jet_count) && jets[slot].et >= thr) begin
              ax += longint'(jets[slot].et) * coefficient(1'b0, int'(jets[slot].phi));
              ay += longint'(jets[slot].et) * coefficient(1'b1, int'(jets[slot].phi));
              saturated |= jets[slot].sat;
            end
          end
          crossings[match].hx = (-ax + 16384) >>> 15;
          crossings[match].hy = (-ay + 16384) >>> 15;
          crossings[match].mht_sat = saturated;
          crossings[match].jets_seen = 1'b1;
          a_jets_first :
          assert (jet_first == crossings[match].first)
          else $error("jet list of tag %0d has first %0d, its crossing %0d", jet_tag, jet_first,
                      crossings[match].first);
        end
      end

      // Compare the ring sums with the recomputation
      if (sums_valid) begin
        automatic int match = -1;
        foreach (crossings[index]) begin
          if (!crossings[index].sums_done && match < 0) begin
            match = index;
          end
        end
        a_sums_expected :
        assert (match >= 0)
        else $error("ring sums of no crossing");
        if (match >= 0) begin
          automatic crossing_t crossing = crossings[match];
          automatic int lag = int'(cycle - crossing.start);
          crossings[match].sums_done = 1'b1;
          a_sums_lag :
          assert (lag <= SUMS_LAG_MAX && (sums_lag == 0 || lag == sums_lag))
          else $error("ring sums %0d cycles after beat 0, before %0d", lag, sums_lag);
          sums_lag <= lag;
          a_sums_values :
          assert (sums_tag == crossing.tag && sums_first == crossing.first
                  && longint'(et) == crossing.et && et_sat == crossing.et_sat
                  && longint'(ht) == crossing.ht && ht_sat == crossing.ht_sat
                  && longint'(ex) == crossing.ex && ex_sat == crossing.ex_sat
                  && longint'(ey) == crossing.ey && ey_sat == crossing.ey_sat
                  && longint'(score) == crossing.score && anomaly_flag == crossing.flag)
          else $error("ring sums of tag %0d: ET %0d HT %0d Ex %0d Ey %0d score %0d, expected %0d %0d %0d %0d %0d",
                      crossing.tag, et, ht, ex, ey, score, crossing.et, crossing.ht,
                      crossing.ex, crossing.ey, crossing.score);
        end
      end

      // Check MET and MHT of the oldest crossing
      if (miss_valid) begin
        a_miss_expected :
        assert (crossings.size() != 0 && crossings[0].sums_done && crossings[0].jets_seen)
        else $error("MET and MHT of no complete crossing");
        if (crossings.size() != 0) begin
          automatic crossing_t crossing = crossings.pop_front();
          automatic int lag = int'(cycle - crossing.start);
          automatic bit met_saturated = crossing.ex_sat || crossing.ey_sat;
          a_miss_lag :
          assert (lag <= MISS_LAG_MAX && (miss_lag == 0 || lag == miss_lag))
          else $error("MET and MHT %0d cycles after beat 0, before %0d", lag, miss_lag);
          miss_lag <= lag;
          a_miss_tag :
          assert (miss_tag == crossing.tag && miss_first == crossing.first)
          else $error("MET and MHT with tag %0d, expected %0d", miss_tag, crossing.tag);
          a_met_sat :
          assert (met_sat == met_saturated && (!met_saturated || met == '1))
          else $error("MET saturation %0d, magnitude %0d", met_sat, met);
          a_mht_sat :
          assert (mht_sat == crossing.mht_sat && (!crossing.mht_sat || mht == '1))
          else $error("MHT saturation %0d, magnitude %0d", mht_sat, mht);
          a_met_bounds :
          assert (met_saturated || within_bounds(-crossing.ex, -crossing.ey, longint'(met),
                                                 longint'(met_phi)))
          else $error("MET %0d phi %0d of (%0d, %0d) outside the bounds", met, met_phi,
                      -crossing.ex, -crossing.ey);
          a_mht_bounds :
          assert (crossing.mht_sat || within_bounds(crossing.hx, crossing.hy, longint'(mht),
                                                    longint'(mht_phi)))
          else $error("MHT %0d phi %0d of (%0d, %0d) outside the bounds", mht, mht_phi,
                      crossing.hx, crossing.hy);
        end
      end
    end
  end

  // Match the two CORDIC copies
  a_copies_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) mht_side_valid == miss_side_valid);

  a_copies_tag :
  assert property (@(posedge clk) disable iff (!rst_n) miss_side_valid |-> mht_side == met_side)
  else $error("MHT of tag %0d beside MET of tag %0d", mht_side[GL_TAG_W:1], met_side[GL_TAG_W:1]);

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid |=> !sums_valid);

  // Cover the vectors of interest
  c_met_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) miss_valid && met_sat);

  c_mht_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) miss_valid && mht_sat);

  c_met_on_x_axis :
  cover property (@(posedge clk) disable iff (!rst_n) sums_valid && ey == '0 && ex != '0);

  c_met_on_y_axis :
  cover property (@(posedge clk) disable iff (!rst_n) sums_valid && ex == '0 && ey != '0);

  c_met_zero :
  cover property (@(posedge clk) disable iff (!rst_n) sums_valid && ex == '0 && ey == '0);

  c_mht_zero :
  cover property (@(posedge clk) disable iff (!rst_n) miss_valid && mht == '0);

endmodule

bind ery_gl_sums ery_gl_sums_chk u_sums_chk (
    .clk(clk),
    .rst_n(rst_n),
    .shadow_mht_thr(menu.shadow.mht_jet_thr),
    .active_mht_thr(menu.active.mht_jet_thr),
    .beat_valid(beats.valid),
    .beat_index(beats.beat),
    .beat_tag(beats.tag),
    .beat_first(beats.first),
    .beat_data(beats.data),
    .jet_valid(lists.jet_valid),
    .jet_tag(lists.jet_tag),
    .jet_first(lists.jet_first),
    .jet_new_menu(lists.jet_new_menu),
    .jets(lists.jets),
    .jet_count(lists.jet_count),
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
    .miss_side_valid(sums.miss_valid),
    .met_side(miss_side),
    .mht_side_valid(mht_out_valid),
    .mht_side(mht_out_side)
);
