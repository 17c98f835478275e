// Condition unit testbench

module tb_gl_decide;
  import ery_pkg::*;
  import ery_gl_pkg::*;
  import ery_gl_regs_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_CROSSINGS = 8192;
  localparam int START_CYCLE = 40;
  localparam int WRITE_SLOTS = GL_CONDS + 2;

  typedef struct {
    gl_jet_t [GL_JETS-1:0] jets;
    logic [GL_JET_COUNT_W-1:0] jet_count;
    gl_eg_t [GL_EGS-1:0] egs;
    logic [GL_EG_COUNT_W-1:0] eg_count;
    gl_tau_t [GL_TAUS-1:0] taus;
    logic [GL_TAU_COUNT_W-1:0] tau_count;
    gl_lrj_t [GL_LRJS-1:0] lrjs;
    logic [GL_LRJ_COUNT_W-1:0] lrj_count;
    logic [GL_ET_W-1:0] et;
    logic et_sat;
    logic [GL_HT_W-1:0] ht;
    logic ht_sat;
    logic [ANOMALY_SCORE_W-1:0] score;
    logic anomaly_flag;
    logic [GL_MET_W-1:0] met;
    logic met_sat;
    logic [GL_MHT_W-1:0] mht;
    logic mht_sat;
  } crossing_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  string test_name;
  int crossings;
  int jet_lag;
  int obj_lag;
  int sums_lag;
  int miss_lag;
  int gap_min;
  int gap_max;
  int reset_crossing;
  int last_lag;
  int first_lag;

  longint start_cycle[MAX_CROSSINGS];
  bit first[MAX_CROSSINGS];
  bit dropped[MAX_CROSSINGS];
  crossing_t content[MAX_CROSSINGS];
  longint reset_start = -1;
  longint reset_end = -1;
  int words = 0;
  int expected_words = 0;
  int switches = 0;
  int passes = 0;
  int accepts = 0;
  int errors = 0;
  int edges = 0;
  gl_menu_t active_menu = '0;
  int switch_target = -1;
  longint switch_done = -1;

  ery_gl_menu_if menu ();
  ery_gl_list_if lists ();
  ery_gl_sum_if sums ();
  ery_gl_trig_if trig ();

  ery_gl_decide dut (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu.unit),
      .lists(lists.sink),
      .sums (sums.sink),
      .trig (trig.source)
  );

  always #1 clk = !clk;

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // Draw values of random bit length so that small and large values both come up
  function automatic longint spread(input int width);
    longint value;
    int bits;
    bits = $urandom_range(width, 0);
    value = (longint'($urandom) << 32) | longint'($urandom);
    return bits == 0 ? 0 : value & ((longint'(1) << bits) - 1);
  endfunction

  function automatic logic [PRESCALE_W-1:0] draw_prescale();
    int pick;
    pick = $urandom_range(99);
    if (pick < 15) return '0;
    if (pick < 40) return PRESCALE_W'(1);
    if (pick < 90) return PRESCALE_W'($urandom_range(5, 2));
    return PRESCALE_W'(spread(PRESCALE_W));
  endfunction

  function automatic gl_cond_t draw_condition();
    gl_cond_t cond;
    cond = '0;
    cond.cfg.enable = $urandom_range(9) < 8;
    cond.cfg.kind = cond_type_e'($urandom_range(COND_TYPES - 1));
    cond.cfg.count = COND_COUNT_W'($urandom);
    cond.cfg.iso = $urandom_range(3) == 0;
    cond.cfg.hoe = $urandom_range(3) == 0;
    cond.cfg.score = $urandom_range(1);
    if ($urandom_range(1)) begin
      cond.cfg.eta_low  = '0;
      cond.cfg.eta_high = '1;
    end else begin
      cond.cfg.eta_low  = ETA_W'($urandom_range(12));
      cond.cfg.eta_high = ETA_W'($urandom_range(31, 12));
    end
    cond.cfg.min_deta = ETA_W'($urandom_range(3) == 0 ? $urandom_range(31) : $urandom_range(4));
    unique case (cond.cfg.kind)
      COND_EG: cond.thr = GL_THR_W'(spread(EG_ET_W + 1));
      COND_TAU: cond.thr = GL_THR_W'(spread(TAU_ET_W + 1));
      COND_LRJ: cond.thr = GL_THR_W'(spread(LRJ_ET_W + 1));
      COND_ET: cond.thr = GL_THR_W'(spread(GL_THR_W));
      COND_HT: cond.thr = GL_THR_W'(spread(GL_THR_W));
      COND_MET: cond.thr = GL_THR_W'(spread(GL_THR_W));
      COND_MHT: cond.thr = GL_THR_W'(spread(GL_THR_W));
      COND_ANOMALY: cond.thr = GL_THR_W'(spread(ANOMALY_SCORE_W + 1));
      COND_MASS: cond.thr = GL_THR_W'(spread(16));
      default: cond.thr = GL_THR_W'(spread(WSUM_W + 1));
    endcase
    cond.mass = GL_MASS_W'(spread(GL_MASS_W));
    cond.prescale = draw_prescale();
    return cond;
  endfunction

  // Draw cosh and sinh tables
  task automatic draw_tables(output logic [COSH_ROWS-1:0][COSH_W-1:0] cosh_table,
                             output logic [COSH_ROWS-1:0][COSH_W-1:0] sinh_table);
    real pitch;
    pitch = $urandom_range(2) == 0 ? 0.087 : 0.15;
    for (int r = 0; r < COSH_ROWS; r++) begin
      if ($urandom_range(4) == 0) begin
        cosh_table[r] = COSH_W'($urandom);
        sinh_table[r] = COSH_W'($urandom);
      end else begin
        real eta;
        eta = (real'(r) - 15.5) * pitch;
        cosh_table[r] = COSH_W'(longint'($floor(4096.0 * $cosh(eta) + 0.5)));
        sinh_table[r] = COSH_W'(longint'($floor(4096.0 * $sinh(eta) + 0.5)));
      end
    end
  endtask

  function automatic crossing_t draw_crossing();
    crossing_t value;
    value.jet_count = GL_JET_COUNT_W'($urandom_range(3) == 0 ? $urandom_range(GL_JETS) :
                                       $urandom_range(GL_JETS, MASS_JETS));
    for (int j = 0; j < GL_JETS; j++) begin
      value.jets[j].et  = WSUM_W'(spread(WSUM_W));
      value.jets[j].eta = ETA_W'($urandom);
      value.jets[j].phi = GL_PHI_W'($urandom_range(95));
      value.jets[j].sat = $urandom_range(19) == 0;
    end
    value.eg_count = GL_EG_COUNT_W'($urandom_range(GL_EGS));
    for (int e = 0; e < GL_EGS; e++) begin
      value.egs[e] = gl_eg_t'({$urandom, $urandom});
      value.egs[e].et = EG_ET_W'(spread(EG_ET_W));
      value.egs[e].phi = GL_PHI_W'($urandom_range(95));
    end
    value.tau_count = GL_TAU_COUNT_W'($urandom_range(GL_TAUS));
    for (int t = 0; t < GL_TAUS; t++) begin
      value.taus[t] = gl_tau_t'({$urandom, $urandom});
      value.taus[t].et = TAU_ET_W'(spread(TAU_ET_W));
      value.taus[t].phi = GL_PHI_W'($urandom_range(95));
    end
    value.lrj_count = GL_LRJ_COUNT_W'($urandom_range(GL_LRJS));
    for (int l = 0; l < GL_LRJS; l++) begin
      value.lrjs[l] = gl_lrj_t'({$urandom, $urandom});
      value.lrjs[l].et = LRJ_ET_W'(spread(LRJ_ET_W));
      value.lrjs[l].phi = GL_PHI_W'($urandom_range(95));
    end
    value.et = GL_ET_W'(spread(GL_ET_W));
    value.et_sat = $urandom_range(19) == 0;
    value.ht = GL_HT_W'(spread(GL_HT_W));
    value.ht_sat = $urandom_range(19) == 0;
    value.score = ANOMALY_SCORE_W'(spread(ANOMALY_SCORE_W));
    value.anomaly_flag = $urandom_range(1);
    value.met = GL_MET_W'(spread(GL_MET_W));
    value.met_sat = $urandom_range(19) == 0;
    value.mht = GL_MHT_W'(spread(GL_MHT_W));
    value.mht_sat = $urandom_range(19) == 0;
    return value;
  endfunction

  // Compute DM of two jets
  function automatic longint pair_dm(input gl_menu_t tables, input gl_jet_t jet_a,
                                     input gl_jet_t jet_b);
    longint ch;
    longint cosd;
    longint dm;
    real angle;
    int d;
    ch = longint'(tables.cosh[jet_a.eta]) * longint'(tables.cosh[jet_b.eta])
       - longint'(signed'(tables.sinh[jet_a.eta])) * longint'(signed'(tables.sinh[jet_b.eta]));
    d = int'(jet_a.phi) - int'(jet_b.phi);
    d = d < 0 ? -d : d;
    d = d > 48 ? 96 - d : d;
    angle = 16384.0 * $cos(2.0 * 3.14159265358979323846 * real'(d) / 96.0);
    cosd = angle < 0.0 ? -longint'($floor(-angle + 0.5)) : longint'($floor(angle + 0.5));
    dm = (ch - cosd * 1024 + 2048) >>> 12;
    return dm < 0 ? 0 : dm > 1048575 ? 1048575 : dm;
  endfunction

  // Place jets 0 and 1 just above or just below a mass threshold
  task automatic place_pair(input gl_menu_t tables, inout crossing_t value);
    for (int k = 0; k < GL_CONDS; k++) begin
      gl_cond_t cond;
      cond = tables.cond[(k + int'($urandom_range(GL_CONDS - 1))) % GL_CONDS];
      if (!cond.cfg.enable || cond.cfg.kind != COND_MASS || cond.cfg.min_deta > ETA_W'(20)) begin
        continue;
      end
      for (int attempt = 0; attempt < 8; attempt++) begin
        gl_jet_t jet_a;
        gl_jet_t jet_b;
        longint dm;
        longint target;
        longint et_a;
        longint et_b;
        jet_a = '0;
        jet_b = '0;
        jet_a.eta = ETA_W'($urandom_range(31 - int'(cond.cfg.min_deta)));
        jet_b.eta = ETA_W'(int'(jet_a.eta) + int'(cond.cfg.min_deta)
                         + $urandom_range(31 - int'(jet_a.eta) - int'(cond.cfg.min_deta)));
        jet_a.phi = GL_PHI_W'($urandom_range(95));
        jet_b.phi = GL_PHI_W'($urandom_range(95));
        dm = pair_dm(tables, jet_a, jet_b);
        et_a = longint'($urandom_range((1 << WSUM_W) - 1, 1 << (WSUM_W - 4)));
        if (dm == 0 || et_a < longint'(cond.thr)) begin
          continue;
        end
        target = longint'(cond.mass) <<< GL_MASS_SHIFT;
        et_b = (target + et_a * dm - 1) / (et_a * dm) - longint'($urandom_range(1));
        if (et_b < longint'(cond.thr) || et_b >= (longint'(1) << WSUM_W)) begin
          continue;
        end
        jet_a.et = WSUM_W'(et_a);
        jet_b.et = WSUM_W'(et_b);
        value.jets[0] = jet_a;
        value.jets[1] = jet_b;
        for (int j = 2; j < GL_JETS; j++) begin
          value.jets[j].et = '0;
        end
        if (value.jet_count < GL_JET_COUNT_W'(2)) begin
          value.jet_count = GL_JET_COUNT_W'(2);
        end
        edges++;
        return;
      end
    end
  endtask

  // Schedule the crossings
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 400;
    if (!$value$plusargs("jet_lag=%d", jet_lag)) jet_lag = 12;
    if (!$value$plusargs("obj_lag=%d", obj_lag)) obj_lag = 16;
    if (!$value$plusargs("sums_lag=%d", sums_lag)) sums_lag = 14;
    if (!$value$plusargs("miss_lag=%d", miss_lag)) miss_lag = 34;
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = 10;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 16;
    if (!$value$plusargs("reset_crossing=%d", reset_crossing)) reset_crossing = -1;
    if (crossings > MAX_CROSSINGS) crossings = MAX_CROSSINGS;
    first_lag = jet_lag < obj_lag ? jet_lag : obj_lag;
    first_lag = sums_lag < first_lag ? sums_lag : first_lag;
    last_lag = miss_lag + 1;
    $display("tb_gl_decide: test %s, %0d crossings, parts at E + %0d, %0d, %0d and %0d", test_name,
             crossings, jet_lag, obj_lag, sums_lag, miss_lag);
    start_cycle[0] = START_CYCLE;
    for (int n = 0; n < crossings; n++) begin
      if (n > 0) begin
        start_cycle[n] = start_cycle[n-1] + $urandom_range(gap_max, gap_min);
      end
      first[n] = 1'b0;
      dropped[n] = 1'b0;
      content[n] = draw_crossing();
    end
    if (reset_crossing >= 0 && reset_crossing < crossings) begin
      reset_start = start_cycle[reset_crossing] + first_lag + 3;
      reset_end = reset_start + 4;
      for (int n = 0; n < crossings; n++) begin
        if (start_cycle[n] + last_lag >= reset_start && start_cycle[n] <= reset_end) begin
          dropped[n] = 1'b1;
        end
      end
    end
  end

  // Drive reset
  always @(posedge clk) begin
    rst_n <= cycle >= 4 && !(cycle >= reset_start && cycle < reset_end);
  end

  // End each switch once the first crossing's trigger word is out, and load the active menu then
  initial begin
    menu.load = 1'b0;
    menu.active = '0;
    for (int r = 0; r < COSH_ROWS; r++) begin
      menu.active.cosh[r] = GL_COSH_RESET;
    end
  end

  always @(posedge clk) begin
    menu.load <= cycle + 1 == switch_done;
    if (!rst_n) begin
      menu.active <= '0;
      for (int r = 0; r < COSH_ROWS; r++) begin
        menu.active.cosh[r] <= GL_COSH_RESET;
      end
    end else if (menu.load) begin
      menu.active <= menu.shadow;
    end
  end

  // Write each new menu a condition at a time, then mark the first crossing after the arm. The
  // shadow menu is held from the arm until the first crossing's trigger word is out.
  initial begin
    gl_menu_t next;
    longint free_from;
    menu.shadow = '0;
    for (int r = 0; r < COSH_ROWS; r++) begin
      menu.shadow.cosh[r] = GL_COSH_RESET;
    end
    free_from = START_CYCLE / 2;
    forever begin
      int target;
      while (cycle < free_from + $urandom_range(20)) @(posedge clk);
      if (reset_end >= 0 && cycle >= reset_start && cycle < reset_end + 2) begin
        @(posedge clk);
        continue;
      end
      next = menu.shadow;
      draw_tables(next.cosh, next.sinh);
      for (int k = 0; k < GL_CONDS; k++) begin
        next.cond[k] = draw_condition();
      end
      for (int slot = 0; slot < WRITE_SLOTS; slot++) begin
        @(posedge clk);
        if (slot < GL_CONDS) begin
          menu.shadow.cond[slot] <= next.cond[slot];
        end else if (slot == GL_CONDS) begin
          menu.shadow.cosh <= next.cosh;
        end else begin
          menu.shadow.sinh <= next.sinh;
        end
      end
      @(posedge clk);

      // Mark a first crossing
      target = -1;
      for (int n = 0; n < crossings; n++) begin
        if (start_cycle[n] - FRAME_DELAY_MIN > cycle && !dropped[n]) begin
          target = n + $urandom_range(2);
          break;
        end
      end
      if (target < 0 || target >= crossings) begin
        break;
      end
      first[target] = 1'b1;
      switches++;
      switch_target = target;
      switch_done = start_cycle[target] + last_lag;
      free_from = switch_done + 1;
    end
  end

  // Drive the four parts
  always @(posedge clk) begin
    lists.jet_valid <= 1'b0;
    lists.obj_valid <= 1'b0;
    sums.sums_valid <= 1'b0;
    sums.miss_valid <= 1'b0;
    for (int n = 0; n < crossings; n++) begin
      automatic logic [GL_TAG_W-1:0] tag = GL_TAG_W'(n % GL_TAGS);
      automatic logic new_menu = switch_target >= 0 && n >= switch_target
                              && cycle + 1 <= switch_done;
      if (dropped[n]) begin
        continue;
      end
      if (cycle + 1 == start_cycle[n] + jet_lag) begin
        if (first[n]) begin
          active_menu = menu.shadow;
        end
        if (test_name == "mass_edge") begin
          place_pair(active_menu, content[n]);
        end
        lists.jet_valid <= 1'b1;
        lists.jet_tag   <= tag;
        lists.jet_first <= first[n];
        lists.jet_new_menu <= new_menu;
        lists.jets      <= content[n].jets;
        lists.jet_count <= content[n].jet_count;
      end
      if (cycle + 1 == start_cycle[n] + obj_lag) begin
        lists.obj_valid <= 1'b1;
        lists.obj_tag   <= tag;
        lists.obj_first <= first[n];
        lists.obj_new_menu <= new_menu;
        lists.egs       <= content[n].egs;
        lists.eg_count  <= content[n].eg_count;
        lists.taus      <= content[n].taus;
        lists.tau_count <= content[n].tau_count;
        lists.lrjs      <= content[n].lrjs;
        lists.lrj_count <= content[n].lrj_count;
      end
      if (cycle + 1 == start_cycle[n] + sums_lag) begin
        sums.sums_valid   <= 1'b1;
        sums.sums_tag     <= tag;
        sums.sums_first   <= first[n];
        sums.sums_new_menu <= new_menu;
        sums.et           <= content[n].et;
        sums.et_sat       <= content[n].et_sat;
        sums.ht           <= content[n].ht;
        sums.ht_sat       <= content[n].ht_sat;
        sums.score        <= content[n].score;
        sums.anomaly_flag <= content[n].anomaly_flag;
      end
      if (cycle + 1 == start_cycle[n] + miss_lag) begin
        sums.miss_valid <= 1'b1;
        sums.miss_tag   <= tag;
        sums.miss_first <= first[n];
        sums.miss_new_menu <= new_menu;
        sums.met        <= content[n].met;
        sums.met_sat    <= content[n].met_sat;
        sums.mht        <= content[n].mht;
        sums.mht_sat    <= content[n].mht_sat;
        expected_words++;
      end
    end
  end

  // Count trigger words
  always @(posedge clk) begin
    if (rst_n && trig.valid) begin
      words++;
      passes += $countones(trig.passed);
      accepts += $countones(trig.accepted);
      if (words % 100 == 0) begin
        $display("tb_gl_decide: %0d trigger words, %0d switches so far", words, switches);
      end
    end
  end

  // Finish after the last crossing
  initial begin
    wait (crossings > 0);
    while (cycle < start_cycle[crossings-1] + last_lag + 10) @(posedge clk);
    if (words != expected_words) begin
      $error("%0d trigger words, expected %0d", words, expected_words);
      errors++;
    end
    if (passes == 0 || accepts == 0) begin
      $error("no condition passed or none was accepted");
      errors++;
    end
    if (test_name == "mass_edge" && edges == 0) begin
      $error("no jet pair was placed on a mass threshold");
      errors++;
    end
    $display("tb_gl_decide: %0d trigger words, %0d switches, %0d passes, %0d accepts", words,
             switches, passes, accepts);
    if (test_name == "mass_edge") begin
      $display("tb_gl_decide: %0d jet pairs placed on a mass threshold", edges);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
