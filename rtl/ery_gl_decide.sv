// Trigger conditions and prescales

module ery_gl_decide
  import ery_pkg::*;
  import ery_gl_pkg::*;
  import ery_gl_regs_pkg::*;
#(
    // The prescale proof narrows the counters; every build keeps PRESCALE_W
    parameter int PRESCALER_W = PRESCALE_W
) (
    input logic clk,
    input logic rst_n,
    ery_gl_menu_if.unit menu,
    ery_gl_list_if.sink lists,
    ery_gl_sum_if.sink sums,
    ery_gl_trig_if.source trig
);

  localparam int PAIRS = MASS_JETS * (MASS_JETS - 1) / 2;
  localparam int MASS_Q_W = 2 * WSUM_W + DM_W - GL_MASS_SHIFT;
  localparam int OBJECTS = GL_EGS;
  localparam int HITS_W = $clog2(GL_JETS + 1);

  typedef logic [GL_CONDS-1:0] cond_bits_t;

  typedef struct packed {
    cond_type_e              kind;
    logic [GL_THR_W-1:0]     thr;
    logic [ETA_W-1:0]        eta_low;
    logic [ETA_W-1:0]        eta_high;
    logic [COND_COUNT_W-1:0] count;
    logic [ETA_W-1:0]        min_deta;
    logic [GL_MASS_W-1:0]    mass;
  } jet_cond_t;

  typedef struct packed {
    cond_type_e              kind;
    logic [GL_THR_W-1:0]     thr;
    logic [ETA_W-1:0]        eta_low;
    logic [ETA_W-1:0]        eta_high;
    logic [COND_COUNT_W-1:0] count;
    logic                    iso;
    logic                    hoe;
  } obj_cond_t;

  typedef struct packed {
    cond_type_e          kind;
    logic [GL_THR_W-1:0] thr;
    logic                score;
  } sum_cond_t;

  typedef struct packed {
    logic                   enable;
    cond_type_e             kind;
    logic [GL_THR_W-1:0]    thr;
    logic [PRESCALER_W-1:0] prescale;
  } miss_cond_t;

  function automatic logic in_window(input logic [ETA_W-1:0] eta, input logic [ETA_W-1:0] low,
                                     input logic [ETA_W-1:0] high);
    return eta >= low && eta <= high;
  endfunction

  function automatic logic enough_hits(input logic [GL_JETS-1:0] hits,
                                       input logic [COND_COUNT_W-1:0] count);
    logic [HITS_W-1:0] total;
    total = '0;
    for (int j = 0; j < GL_JETS; j++) begin
      total += HITS_W'(hits[j]);
    end
    return total > HITS_W'(count);
  endfunction

  // Each stage reads the shadow menu for a crossing marked new and the active menu otherwise.
  // A later stage can still be working on the last crossing of the old menu while an earlier one
  // already runs the new menu. Crossings come at least ten cycles apart, so a stage's select
  // holds for every read of its crossing.

  // Pick the fields each stage reads
  // verilator lint_off UNUSEDSIGNAL
  // A stage reads only some fields of a condition
  function automatic jet_cond_t jet_fields(input gl_cond_t cond);
    return '{
        kind: cond.cfg.kind,
        thr: cond.thr,
        eta_low: cond.cfg.eta_low,
        eta_high: cond.cfg.eta_high,
        count: cond.cfg.count,
        min_deta: cond.cfg.min_deta,
        mass: cond.mass
    };
  endfunction

  function automatic obj_cond_t obj_fields(input gl_cond_t cond);
    return '{
        kind: cond.cfg.kind,
        thr: cond.thr,
        eta_low: cond.cfg.eta_low,
        eta_high: cond.cfg.eta_high,
        count: cond.cfg.count,
        iso: cond.cfg.iso,
        hoe: cond.cfg.hoe
    };
  endfunction

  function automatic sum_cond_t sum_fields(input gl_cond_t cond);
    return '{kind: cond.cfg.kind, thr: cond.thr, score: cond.cfg.score};
  endfunction

  function automatic miss_cond_t miss_fields(input gl_cond_t cond);
    return '{
        enable: cond.cfg.enable,
        kind: cond.cfg.kind,
        thr: cond.thr,
        prescale: PRESCALER_W'(cond.prescale)
    };
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Hold a stage select, cleared when the active menu loads
  function automatic logic next_select(input logic current, input logic arrive,
                                       input logic new_menu, input logic load);
    return (arrive ? new_menu : current) && !load;
  endfunction

  // Take the jets and their menu
  logic jet_in_valid;
  logic [GL_TAG_W-1:0] jet_in_tag;
  gl_jet_t [GL_JETS-1:0] jet_in;
  logic [GL_JET_COUNT_W-1:0] jet_in_count;
  logic [GL_CONDS-1:0] jet_select;
  jet_cond_t [GL_CONDS-1:0] jet_menu;
  logic mass_select;
  logic [COSH_ROWS-1:0][COSH_W-1:0] jet_cosh;
  logic [COSH_ROWS-1:0][COSH_W-1:0] jet_sinh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jet_in_valid <= 1'b0;
    end else begin
      jet_in_valid <= lists.jet_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lists.jet_valid) begin
      jet_in_tag   <= lists.jet_tag;
      jet_in       <= lists.jets;
      jet_in_count <= lists.jet_count;
    end
  end

  // Select per condition to keep the fan-out of each select flop small
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jet_select  <= '0;
      mass_select <= 1'b0;
    end else begin
      for (int k = 0; k < GL_CONDS; k++) begin
        jet_select[k] <= next_select(jet_select[k], lists.jet_valid, lists.jet_new_menu,
                                     menu.load);
      end
      mass_select <= next_select(mass_select, lists.jet_valid, lists.jet_new_menu, menu.load);
    end
  end

  always_comb begin
    for (int k = 0; k < GL_CONDS; k++) begin
      jet_menu[k] = jet_select[k] ? jet_fields(menu.shadow.cond[k])
                                  : jet_fields(menu.active.cond[k]);
    end
  end

  assign jet_cosh = mass_select ? menu.shadow.cosh : menu.active.cosh;
  assign jet_sinh = mass_select ? menu.shadow.sinh : menu.active.sinh;

  // Mark the passing jets
  logic jet_hit_valid;
  logic [GL_TAG_W-1:0] jet_hit_tag;
  logic [GL_CONDS-1:0][GL_JETS-1:0] jet_hits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jet_hit_valid <= 1'b0;
    end else begin
      jet_hit_valid <= jet_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    jet_hit_tag <= jet_in_tag;
    for (int k = 0; k < GL_CONDS; k++) begin
      for (int j = 0; j < GL_JETS; j++) begin
        jet_hits[k][j] <= GL_JET_COUNT_W'(j) < jet_in_count
                        && GL_THR_W'(jet_in[j].et) >= jet_menu[k].thr
                        && in_window(jet_in[j].eta, jet_menu[k].eta_low, jet_menu[k].eta_high);
      end
    end
  end

  // Count jets, keep by tag
  cond_bits_t jet_store[GL_TAGS];

  always_ff @(posedge clk) begin
    if (jet_hit_valid) begin
      for (int k = 0; k < GL_CONDS; k++) begin
        jet_store[jet_hit_tag][k] <= jet_menu[k].kind == COND_JET
                                   && enough_hits(jet_hits[k], jet_menu[k].count);
      end
    end
  end

  // Pair the leading jets
  logic mass_valid;
  logic [GL_TAG_W-1:0] mass_tag;
  logic [PAIRS-1:0] pair_valid;
  logic [PAIRS-1:0][ETA_W-1:0] pair_deta;
  logic [PAIRS-1:0][WSUM_W-1:0] pair_et;
  logic [PAIRS-1:0][MASS_Q_W-1:0] pair_mass;

  ery_gl_mass #(
      .TAG_W(GL_TAG_W),
      .PAIRS(PAIRS),
      .MASS_Q_W(MASS_Q_W)
  ) u_mass (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (jet_in_valid),
      .in_tag    (jet_in_tag),
      .jets      (jet_in[MASS_JETS-1:0]),
      .jet_count (jet_in_count),
      .cosh      (jet_cosh),
      .sinh      (jet_sinh),
      .out_valid (mass_valid),
      .out_tag   (mass_tag),
      .pair_valid(pair_valid),
      .pair_deta (pair_deta),
      .pair_et   (pair_et),
      .pair_mass (pair_mass)
  );

  // Judge pairs, keep by tag
  cond_bits_t mass_store[GL_TAGS];

  always_ff @(posedge clk) begin
    if (mass_valid) begin
      for (int k = 0; k < GL_CONDS; k++) begin
        logic found;
        found = 1'b0;
        for (int p = 0; p < PAIRS; p++) begin
          found |= pair_valid[p] && GL_THR_W'(pair_et[p]) >= jet_menu[k].thr
                && pair_deta[p] >= jet_menu[k].min_deta
                && pair_mass[p] >= MASS_Q_W'(jet_menu[k].mass);
        end
        mass_store[mass_tag][k] <= jet_menu[k].kind == COND_MASS && found;
      end
    end
  end

  // Take the objects and their menu
  logic obj_in_valid;
  logic [GL_TAG_W-1:0] obj_in_tag;
  gl_eg_t [GL_EGS-1:0] eg_in;
  logic [GL_EG_COUNT_W-1:0] eg_in_count;
  gl_tau_t [GL_TAUS-1:0] tau_in;
  logic [GL_TAU_COUNT_W-1:0] tau_in_count;
  gl_lrj_t [GL_LRJS-1:0] lrj_in;
  logic [GL_LRJ_COUNT_W-1:0] lrj_in_count;
  logic [GL_CONDS-1:0] obj_select;
  obj_cond_t [GL_CONDS-1:0] obj_menu;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      obj_in_valid <= 1'b0;
    end else begin
      obj_in_valid <= lists.obj_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lists.obj_valid) begin
      obj_in_tag   <= lists.obj_tag;
      eg_in        <= lists.egs;
      eg_in_count  <= lists.eg_count;
      tau_in       <= lists.taus;
      tau_in_count <= lists.tau_count;
      lrj_in       <= lists.lrjs;
      lrj_in_count <= lists.lrj_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      obj_select <= '0;
    end else begin
      for (int k = 0; k < GL_CONDS; k++) begin
        obj_select[k] <= next_select(obj_select[k], lists.obj_valid, lists.obj_new_menu,
                                     menu.load);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < GL_CONDS; k++) begin
      obj_menu[k] = obj_select[k] ? obj_fields(menu.shadow.cond[k])
                                  : obj_fields(menu.active.cond[k]);
    end
  end

  // Mark the passing objects
  logic obj_hit_valid;
  logic [GL_TAG_W-1:0] obj_hit_tag;
  logic [GL_CONDS-1:0][OBJECTS-1:0] obj_hits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      obj_hit_valid <= 1'b0;
    end else begin
      obj_hit_valid <= obj_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    obj_hit_tag <= obj_in_tag;
    for (int k = 0; k < GL_CONDS; k++) begin
      logic [OBJECTS-1:0] hits;
      hits = '0;
      unique case (obj_menu[k].kind)
        COND_EG: begin
          for (int e = 0; e < GL_EGS; e++) begin
            hits[e] = GL_EG_COUNT_W'(e) < eg_in_count && GL_THR_W'(eg_in[e].et) >= obj_menu[k].thr
                   && in_window(eg_in[e].eta, obj_menu[k].eta_low, obj_menu[k].eta_high)
                   && (eg_in[e].iso || !obj_menu[k].iso) && (eg_in[e].hoe || !obj_menu[k].hoe);
          end
        end
        COND_TAU: begin
          for (int t = 0; t < GL_TAUS; t++) begin
            hits[t] = GL_TAU_COUNT_W'(t) < tau_in_count && GL_THR_W'(tau_in[t].et) >= obj_menu[k].thr
                   && in_window(tau_in[t].eta, obj_menu[k].eta_low, obj_menu[k].eta_high)
                   && (tau_in[t].iso || !obj_menu[k].iso);
          end
        end
        COND_LRJ: begin
          for (int l = 0; l < GL_LRJS; l++) begin
            hits[l] = GL_LRJ_COUNT_W'(l) < lrj_in_count && GL_THR_W'(lrj_in[l].et) >= obj_menu[k].thr
                   && in_window(lrj_in[l].eta, obj_menu[k].eta_low, obj_menu[k].eta_high);
          end
        end
        default: hits = '0;
      endcase
      obj_hits[k] <= hits;
    end
  end

  // Count objects, keep by tag
  cond_bits_t obj_store[GL_TAGS];

  always_ff @(posedge clk) begin
    if (obj_hit_valid) begin
      for (int k = 0; k < GL_CONDS; k++) begin
        obj_store[obj_hit_tag][k] <= enough_hits(GL_JETS'(obj_hits[k]), obj_menu[k].count);
      end
    end
  end

  // Take the sums and their menu
  logic sum_in_valid;
  logic [GL_TAG_W-1:0] sum_in_tag;
  logic [GL_ET_W-1:0] et_in;
  logic et_in_sat;
  logic [GL_HT_W-1:0] ht_in;
  logic ht_in_sat;
  logic [ANOMALY_SCORE_W-1:0] score_in;
  logic anomaly_in;
  logic [GL_CONDS-1:0] sum_select;
  sum_cond_t [GL_CONDS-1:0] sum_menu;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_in_valid <= 1'b0;
    end else begin
      sum_in_valid <= sums.sums_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sums.sums_valid) begin
      sum_in_tag <= sums.sums_tag;
      et_in      <= sums.et;
      et_in_sat  <= sums.et_sat;
      ht_in      <= sums.ht;
      ht_in_sat  <= sums.ht_sat;
      score_in   <= sums.score;
      anomaly_in <= sums.anomaly_flag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_select <= '0;
    end else begin
      for (int k = 0; k < GL_CONDS; k++) begin
        sum_select[k] <= next_select(sum_select[k], sums.sums_valid, sums.sums_new_menu,
                                     menu.load);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < GL_CONDS; k++) begin
      sum_menu[k] = sum_select[k] ? sum_fields(menu.shadow.cond[k])
                                  : sum_fields(menu.active.cond[k]);
    end
  end

  // Judge sums, keep by tag
  cond_bits_t sum_store[GL_TAGS];

  always_ff @(posedge clk) begin
    if (sum_in_valid) begin
      for (int k = 0; k < GL_CONDS; k++) begin
        sum_cond_t cond;
        logic pass;
        cond = sum_menu[k];
        unique case (cond.kind)
          COND_ET: pass = et_in_sat || GL_THR_W'(et_in) >= cond.thr;
          COND_HT: pass = ht_in_sat || ht_in >= GL_HT_W'(cond.thr);
          COND_ANOMALY: pass = cond.score ? GL_THR_W'(score_in) >= cond.thr : anomaly_in;
          default: pass = 1'b0;
        endcase
        sum_store[sum_in_tag][k] <= pass;
      end
    end
  end

  // Read the menu of the missing energy parts in the cycle they arrive
  miss_cond_t [GL_CONDS-1:0] miss_now;

  always_comb begin
    for (int k = 0; k < GL_CONDS; k++) begin
      miss_now[k] = sums.miss_new_menu ? miss_fields(menu.shadow.cond[k])
                                       : miss_fields(menu.active.cond[k]);
    end
  end

  // Read the parts kept for the crossing, selecting by tag so that no index runs past the stores
  cond_bits_t kept;

  always_comb begin
    kept = '0;
    for (int tag = 0; tag < GL_TAGS; tag++) begin
      kept |= sums.miss_tag == GL_TAG_W'(tag)
          ? jet_store[tag] | mass_store[tag] | obj_store[tag] | sum_store[tag] : '0;
    end
  end

  // Combine the parts
  cond_bits_t pass_now;

  always_comb begin
    for (int k = 0; k < GL_CONDS; k++) begin
      logic miss_pass;
      unique case (miss_now[k].kind)
        COND_MET: miss_pass = sums.met_sat || GL_THR_W'(sums.met) >= miss_now[k].thr;
        COND_MHT: miss_pass = sums.mht_sat || GL_THR_W'(sums.mht) >= miss_now[k].thr;
        default: miss_pass = 1'b0;
      endcase
      pass_now[k] = miss_now[k].enable && (miss_pass || kept[k]);
    end
  end

  // Prescale from zero at a first crossing
  logic [GL_CONDS-1:0][PRESCALER_W-1:0] prescale_count;
  cond_bits_t accept_now;

  always_comb begin
    for (int k = 0; k < GL_CONDS; k++) begin
      logic [PRESCALER_W-1:0] count;
      count = sums.miss_first ? '0 : prescale_count[k];
      accept_now[k] = pass_now[k] && miss_now[k].prescale != '0
                   && count + 1'b1 == miss_now[k].prescale;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale_count <= '0;
    end else if (sums.miss_valid) begin
      for (int k = 0; k < GL_CONDS; k++) begin
        logic [PRESCALER_W-1:0] count;
        count = sums.miss_first ? '0 : prescale_count[k];
        if (accept_now[k]) begin
          prescale_count[k] <= '0;
        end else if (pass_now[k] && miss_now[k].prescale != '0) begin
          prescale_count[k] <= count + 1'b1;
        end else begin
          prescale_count[k] <= count;
        end
      end
    end
  end

  // Register the trigger word
  logic trig_valid;
  logic [GL_TAG_W-1:0] trig_tag;
  cond_bits_t trig_passed;
  cond_bits_t trig_accepted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trig_valid <= 1'b0;
    end else begin
      trig_valid <= sums.miss_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sums.miss_valid) begin
      trig_tag      <= sums.miss_tag;
      trig_passed   <= pass_now;
      trig_accepted <= accept_now;
    end
  end

  assign trig.valid    = trig_valid;
  assign trig.tag      = trig_tag;
  assign trig.passed   = trig_passed;
  assign trig.accepted = trig_accepted;

endmodule
