// Condition and prescale checker

module ery_gl_decide_chk
  import ery_pkg::*;
  import ery_gl_pkg::*;
  import ery_gl_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input gl_menu_t shadow,
    input gl_menu_t active,

    // Stage selects and the tags of the crossings they serve
    input logic [GL_CONDS-1:0] jet_select,
    input logic mass_select,
    input logic [GL_TAG_W-1:0] jet_stage_tag,
    input logic [GL_CONDS-1:0] obj_select,
    input logic [GL_TAG_W-1:0] obj_stage_tag,
    input logic [GL_CONDS-1:0] sum_select,
    input logic [GL_TAG_W-1:0] sum_stage_tag,

    input logic jet_valid,
    input logic [GL_TAG_W-1:0] jet_tag,
    input logic jet_first,
    input gl_jet_t [GL_JETS-1:0] jets,
    input logic [GL_JET_COUNT_W-1:0] jet_count,

    input logic obj_valid,
    input logic [GL_TAG_W-1:0] obj_tag,
    input logic obj_first,
    input gl_eg_t [GL_EGS-1:0] egs,
    input logic [GL_EG_COUNT_W-1:0] eg_count,
    input gl_tau_t [GL_TAUS-1:0] taus,
    input logic [GL_TAU_COUNT_W-1:0] tau_count,
    input gl_lrj_t [GL_LRJS-1:0] lrjs,
    input logic [GL_LRJ_COUNT_W-1:0] lrj_count,

    input logic sums_valid,
    input logic [GL_TAG_W-1:0] sums_tag,
    input logic sums_first,
    input logic [GL_ET_W-1:0] et,
    input logic et_sat,
    input logic [GL_HT_W-1:0] ht,
    input logic ht_sat,
    input logic [ANOMALY_SCORE_W-1:0] score,
    input logic anomaly_flag,

    input logic miss_valid,
    input logic [GL_TAG_W-1:0] miss_tag,
    input logic miss_first,
    input logic miss_new_menu,
    input logic [GL_MET_W-1:0] met,
    input logic met_sat,
    input logic [GL_MHT_W-1:0] mht,
    input logic mht_sat,

    input logic trig_valid,
    input logic [GL_TAG_W-1:0] trig_tag,
    input logic [GL_CONDS-1:0] trig_passed,
    input logic [GL_CONDS-1:0] trig_accepted
);

  localparam int TAGS = 2 ** GL_TAG_W;
  localparam int TRIG_LAG = 1;

  // Cycles that each part must lead the missing energy by, so that the unit has stored its result
  localparam longint JET_LEAD = 8;
  localparam longint OBJ_LEAD = 3;
  localparam longint SUMS_LEAD = 2;
  localparam real PI = 3.14159265358979323846;

  typedef logic [GL_CONDS-1:0] cond_bits_t;

  typedef struct packed {
    logic [GL_TAG_W-1:0] tag;
    logic first;
    cond_bits_t passed;
    cond_bits_t accepted;
    cond_bits_t enabled;
    cond_bits_t blocked;
    cond_bits_t single;
    cond_bits_t pending;
    cond_bits_t mass_close;
    logic [COND_TYPES-1:0][GL_CONDS-1:0] of_type;
  } expected_t;

  // Round COSD half away from zero
  function automatic longint cosd(input int d);
    real value;
    value = 16384.0 * $cos(2.0 * PI * real'(d) / 96.0);
    return value < 0.0 ? -longint'($floor(-value + 0.5)) : longint'($floor(value + 0.5));
  endfunction

  function automatic logic in_window(input logic [ETA_W-1:0] eta, input gl_cond_cfg_t cfg);
    return eta >= cfg.eta_low && eta <= cfg.eta_high;
  endfunction

  // Judge the dijet mass of one condition; close marks a pair that fails on the mass alone
  function automatic logic mass_pass(input gl_cond_t cond, input gl_menu_t tables,
                                     input gl_jet_t [GL_JETS-1:0] list,
                                     input logic [GL_JET_COUNT_W-1:0] count, output logic close);
    logic pass;
    int listed;
    pass = 1'b0;
    close = 1'b0;
    listed = int'(count) < MASS_JETS ? int'(count) : MASS_JETS;
    for (int a = 0; a < listed; a++) begin
      for (int b = a + 1; b < listed; b++) begin
        longint ch;
        longint diff;
        longint dm;
        int d;
        int deta;
        if (longint'(list[a].et) < longint'(cond.thr) || longint'(list[b].et) < longint'(cond.thr)) begin
          continue;
        end
        deta = int'(list[a].eta) - int'(list[b].eta);
        deta = deta < 0 ? -deta : deta;
        if (deta < int'(cond.cfg.min_deta)) begin
          continue;
        end
        ch = longint'(tables.cosh[list[a].eta]) * longint'(tables.cosh[list[b].eta])
           - longint'(signed'(tables.sinh[list[a].eta])) * longint'(signed'(tables.sinh[list[b].eta]));
        d = int'(list[a].phi) - int'(list[b].phi);
        d = d < 0 ? -d : d;
        d = d > 48 ? 96 - d : d;
        diff = ch - cosd(d) * 1024;
        dm = (diff + 2048) >>> 12;
        dm = dm < 0 ? 0 : dm > 1048575 ? 1048575 : dm;
        if (longint'(list[a].et) * longint'(list[b].et) * dm >= longint'(cond.mass) <<< 21) begin
          pass = 1'b1;
        end else begin
          close = 1'b1;
        end
      end
    end
    return pass;
  endfunction

  // Keep crossing records by tag
  logic [TAGS-1:0] open_q;
  logic [TAGS-1:0] first_q;
  logic [TAGS-1:0] jet_seen_q;
  logic [TAGS-1:0] obj_seen_q;
  logic [TAGS-1:0] sums_seen_q;
  longint cycle_q;
  longint jet_at_q[TAGS];
  longint obj_at_q[TAGS];
  longint sums_at_q[TAGS];
  gl_menu_t menu_q[TAGS];
  gl_menu_t active_q;
  gl_jet_t [GL_JETS-1:0] jets_q[TAGS];
  logic [GL_JET_COUNT_W-1:0] jet_count_q[TAGS];
  gl_eg_t [GL_EGS-1:0] egs_q[TAGS];
  logic [GL_EG_COUNT_W-1:0] eg_count_q[TAGS];
  gl_tau_t [GL_TAUS-1:0] taus_q[TAGS];
  logic [GL_TAU_COUNT_W-1:0] tau_count_q[TAGS];
  gl_lrj_t [GL_LRJS-1:0] lrjs_q[TAGS];
  logic [GL_LRJ_COUNT_W-1:0] lrj_count_q[TAGS];
  logic [GL_ET_W-1:0] et_q[TAGS];
  logic et_sat_q[TAGS];
  logic [GL_HT_W-1:0] ht_q[TAGS];
  logic ht_sat_q[TAGS];
  logic [ANOMALY_SCORE_W-1:0] score_q[TAGS];
  logic anomaly_q[TAGS];
  longint passes_since[GL_CONDS];
  expected_t expected_queue[$];
  expected_t head;
  logic head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      jet_seen_q <= '0;
      obj_seen_q <= '0;
      sums_seen_q <= '0;
      cycle_q <= 0;
      active_q <= '0;
      for (int r = 0; r < COSH_ROWS; r++) begin
        active_q.cosh[r] <= GL_COSH_RESET;
      end
      for (int k = 0; k < GL_CONDS; k++) begin
        passes_since[k] <= 0;
      end
      expected_queue.delete();
      head_valid <= 1'b0;
    end else begin
      automatic logic [TAGS-1:0] open_now = open_q;
      automatic logic [TAGS-1:0] first_now = first_q;
      automatic gl_menu_t active_now = active_q;
      automatic logic [2:0] part_valid = {jet_valid, obj_valid, sums_valid};
      automatic logic [2:0][GL_TAG_W-1:0] part_tag = {jet_tag, obj_tag, sums_tag};
      automatic logic [2:0] part_first = {jet_first, obj_first, sums_first};

      // Open a record at the first part, with the menu of a first crossing
      for (int part = 0; part < 3; part++) begin
        if (part_valid[part] && !open_now[part_tag[part]]) begin
          if (part_first[part]) begin
            active_now = shadow;
          end
          open_now[part_tag[part]] = 1'b1;
          first_now[part_tag[part]] = part_first[part];
          menu_q[part_tag[part]] <= active_now;
        end
      end
      active_q <= active_now;

      // Take each part
      cycle_q <= cycle_q + 1;
      if (jet_valid) begin
        jets_q[jet_tag] <= jets;
        jet_count_q[jet_tag] <= jet_count;
        jet_seen_q[jet_tag] <= 1'b1;
        jet_at_q[jet_tag] <= cycle_q;
      end
      if (obj_valid) begin
        egs_q[obj_tag] <= egs;
        eg_count_q[obj_tag] <= eg_count;
        taus_q[obj_tag] <= taus;
        tau_count_q[obj_tag] <= tau_count;
        lrjs_q[obj_tag] <= lrjs;
        lrj_count_q[obj_tag] <= lrj_count;
        obj_seen_q[obj_tag] <= 1'b1;
        obj_at_q[obj_tag] <= cycle_q;
      end
      if (sums_valid) begin
        et_q[sums_tag] <= et;
        et_sat_q[sums_tag] <= et_sat;
        ht_q[sums_tag] <= ht;
        ht_sat_q[sums_tag] <= ht_sat;
        score_q[sums_tag] <= score;
        anomaly_q[sums_tag] <= anomaly_flag;
        sums_seen_q[sums_tag] <= 1'b1;
        sums_at_q[sums_tag] <= cycle_q;
      end

      // Evaluate at the missing energy
      if (miss_valid) begin
        automatic expected_t entry = '0;
        automatic gl_menu_t menu_now = menu_q[miss_tag];
        entry.tag = miss_tag;
        entry.first = first_q[miss_tag];
        for (int k = 0; k < GL_CONDS; k++) begin
          automatic gl_cond_t cond = menu_now.cond[k];
          automatic longint thr = longint'(cond.thr);
          automatic int hits = 0;
          automatic logic pass = 1'b0;
          automatic logic close = 1'b0;
          automatic longint since = entry.first ? 0 : passes_since[k];
          unique case (cond.cfg.kind)
            COND_JET: begin
              for (int j = 0; j < int'(jet_count_q[miss_tag]); j++) begin
                hits += int'(longint'(jets_q[miss_tag][j].et) >= thr
                             && in_window(jets_q[miss_tag][j].eta, cond.cfg));
              end
              pass = hits > int'(cond.cfg.count);
            end
            COND_EG: begin
              for (int e = 0; e < int'(eg_count_q[miss_tag]); e++) begin
                hits += int'(longint'(egs_q[miss_tag][e].et) >= thr
                             && in_window(egs_q[miss_tag][e].eta, cond.cfg)
                             && (egs_q[miss_tag][e].iso || !cond.cfg.iso)
                             && (egs_q[miss_tag][e].hoe || !cond.cfg.hoe));
              end
              pass = hits > int'(cond.cfg.count);
            end
            COND_TAU: begin
              for (int t = 0; t < int'(tau_count_q[miss_tag]); t++) begin
                hits += int'(longint'(taus_q[miss_tag][t].et) >= thr
                             && in_window(taus_q[miss_tag][t].eta, cond.cfg)
                             && (taus_q[miss_tag][t].iso || !cond.cfg.iso));
              end
              pass = hits > int'(cond.cfg.count);
            end
            COND_LRJ: begin
              for (int l = 0; l < int'(lrj_count_q[miss_tag]); l++) begin
                hits += int'(longint'(lrjs_q[miss_tag][l].et) >= thr
                             && in_window(lrjs_q[miss_tag][l].eta, cond.cfg));
              end
              pass = hits > int'(cond.cfg.count);
            end
            COND_ET: pass = et_sat_q[miss_tag] || longint'(et_q[miss_tag]) >= thr;
            COND_HT: pass = ht_sat_q[miss_tag] || longint'(ht_q[miss_tag]) >= thr;
            COND_MET: pass = met_sat || longint'(met) >= thr;
            COND_MHT: pass = mht_sat || longint'(mht) >= thr;
            COND_ANOMALY: pass = cond.cfg.score ? longint'(score_q[miss_tag]) >= thr : anomaly_q[miss_tag];
            COND_MASS: pass = mass_pass(cond, menu_now, jets_q[miss_tag], jet_count_q[miss_tag], close);
            default: pass = 1'b0;
          endcase
          pass &= cond.cfg.enable;
          entry.enabled[k] = cond.cfg.enable;
          entry.passed[k] = pass;
          entry.blocked[k] = cond.prescale == '0;
          entry.single[k] = cond.prescale == PRESCALE_W'(1);
          entry.pending[k] = entry.first && passes_since[k] != 0;
          entry.mass_close[k] = cond.cfg.enable && cond.cfg.kind == COND_MASS && close && !pass;
          if (int'(cond.cfg.kind) < COND_TYPES) begin
            entry.of_type[cond.cfg.kind][k] = cond.cfg.enable;
          end

          // Count passes since the restart
          if (pass) begin
            since++;
          end
          entry.accepted[k] = pass && cond.prescale != '0 && since % longint'(cond.prescale) == 0;
          passes_since[k] <= cond.prescale == '0 ? 0 : since % longint'(cond.prescale);
        end
        expected_queue.push_back(entry);
        open_now[miss_tag] = 1'b0;
        jet_seen_q[miss_tag] <= 1'b0;
        obj_seen_q[miss_tag] <= 1'b0;
        sums_seen_q[miss_tag] <= 1'b0;
      end
      open_q  <= open_now;
      first_q <= first_now;

      // Present the oldest word
      if (trig_valid && expected_queue.size() > 0) begin
        void'(expected_queue.pop_front());
      end
      head_valid <= expected_queue.size() > 0;
      head <= expected_queue.size() > 0 ? expected_queue[0] : '0;
    end
  end

  // Track the parts
  logic jet_fresh;
  logic obj_fresh;
  logic sums_fresh;
  logic parts_in;
  logic jet_first_agrees;
  logic obj_first_agrees;
  logic sums_first_agrees;
  logic miss_first_agrees;

  assign jet_fresh = !jet_seen_q[jet_tag];
  assign obj_fresh = !obj_seen_q[obj_tag];
  assign sums_fresh = !sums_seen_q[sums_tag];
  assign parts_in = jet_seen_q[miss_tag] && obj_seen_q[miss_tag] && sums_seen_q[miss_tag]
      && cycle_q - jet_at_q[miss_tag] >= JET_LEAD && cycle_q - obj_at_q[miss_tag] >= OBJ_LEAD
      && cycle_q - sums_at_q[miss_tag] >= SUMS_LEAD;
  assign jet_first_agrees = !open_q[jet_tag] || first_q[jet_tag] == jet_first;
  assign obj_first_agrees = !open_q[obj_tag] || first_q[obj_tag] == obj_first;
  assign sums_first_agrees = !open_q[sums_tag] || first_q[sums_tag] == sums_first;
  assign miss_first_agrees = first_q[miss_tag] == miss_first;

  a_jet_once :
  assert property (@(posedge clk) disable iff (!rst_n) jet_valid |-> jet_fresh)
  else $error("jets of tag %0d came twice", $sampled(jet_tag));

  a_obj_once :
  assert property (@(posedge clk) disable iff (!rst_n) obj_valid |-> obj_fresh)
  else $error("objects of tag %0d came twice", $sampled(obj_tag));

  a_sums_once :
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid |-> sums_fresh)
  else $error("sums of tag %0d came twice", $sampled(sums_tag));

  a_parts_in :
  assert property (@(posedge clk) disable iff (!rst_n) miss_valid |-> parts_in)
  else
    $error(
        "missing energy of tag %0d came before the other parts were stored", $sampled(miss_tag)
    );

  a_first_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      (jet_valid |-> jet_first_agrees) and (obj_valid |-> obj_first_agrees)
      and (sums_valid |-> sums_first_agrees) and (miss_valid |-> miss_first_agrees))
  else $error("parts of one crossing disagree on the first flag");

  // Check that every stage reads the menu of its crossing's record, from the shadow or the
  // active copy, in every cycle that the record is open
  gl_menu_t jet_read;
  gl_menu_t mass_read;
  gl_menu_t obj_read;
  gl_menu_t sum_read;
  gl_menu_t miss_read;

  assign jet_read  = jet_select[0] ? shadow : active;
  assign mass_read = mass_select ? shadow : active;
  assign obj_read  = obj_select[0] ? shadow : active;
  assign sum_read  = sum_select[0] ? shadow : active;
  assign miss_read = miss_new_menu ? shadow : active;

  a_select_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_select == {GL_CONDS{jet_select[0]}} && mass_select == jet_select[0]
      && obj_select == {GL_CONDS{obj_select[0]}} && sum_select == {GL_CONDS{sum_select[0]}})
  else $error("copies of a stage select disagree");

  a_jet_menu :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_seen_q[jet_stage_tag] |-> jet_read.cond == menu_q[jet_stage_tag].cond
      && mass_read.cosh == menu_q[jet_stage_tag].cosh
      && mass_read.sinh == menu_q[jet_stage_tag].sinh)
  else $error("jet stage of tag %0d reads a menu other than its crossing's", $sampled(jet_stage_tag));

  a_obj_menu :
  assert property (@(posedge clk) disable iff (!rst_n)
      obj_seen_q[obj_stage_tag] |-> obj_read.cond == menu_q[obj_stage_tag].cond)
  else $error("object stage of tag %0d reads a menu other than its crossing's", $sampled(obj_stage_tag));

  a_sum_menu :
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_seen_q[sum_stage_tag] |-> sum_read.cond == menu_q[sum_stage_tag].cond)
  else $error("sum stage of tag %0d reads a menu other than its crossing's", $sampled(sum_stage_tag));

  a_miss_menu :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_valid |-> miss_read.cond == menu_q[miss_tag].cond)
  else $error("missing energy of tag %0d reads a menu other than its crossing's", $sampled(miss_tag));

  // Check the trigger word
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid == $past(miss_valid && rst_n, TRIG_LAG))
  else $error("trigger word not %0d cycle after the missing energy", TRIG_LAG);

  a_expected :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid |-> head_valid)
  else $error("trigger word without a crossing");

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid |-> trig_tag == head.tag)
  else $error("trigger word tag %0d, expected %0d", $sampled(trig_tag), $sampled(head.tag));

  a_passed :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid |-> trig_passed == head.passed)
  else
    $error(
        "tag %0d passed %h, expected %h", $sampled(trig_tag), $sampled(trig_passed),
        $sampled(head.passed)
    );

  a_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      trig_valid |-> (trig_passed & ~head.enabled) == '0)
  else
    $error(
        "tag %0d: a disabled condition passed (%h)", $sampled(trig_tag),
        $sampled(trig_passed) & ~$sampled(head.enabled)
    );

  // Check the prescales
  a_accept_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      trig_valid |-> (trig_accepted & ~trig_passed) == '0)
  else
    $error(
        "tag %0d accepted %h outside the passed %h", $sampled(trig_tag), $sampled(trig_accepted),
        $sampled(trig_passed)
    );

  a_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      trig_valid |-> (trig_accepted & head.blocked) == '0)
  else $error("tag %0d: a condition of prescale 0 accepted", $sampled(trig_tag));

  a_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      trig_valid |-> (trig_accepted & head.single) == (trig_passed & head.single))
  else $error("tag %0d: a pass of prescale 1 not accepted", $sampled(trig_tag));

  a_prescale :
  assert property (@(posedge clk) disable iff (!rst_n)
      trig_valid |-> trig_accepted == head.accepted)
  else
    $error(
        "tag %0d accepted %h, expected %h", $sampled(trig_tag), $sampled(trig_accepted),
        $sampled(head.accepted)
    );

  // Cover each type
  for (genvar type_index = 0; type_index < COND_TYPES; type_index++) begin : g_type
    c_pass :
    cover property (@(posedge clk) disable iff (!rst_n)
        trig_valid && |(trig_passed & head.of_type[type_index]));

    c_fail :
    cover property (@(posedge clk) disable iff (!rst_n)
        trig_valid && |(~trig_passed & head.of_type[type_index]));
  end

  // Cover the prescale edges
  c_blocked_pass :
  cover property (@(posedge clk) disable iff (!rst_n) trig_valid && |(trig_passed & head.blocked));

  c_single_pass :
  cover property (@(posedge clk) disable iff (!rst_n) trig_valid && |(trig_passed & head.single));

  c_count_reached :
  cover property (@(posedge clk) disable iff (!rst_n)
      trig_valid && |(trig_accepted & ~head.single));

  c_pass_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      trig_valid && |(trig_passed & ~trig_accepted & ~head.blocked));

  c_restart_pending :
  cover property (@(posedge clk) disable iff (!rst_n) trig_valid && head.first && |head.pending);

  // Cover the dijet mass
  c_mass_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      trig_valid && |(trig_passed & head.of_type[COND_MASS]));

  c_mass_below :
  cover property (@(posedge clk) disable iff (!rst_n) trig_valid && |head.mass_close);

endmodule

bind ery_gl_decide ery_gl_decide_chk u_decide_chk (
    .clk(clk),
    .rst_n(rst_n),
    .shadow(menu.shadow),
    .active(menu.active),
    .jet_select(jet_select),
    .mass_select(mass_select),
    .jet_stage_tag(jet_in_tag),
    .obj_select(obj_select),
    .obj_stage_tag(obj_in_tag),
    .sum_select(sum_select),
    .sum_stage_tag(sum_in_tag),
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
    .score(sums.score),
    .anomaly_flag(sums.anomaly_flag),
    .miss_valid(sums.miss_valid),
    .miss_tag(sums.miss_tag),
    .miss_first(sums.miss_first),
    .miss_new_menu(sums.miss_new_menu),
    .met(sums.met),
    .met_sat(sums.met_sat),
    .mht(sums.mht),
    .mht_sat(sums.mht_sat),
    .trig_valid(trig.valid),
    .trig_tag(trig.tag),
    .trig_passed(trig.passed),
    .trig_accepted(trig.accepted)
);
