// Readout unit testbench

module tb_readout;
  import ery_pkg::*;
  import ery_regs_pkg::*;

  localparam int OBJ_PHASE = 8;
  localparam int OBJ_DELAY_XINGS = 9;
  localparam int RAW_PHASE = 2;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int LRJ_LIST_DEPTH = LRJET_DEPTH + LRMERGE_DEPTH;
  localparam int MAX_TABLE_WAIT = 24;
  localparam int MAX_SPY_WAIT = 4;
  localparam int SUMS_LEAD_MAX = 3;
  localparam logic [31:0] VERSION_SPEC = 32'h0002_0400;
  localparam int MAX_WEIGHT_WAIT = 24;
  localparam logic [15:0] REG_SPY_TIMING_BASE = 16'h2600;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [INSTANCE_W-1:0] instance_id = 3'd5;

  ery_ctrl_if ctrl ();
  ery_menu_if menu ();
  ery_ram_access_if #(
      .ROW_INDEX_W (ETA_W),
      .WORD_INDEX_W(DETA_WORD_W)
  ) table_access ();
  ery_ram_access_if #(
      .ROW_INDEX_W (GROUP_W),
      .WORD_INDEX_W(ANOMALY_WORD_W)
  ) weight_access ();
  ery_score_if score ();
  ery_raw_if raw ();
  ery_olr_if objects ();
  ery_lrjet_if lrjets ();
  ery_sums_if sums ();
  ery_sorted_if #(
      .K(TAU_SORT_K),
      .ITEM_W(TAU_W)
  ) taus ();

  logic trig_valid;
  logic trig_sof;
  logic [TRIG_W-1:0] trig_data;
  logic l1a = 1'b0;
  logic busy;
  logic m_axis_tvalid;
  logic m_axis_tready = 1'b1;
  logic [AXIS_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_STRB_W-1:0] pstrb = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  ery_readout u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .ctrl(ctrl.regs),
      .menu(menu.regs),
      .table_access(table_access.regs),
      .weight_access(weight_access.regs),
      .raw(raw.dst),
      .objects(objects.dst),
      .taus(taus.dst),
      .lrjets(lrjets.dst),
      .sums(sums.dst),
      .score(score.dst),
      .trig_valid(trig_valid),
      .trig_sof(trig_sof),
      .trig_data(trig_data),
      .l1a(l1a),
      .busy(busy),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  always #1 clk = !clk;

  tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk(clk));

  // Run state
  string test_name;
  int errors = 0;
  longint cycle = 0;
  int check_count = 0;

  task automatic fail(input string text);
    errors++;
    $error("%0t: %s", $time, text);
  endtask

  task automatic expect_equal(input string what, input logic [127:0] got, input logic [127:0] want);
    check_count++;
    if (got !== want) begin
      fail($sformatf("%s: got %0h, expected %0h", what, got, want));
    end
  endtask

  // Count the cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ------------------------------------------------------------------
  // Crossing source
  // ------------------------------------------------------------------
  int phase = 0;
  int xing = 0;
  logic running = 1'b0;
  logic [SEQ_W-1:0] seq_reg = '1;
  logic [SEQ_W-1:0] seq_shift = '0;

  assign ctrl.phase_locked = running;
  assign ctrl.bcid_locked = running;
  assign ctrl.link_locked = '1;
  // Mark the start one cycle late with the new sequence number, as the link receiver does. A
  // shift of the sequence number stands for the restart of a resync, with frames still to come.
  assign ctrl.xing_start = running && phase == 1;
  assign ctrl.xing_seq = seq_reg + seq_shift;
  assign ctrl.xing_bcid = BCID_W'(xing < 0 ? 0 : xing % ORBIT_LENGTH_RESET);

  always @(posedge clk) begin
    if (running) begin
      if (phase == 0) begin
        seq_reg <= seq_reg + 1'b1;
      end
      if (phase == XING_CYCLES - 1) begin
        xing <= xing + 1;
      end
      phase <= phase == XING_CYCLES - 1 ? 0 : phase + 1;
    end
  end

  // Expected frames, by crossing
  typedef logic [FRAME_BEATS-1:0][TRIG_W-1:0] frame_t;
  frame_t expected_frame[int];

  // Frames written into each latency buffer slot, with the cycle of their beat 0
  typedef struct {
    longint start;
    int xing;
  } slot_frame_t;
  slot_frame_t slot_frames[LATBUF_XINGS][$];

  // Menu as seen by the frame builder model
  logic [15:0] model_menu_id = 16'd0;
  int model_jet_count = OUT_JETS;
  int model_eg_count = OUT_EGS;
  int model_tau_count = OUT_TAUS;
  int model_lrj_count = OUT_LRJETS;
  logic [15:0] shadow_menu_id = 16'd0;
  int shadow_jet_count = OUT_JETS;
  int shadow_eg_count = OUT_EGS;
  int shadow_tau_count = OUT_TAUS;
  int shadow_lrj_count = OUT_LRJETS;
  int switch_xing = -1;
  logic marker_pending = 1'b0;

  // Object generator settings
  int jet_fill = 12;
  int eg_fill = 8;

  function automatic logic [31:0] random_jet(input int slot, input int filled);
    jet_t jet;
    jet = jet_t'($urandom);
    jet.valid = slot < filled;
    if (!jet.valid) begin
      jet = '0;
    end
    return 32'(jet);
  endfunction

  function automatic logic [31:0] random_tau(input int slot, input int filled);
    tau_t tau;
    tau = tau_t'($urandom);
    tau.valid = slot < filled;
    if (!tau.valid) begin
      tau = '0;
    end
    return 32'(tau);
  endfunction

  function automatic logic [31:0] random_lrjet(input int slot, input int filled);
    lrjet_t lrjet;
    lrjet = lrjet_t'($urandom);
    lrjet.valid = slot < filled;
    if (!lrjet.valid) begin
      lrjet = '0;
    end
    return 32'(lrjet);
  endfunction

  function automatic logic [31:0] random_eg(input int slot, input int filled);
    eg_t eg;
    eg = eg_t'($urandom);
    eg.valid = slot < filled;
    if (!eg.valid) begin
      eg = '0;
    end
    return 32'(eg);
  endfunction

  // Build the expected frame from the spec's frame table
  function automatic frame_t model_frame(
      input int frame_xing, input jet_t [OUT_JETS-1:0] jets, input eg_t [OUT_EGS-1:0] egs,
      input sums_t s, input oot_counts_t oot, input logic [NUM_LINKS-1:0] bad,
      input logic switch_bit,
      input logic [15:0] menu_id, input int jet_count, input int eg_count,
      input tau_t [OUT_TAUS-1:0] tau_list, input int tau_count,
      input lrjet_t [OUT_LRJETS-1:0] lrj_list, input int lrj_count,
      input logic [LRM_SIDES-1:0] absent, input anomaly_t anomaly, input logic anomaly_found);
    frame_t frame;
    int jets_sent;
    int egs_sent;
    int taus_sent;
    frame = '0;
    jets_sent = 0;
    egs_sent = 0;
    taus_sent = 0;
    for (int i = 0; i < OUT_JETS; i++) begin
      if (i < jet_count && jets[i].valid) begin
        frame[1+i/4][32*(i%4)+:32] = 32'(jets[i]);
        jets_sent++;
      end else if (i < jet_count) begin
        frame[1+i/4][32*(i%4)+:32] = 32'(jets[i]);
      end
    end
    for (int i = 0; i < OUT_EGS; i++) begin
      if (i < eg_count) begin
        frame[4+i/4][32*(i%4)+:32] = 32'(egs[i]);
        if (egs[i].valid) begin
          egs_sent++;
        end
      end
    end
    for (int i = 0; i < OUT_TAUS; i++) begin
      if (i < tau_count) begin
        frame[7][32*i+:32] = 32'(tau_list[i]);
        if (tau_list[i].valid) begin
          taus_sent++;
        end
      end
    end
    // Beat 8: the large-radius list up to the count, and no count in the header
    for (int i = 0; i < OUT_LRJETS; i++) begin
      if (i < lrj_count) begin
        frame[8][32*i+:32] = 32'(lrj_list[i]);
      end
    end
    frame[0][11:0] = 12'(frame_xing % ORBIT_LENGTH_RESET);
    frame[0][14:12] = instance_id;
    frame[0][31:16] = menu_id;
    frame[0][55:32] = bad;
    frame[0][56] = 1'b1;
    frame[0][57] = switch_bit;
    frame[0][67:64] = 4'(jets_sent);
    frame[0][71:68] = 4'(egs_sent);
    frame[0][79:72] = 8'(frame_xing);
    frame[0][83:80] = 4'(taus_sent);
    // Beat 0: the anomaly flag, or no score found
    frame[0][58] = anomaly_found && anomaly.flag;
    frame[0][59] = !anomaly_found;
    frame[6][22:0] = s.et;
    frame[6][31] = s.et_sat;
    frame[6][61:32] = s.ht;
    frame[6][63] = s.ht_sat;
    frame[6][94:64] = 31'(signed'(s.ex));
    frame[6][95] = s.ex_sat;
    frame[6][126:96] = 31'(signed'(s.ey));
    frame[6][127] = s.ey_sat;
    // Beat 9: flagged, rejected and rejected ET of the core towers
    frame[9][9:0] = oot.flagged;
    frame[9][25:16] = oot.rejected;
    frame[9][54:32] = oot.rejected_et;
    // Beat 9: the sides absent for merging, whatever the large-radius count
    frame[9][96] = absent[SIDE_LOW];
    frame[9][97] = absent[SIDE_HIGH];
    // Beat 9: score, flag and saturated bit, zero without a score
    if (anomaly_found) begin
      frame[9][79:64] = anomaly.score;
      frame[9][80] = anomaly.flag;
      frame[9][81] = anomaly.sat;
    end
    return frame;
  endfunction

  // Drive the tau list of each crossing TAU_LIST_WAIT cycles ahead of the frame builder's take,
  // which is FRAME_WAIT cycles after the objects arrive
  tau_t [OUT_TAUS-1:0] tau_lists[int];

  always @(posedge clk) begin
    int ahead;
    ahead = XING_CYCLES * xing + phase - (OBJ_PHASE - 1) + TAU_LIST_WAIT - FRAME_WAIT;
    taus.sb <= '0;
    if (running && ahead % XING_CYCLES == 0 && ahead / XING_CYCLES - OBJ_DELAY_XINGS >= 0) begin
      int list_xing;
      int fill;
      tau_t [TAU_SORT_K-1:0] list;
      logic [TAU_SORT_K-1:0][KEY_W-1:0] keys;
      sideband_t sb;
      list_xing = ahead / XING_CYCLES - OBJ_DELAY_XINGS;
      fill = $urandom_range(0, TAU_SORT_K);
      for (int i = 0; i < TAU_SORT_K; i++) begin
        list[i] = tau_t'(random_tau(i, fill));
        keys[i] = KEY_W'({$urandom, $urandom});
      end
      sb = '0;
      sb.valid = 1'b1;
      sb.bcid = BCID_W'(list_xing % ORBIT_LENGTH_RESET);
      sb.seq = SEQ_W'(list_xing);
      taus.sb   <= sb;
      taus.key  <= keys;
      taus.item <= list;
      tau_lists[list_xing] = list[OUT_TAUS-1:0];
    end
  end

  // Drive the score of each crossing ANOMALY_WAIT cycles ahead of the frame builder's take. Some
  // crossings can be left without a score, or given one tagged with another crossing.
  anomaly_t scores[int];
  int score_skip_percent = 0;
  int score_stray_percent = 0;
  int score_flag_percent = 30;
  int frames_without_score = 0;
  int stray_scores = 0;

  function automatic anomaly_t random_score();
    anomaly_t result;
    result.score = ANOMALY_SCORE_W'($urandom);
    result.flag  = $urandom_range(0, 99) < score_flag_percent;
    result.sat   = $urandom_range(0, 7) == 0;
    if ($urandom_range(0, 15) == 0) result.score = '1;
    return result;
  endfunction

  always @(posedge clk) begin
    int ahead;
    ahead = XING_CYCLES * xing + phase - (OBJ_PHASE - 1) + ANOMALY_WAIT - FRAME_WAIT;
    score.sb <= '0;
    score.result <= anomaly_t'($urandom);
    if (running && ahead % XING_CYCLES == 0 && ahead / XING_CYCLES - OBJ_DELAY_XINGS >= 0) begin
      int score_xing;
      sideband_t sb;
      anomaly_t result;
      score_xing = ahead / XING_CYCLES - OBJ_DELAY_XINGS;
      result = random_score();
      sb = '0;
      sb.valid = 1'b1;
      sb.bcid = BCID_W'(score_xing % ORBIT_LENGTH_RESET);
      sb.seq = SEQ_W'(score_xing);
      if ($urandom_range(0, 99) < score_stray_percent) begin
        sb.seq = SEQ_W'(score_xing + 2 ** (SEQ_W - 1));
        stray_scores++;
        score.sb <= sb;
        score.result <= result;
      end else if ($urandom_range(0, 99) >= score_skip_percent) begin
        score.sb <= sb;
        score.result <= result;
        scores[score_xing] = result;
      end
    end
  end

  // Drive the large-radius list of each crossing LRJ_LIST_DEPTH cycles after its objects
  typedef struct {
    longint due;
    sideband_t sb;
    lrjet_t [OUT_LRJETS-1:0] list;
    logic [LRM_SIDES-1:0] absent;
  } lrj_send_t;
  lrj_send_t lrj_queue[$];
  int lrj_fill_max = OUT_LRJETS;
  int lrj_lists_sent = 0;
  int lrj_skip_percent = 0;
  logic lrj_skipped[int];
  int lrj_skipped_frames = 0;

  always @(posedge clk) begin
    lrjets.sb <= '0;
    // Fill the absent sides with noise between lists
    lrjets.absent <= LRM_SIDES'($urandom);
    if (lrj_queue.size() != 0 && lrj_queue[0].due == cycle) begin
      lrjets.sb     <= lrj_queue[0].sb;
      lrjets.jets   <= lrj_queue[0].list;
      lrjets.absent <= lrj_queue[0].absent;
      lrj_lists_sent++;
      void'(lrj_queue.pop_front());
    end
  end

  // Absent sides of a list, each side in about one list of four
  function automatic logic [LRM_SIDES-1:0] random_absent();
    logic [LRM_SIDES-1:0] absent;
    for (int side = 0; side < LRM_SIDES; side++) begin
      absent[side] = $urandom_range(0, 3) == 0;
    end
    return absent;
  endfunction

  // Out-of-time counts of a crossing, zero in about one crossing of eight
  function automatic oot_counts_t random_oot();
    oot_counts_t oot;
    oot = '0;
    if ($urandom_range(0, 7) != 0) begin
      oot.rejected = OOT_COUNT_W'($urandom_range(1, NUM_ROWS * CORE_COLS));
      oot.flagged = OOT_COUNT_W'($urandom_range(oot.rejected, NUM_ROWS * CORE_COLS));
      oot.rejected_et = OOT_ET_W'($urandom);
    end
    return oot;
  endfunction

  // Sums of the next crossing, sent up to SUMS_LEAD_MAX cycles ahead of its objects
  sums_t next_sums;
  oot_counts_t next_oot;
  int sums_lead = 0;

  always @(posedge clk) begin
    // Fill the payload with noise while the sums are not valid
    sums.sb   <= '0;
    sums.sums <= sums_t'({$urandom, $urandom, $urandom, $urandom});
    sums.oot  <= oot_counts_t'({$urandom, $urandom});
    if (running && xing - OBJ_DELAY_XINGS >= 0) begin
      if (phase == OBJ_PHASE - 1 - SUMS_LEAD_MAX) begin
        next_sums = sums_t'({$urandom, $urandom, $urandom, $urandom});
        next_oot  = random_oot();
        sums_lead = $urandom_range(0, SUMS_LEAD_MAX);
      end
      if (phase == OBJ_PHASE - 1 - sums_lead) begin
        sideband_t sb;
        sb = '0;
        sb.valid = 1'b1;
        sb.bcid = BCID_W'((xing - OBJ_DELAY_XINGS) % ORBIT_LENGTH_RESET);
        sb.seq = SEQ_W'(xing - OBJ_DELAY_XINGS);
        sb.bcid_locked = 1'b1;
        sums.sb   <= sb;
        sums.sums <= next_sums;
        sums.oot  <= next_oot;
      end
    end
  end

  // Drive the objects of crossing xing - OBJ_DELAY_XINGS
  always @(posedge clk) begin
    objects.sb <= '0;
    if (running && phase == OBJ_PHASE - 1 && xing - OBJ_DELAY_XINGS >= 0) begin
      int frame_xing;
      jet_t [OUT_JETS-1:0] jets;
      eg_t [OUT_EGS-1:0] egs;
      logic [NUM_LINKS-1:0] bad;
      sideband_t sb;
      logic switch_bit;
      lrj_send_t lrj_send;
      int lrj_fill;
      frame_xing = xing - OBJ_DELAY_XINGS;
      for (int i = 0; i < OUT_JETS; i++) begin
        jets[i] = jet_t'(random_jet(i, jet_fill));
      end
      for (int i = 0; i < OUT_EGS; i++) begin
        egs[i] = eg_t'(random_eg(i, eg_fill));
      end
      bad = NUM_LINKS'($urandom) & NUM_LINKS'($urandom);
      switch_bit = frame_xing == switch_xing;
      if (switch_bit) begin
        model_menu_id   = shadow_menu_id;
        model_jet_count = shadow_jet_count;
        model_eg_count  = shadow_eg_count;
        model_tau_count = shadow_tau_count;
        model_lrj_count = shadow_lrj_count;
      end
      if (!tau_lists.exists(frame_xing)) begin
        fail($sformatf("no tau list sent for crossing %0d", frame_xing));
      end
      sb = '0;
      sb.valid = 1'b1;
      sb.bcid = BCID_W'(frame_xing % ORBIT_LENGTH_RESET);
      sb.seq = SEQ_W'(frame_xing);
      sb.bad_links = bad;
      sb.menu_switch = switch_bit;
      sb.bcid_locked = 1'b1;
      objects.sb <= sb;
      objects.jets <= jets;
      objects.egs <= egs;
      lrj_fill = $urandom_range(0, lrj_fill_max);
      for (int i = 0; i < OUT_LRJETS; i++) begin
        lrj_send.list[i] = lrjet_t'(random_lrjet(i, lrj_fill));
      end
      lrj_send.absent = random_absent();
      lrj_send.sb  = sb;
      lrj_send.due = cycle + LRJ_LIST_DEPTH;

      // Leave some crossings without a list, whose frame then shows none
      if (lrj_skip_percent != 0 && $urandom_range(0, 99) < lrj_skip_percent) begin
        lrj_send.list   = '0;
        lrj_send.absent = '0;
        lrj_skipped[frame_xing] = 1'b1;
      end else begin
        lrj_queue.push_back(lrj_send);
      end
      if (!scores.exists(frame_xing)) begin
        frames_without_score++;
      end
      expected_frame[frame_xing] = model_frame(
        frame_xing,
        jets,
        egs,
        next_sums,
        next_oot,
        bad,
        switch_bit,
        model_menu_id,
        model_jet_count,
        model_eg_count,
        tau_lists[frame_xing],
        model_tau_count,
        lrj_send.list,
        model_lrj_count,
        lrj_send.absent,
        scores.exists(frame_xing) ? scores[frame_xing] : '0,
        scores.exists(frame_xing)
      );
      tau_lists.delete(frame_xing);
      scores.delete(frame_xing);
    end
  end

  // Check every trigger beat and follow OOT_REJECTED and the merge counters: a frame's counts are
  // added in the cycle its beat 9 is on trig_data, and a COUNTER_CLEAR access phase in the same
  // cycle wins
  int frames_checked = 0;
  longint last_sof_cycle = 0;
  int last_sof_xing = -1;
  int beat_of_frame = -1;
  int out_xing = -1;
  int accepts_received = 0;
  int accepts_dropped = 0;
  int accepts_taken = 0;
  longint oot_expected = 0;
  longint oot_at_setup = 0;
  int oot_frames = 0;
  longint absent_expected[LRM_SIDES] = '{0, 0};
  longint absent_at_setup[LRM_SIDES] = '{0, 0};
  int absent_frames[LRM_SIDES] = '{0, 0};
  longint anomaly_expected = 0;
  longint anomaly_at_setup = 0;
  int flagged_frames = 0;
  int monitor_absent[$];
  longint monitor_cycles[$];
  int monitor_amounts[$];
  int monitor_phase = -1;
  longint clear_cycles[$];
  logic clear_now;
  always @(posedge clk) begin
    int oot_add;
    logic [LRM_SIDES-1:0] absent_add;
    logic flag_add;
    oot_add = 0;
    absent_add = '0;
    flag_add = 1'b0;
    if (!rst_n) begin
      if (trig_valid !== 1'b0 || trig_sof !== 1'b0 || trig_data !== '0) begin
        if (cycle > 2) fail("trigger output not low in reset");
      end
    end else if (trig_valid) begin
      if (trig_sof) begin
        if (beat_of_frame != -1 && beat_of_frame != FRAME_BEATS) begin
          fail("frame cut short");
        end
        beat_of_frame = 0;
        out_xing = int'(trig_data[79:72]);
        // Recover the full crossing number from the low sequence bits
        for (int back = 0; back < 256; back++) begin
          if (expected_frame.exists(xing - back) && 8'(xing - back) == 8'(out_xing)) begin
            out_xing = xing - back;
            break;
          end
        end
        slot_frames[out_xing % LATBUF_XINGS].push_back('{start: cycle, xing: out_xing});
        if (slot_frames[out_xing % LATBUF_XINGS].size() > 2) begin
          void'(slot_frames[out_xing % LATBUF_XINGS].pop_front());
        end
        last_sof_cycle = cycle;
        last_sof_xing  = out_xing;
      end
      if (beat_of_frame < 0 || beat_of_frame >= FRAME_BEATS) begin
        fail("beat outside a frame");
      end else if (!expected_frame.exists(out_xing)) begin
        fail($sformatf("frame of unknown crossing %0d", out_xing));
      end else begin
        expect_equal($sformatf("crossing %0d beat %0d", out_xing, beat_of_frame), trig_data,
                     expected_frame[out_xing][beat_of_frame]);
        if (beat_of_frame == BEAT_MONITOR) begin
          oot_add = int'(expected_frame[out_xing][BEAT_MONITOR][25:16]);
          absent_add = expected_frame[out_xing][BEAT_MONITOR][97:96];
          flag_add = expected_frame[out_xing][BEAT_MONITOR][80];
          flagged_frames += int'(flag_add);
          monitor_cycles.push_back(cycle);
          monitor_amounts.push_back(oot_add);
          monitor_absent.push_back(int'(absent_add));
          monitor_phase = phase;
          if (monitor_cycles.size() > 8) begin
            void'(monitor_cycles.pop_front());
            void'(monitor_amounts.pop_front());
            void'(monitor_absent.pop_front());
          end
          oot_frames++;
          for (int side = 0; side < LRM_SIDES; side++) begin
            absent_frames[side] += int'(absent_add[side]);
          end
        end
        if (beat_of_frame == FRAME_BEATS - 1) begin
          frames_checked++;
          if (lrj_skipped.exists(out_xing)) begin
            lrj_skipped_frames++;
            lrj_skipped.delete(out_xing);
          end
        end
      end
      beat_of_frame++;
    end else begin
      if (trig_data !== '0 || trig_sof !== 1'b0) begin
        fail("trigger data not zero between frames");
      end
      if (beat_of_frame > 0 && beat_of_frame < FRAME_BEATS) begin
        fail("frame cut short");
      end
    end
    clear_now = rst_n && psel && penable && pwrite && pready && !pslverr && paddr == REG_CTRL
             && pwdata[CTRL_COUNTER_CLEAR];
    if (psel && !penable) begin
      oot_at_setup = oot_expected;
      absent_at_setup = absent_expected;
      anomaly_at_setup = anomaly_expected;
    end
    if (clear_now) begin
      accepts_received = 0;
      accepts_taken = 0;
      accepts_dropped = 0;
      oot_expected = 0;
      absent_expected = '{0, 0};
      anomaly_expected = 0;
      clear_cycles.push_back(cycle);
      if (clear_cycles.size() > 8) void'(clear_cycles.pop_front());
    end else begin
      oot_expected = oot_expected + oot_add;
      for (int side = 0; side < LRM_SIDES; side++) begin
        absent_expected[side] = absent_expected[side] + longint'(absent_add[side]);
      end
      anomaly_expected = anomaly_expected + longint'(flag_add);
    end
  end

  // Check the frame latency from the objects, which arrive again before the frame starts
  longint objects_cycles[$];
  always @(posedge clk) begin
    if (objects.sb.valid) begin
      objects_cycles.push_back(cycle);
    end
    if (rst_n && trig_sof) begin
      if (objects_cycles.size() == 0) begin
        fail("frame with no objects before it");
      end else begin
        expect_equal("frame depth", 128'(cycle - objects_cycles.pop_front()),
                     128'(FRAME_WAIT + FRAME_DEPTH));
      end
    end
  end

  // ------------------------------------------------------------------
  // Level-1 accept model and readout scoreboard
  // ------------------------------------------------------------------
  int   l1_latency = L1_LATENCY_RESET;
  int   occupancy = 0;
  int   last_accept_xing = -1;
  logic pending_accept = 1'b0;
  int   pending_xing = 0;
  longint pending_cycle = 0;
  int   pending_slot = 0;
  logic drop_flag = 1'b0;
  typedef struct {
    int     number;
    int     slot;
    longint accepted;
    logic   dropped;
  } event_t;
  event_t expected_events[$];
  int events_checked = 0;
  int word_index = 0;
  logic [AXIS_W-1:0] event_words[EVENT_WORDS];

  // Decide the accept in the cycle after the l1a, as the registered input does
  always @(posedge clk) begin
    if (rst_n && pending_accept) begin
      logic   take;
      event_t ev;
      take = occupancy < DERAND_EVENTS && pending_xing != last_accept_xing;
      last_accept_xing = pending_xing;
      ev.number = accepts_received;
      ev.slot = pending_slot;
      ev.accepted = pending_cycle;
      ev.dropped = drop_flag;
      accepts_received++;
      if (take) begin
        expected_events.push_back(ev);
        accepts_taken++;
        occupancy++;
        drop_flag = 1'b0;
      end else begin
        accepts_dropped++;
        drop_flag = 1'b1;
      end
    end
    if (rst_n && m_axis_tvalid && m_axis_tready && m_axis_tlast) begin
      occupancy--;
    end
    pending_accept = rst_n && l1a && running;
    pending_xing   = xing;
    pending_cycle  = cycle;
    pending_slot   = int'(7'(SEQ_W'(xing) + seq_shift - SEQ_W'(l1_latency)));
  end

  // Give the crossing of the frame an event carries: the last frame of its slot whose beat 0
  // leaves on trig_data by 4 cycles after the l1a, or -1 when there is none
  function automatic int event_frame(input event_t ev);
    int found;
    found = -1;
    for (int index = 0; index < slot_frames[ev.slot].size(); index++) begin
      if (slot_frames[ev.slot][index].start <= ev.accepted + 4) begin
        found = slot_frames[ev.slot][index].xing;
      end
    end
    return found;
  endfunction

  // Compare each event word as it leaves
  logic [AXIS_W-1:0] held_data;
  logic held_last;
  logic held_valid = 1'b0;
  always @(posedge clk) begin
    if (rst_n && held_valid && !$past(m_axis_tready)) begin
      if (!m_axis_tvalid || m_axis_tdata !== held_data || m_axis_tlast !== held_last) begin
        fail("stream word changed before it was taken");
      end
    end
    held_valid = m_axis_tvalid;
    held_data  = m_axis_tdata;
    held_last  = m_axis_tlast;
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      if (expected_events.size() == 0) begin
        fail("stream word with no event expected");
      end else begin
        event_t ev;
        int frame_xing;
        logic [AXIS_W-1:0] want;
        ev = expected_events[0];
        frame_xing = event_frame(ev);
        if (word_index == 0) begin
          want = '0;
          want[31:0] = 32'(ev.number);
          want[43:32] = frame_xing >= 0 ? 12'(frame_xing % ORBIT_LENGTH_RESET) : 12'd0;
          want[46:44] = instance_id;
          want[47] = ev.dropped;
        end else begin
          int b;
          b = (word_index - 1) / 2;
          if (frame_xing >= 0 && expected_frame.exists(frame_xing)) begin
            want = expected_frame[frame_xing][b][64*((word_index-1)%2)+:64];
          end else begin
            want = '0;
          end
        end
        expect_equal($sformatf("event %0d word %0d", ev.number, word_index), m_axis_tdata, want);
        expect_equal("tlast", m_axis_tlast, word_index == EVENT_WORDS - 1);
        if (word_index == EVENT_WORDS - 1) begin
          void'(expected_events.pop_front());
          events_checked++;
          word_index = 0;
        end else begin
          word_index++;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Overlap-removal table responder
  // ------------------------------------------------------------------
  logic [APB_DATA_W-1:0] table_model[2][NUM_ROWS][8];
  logic active_bank = 1'b0;
  int table_delay = 0;
  assign table_access.active_bank = active_bank;

  initial begin
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < NUM_ROWS; r++) begin
        for (int w = 0; w < 8; w++) begin
          table_model[b][r][w] = '0;
        end
      end
    end
  end

  always @(posedge clk) begin
    table_access.ack   <= 1'b0;
    table_access.rdata <= '0;
    if (table_access.req && !table_access.ack) begin
      if (table_delay == 0) begin
        table_delay = 1 + $urandom_range(0, 18);
      end else begin
        table_delay--;
        if (table_delay == 0) begin
          table_access.ack <= 1'b1;
          if (table_access.write) begin
            for (int j = 0; j < 4; j++) begin
              if (table_access.wstrb[j]) begin
                table_model[table_access.bank][table_access.row][table_access.word][8*j +: 8] =
                  table_access.wdata[8*j +: 8];
              end
            end
          end else begin
            table_access.rdata <=
              table_model[table_access.bank][table_access.row][table_access.word];
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Weight RAM responder
  // ------------------------------------------------------------------
  logic [APB_DATA_W-1:0] weight_model[2][NUM_GROUPS][ANOMALY_ROW_WORDS];
  logic weight_active = 1'b0;
  int weight_delay = 0;
  int weight_accesses = 0;
  int weight_waited = 0;
  assign weight_access.active_bank = weight_active;

  initial begin
    for (int b = 0; b < 2; b++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int w = 0; w < ANOMALY_ROW_WORDS; w++) begin
          weight_model[b][g][w] = $urandom;
        end
      end
    end
  end

  // Answer each request after 1 to 20 cycles, as the network's free cycles allow, and check
  // that the request is held unchanged until its acknowledge
  logic weight_req_seen = 1'b0;
  logic [1+1+GROUP_W+ANOMALY_WORD_W+APB_DATA_W+APB_STRB_W-1:0] weight_request;
  always @(posedge clk) begin
    weight_access.ack   <= 1'b0;
    weight_access.rdata <= '0;
    if (weight_req_seen && weight_access.req && !weight_access.ack
        && weight_request !== {weight_access.write, weight_access.bank, weight_access.row,
                               weight_access.word, weight_access.wdata, weight_access.wstrb}) begin
      fail("weight request changed before its acknowledge");
    end
    weight_req_seen = weight_access.req && !weight_access.ack;
    weight_request = {weight_access.write, weight_access.bank, weight_access.row,
                      weight_access.word, weight_access.wdata, weight_access.wstrb};
    if (weight_access.req && !weight_access.ack) begin
      if (weight_delay == 0) begin
        weight_delay = 1 + $urandom_range(0, 19);
      end else begin
        weight_delay--;
        if (weight_delay == 0) begin
          weight_access.ack <= 1'b1;
          weight_accesses++;
          weight_req_seen = 1'b0;
          if (weight_access.write) begin
            if (weight_access.bank == weight_active) begin
              fail("weight write reached the active bank");
            end
            for (int j = 0; j < 4; j++) begin
              if (weight_access.wstrb[j]) begin
                weight_model[weight_access.bank][weight_access.row][weight_access.word][8*j+:8] =
                  weight_access.wdata[8*j+:8];
              end
            end
          end else begin
            weight_access.rdata <=
              weight_model[weight_access.bank][weight_access.row][weight_access.word];
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Raw stream and link events
  // ------------------------------------------------------------------
  logic [RAW_W-1:0] raw_sent[longint];
  logic timing_sent[longint];

  function automatic longint raw_key(input int at_xing, input int row, input int col);
    return (longint'(at_xing) * NUM_ROWS + row) * NUM_COLS + col;
  endfunction
  int raw_group0_cycle[int];

  always @(posedge clk) begin
    raw.sb <= '0;
    if (running && xing >= 0 && phase >= RAW_PHASE - 1 && phase < RAW_PHASE - 1 + NUM_GROUPS) begin
      sideband_t sb;
      raw_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows;
      group_timing_t timing;
      int group;
      group = phase - (RAW_PHASE - 1);
      for (int r = 0; r < ROWS_PER_GROUP; r++) begin
        for (int c = 0; c < NUM_COLS; c++) begin
          rows[r][c] = raw_tower_t'($urandom);
        end
      end
      timing = group_timing_t'({$urandom, $urandom, $urandom}) & group_timing_t'({$urandom, $urandom, $urandom});
      sb = '0;
      sb.valid = 1'b1;
      sb.group = GROUP_W'(group);
      sb.bcid = BCID_W'(xing % ORBIT_LENGTH_RESET);
      sb.seq = SEQ_W'(xing);
      raw.sb   <= sb;
      raw.rows <= rows;
      raw.timing <= timing;
      for (int r = 0; r < ROWS_PER_GROUP; r++) begin
        for (int c = 0; c < NUM_COLS; c++) begin
          raw_sent[raw_key(xing, ROWS_PER_GROUP*group+r, c)] = rows[r][c];
          timing_sent[raw_key(xing, ROWS_PER_GROUP*group+r, c)] = timing[r][c];
        end
      end
      if (group == 0) begin
        raw_group0_cycle[xing] = int'(cycle) + 1;
      end
    end
  end

  int link_err_expected[LINK_ERR_KINDS][NUM_LINKS];
  int strobe_err_expected = 0;
  int bc0_err_expected = 0;
  logic errors_on = 1'b0;

  always @(posedge clk) begin
    ctrl.link_err <= '0;
    ctrl.strobe_err <= 1'b0;
    ctrl.bc0_err <= 1'b0;
    if (errors_on) begin
      logic [NUM_LINKS-1:0][LINK_ERR_KINDS-1:0] pulses;
      pulses = '0;
      for (int i = 0; i < NUM_LINKS; i++) begin
        for (int k = 0; k < LINK_ERR_KINDS; k++) begin
          if ($urandom_range(0, 15) == 0) begin
            pulses[i][k] = 1'b1;
            link_err_expected[k][i]++;
          end
        end
      end
      ctrl.link_err <= pulses;
      if ($urandom_range(0, 3) == 0) begin
        ctrl.strobe_err <= 1'b1;
        strobe_err_expected++;
      end
      if ($urandom_range(0, 5) == 0) begin
        ctrl.bc0_err <= 1'b1;
        bc0_err_expected++;
      end
    end
  end

  // Menu marker from the link receiver model
  always @(posedge clk) begin
    ctrl.menu_marker_sent <= 1'b0;
    if (running && ctrl.menu_armed && marker_pending && phase == 3) begin
      ctrl.menu_marker_sent <= 1'b1;
      marker_pending = 1'b0;
      switch_xing = xing;
    end
  end

  // ------------------------------------------------------------------
  // APB master
  // ------------------------------------------------------------------
  int last_wait = 0;
  longint last_done_cycle = 0;

  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (pready !== 1'b1) begin
      @(negedge clk);
      waits++;
      if (waits > 64) begin
        fail($sformatf("APB transfer to %0h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    err = pslverr;
    last_wait = waits;
    last_done_cycle = cycle;
    @(posedge clk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data, input logic want_err);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    expect_equal($sformatf("pslverr of write %0h", addr), err, want_err);
    expect_equal($sformatf("wait states of write %0h", addr), last_wait, 0);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    expect_equal($sformatf("pslverr of read %0h", addr), err, 1'b0);
    if (addr < REG_DETA_BASE) begin
      expect_equal($sformatf("wait states of read %0h", addr), last_wait, 0);
    end else if (addr >= REG_ANOMALY_W_BASE) begin
      expect_equal($sformatf("wait states of read %0h within the limit", addr),
                   last_wait <= MAX_WEIGHT_WAIT, 1'b1);
    end
  endtask

  task automatic reg_check(input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] data;
    reg_read(addr, data);
    expect_equal($sformatf("read %0h", addr), data, want);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_xings(input int n);
    repeat (n * XING_CYCLES) @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // Test phases
  // ------------------------------------------------------------------
  task automatic test_reset_values();
    $display("[%0t] register reset values", $time);
    reg_check(REG_IDENT, IDENT_VALUE);
    reg_check(REG_VERSION, VERSION_SPEC);
    reg_check(REG_CTRL, 32'h0);
    reg_check(REG_INSTANCE, 32'(instance_id));
    reg_check(REG_ORBIT_LENGTH, 32'd3564);
    reg_check(REG_ALIGN_DELAY, 32'd40);
    reg_check(REG_LINK_ENABLE, 32'hFF_FFFF);
    reg_check(REG_L1_LATENCY, 32'd100);
    reg_check(REG_BUSY_THRESHOLD, 32'd2);
    reg_check(REG_SPY_BCID, 32'd0);
    reg_check(REG_ACTIVE_MENU_ID, 32'd0);
    reg_check(REG_OBJ_COUNTS, 32'h448C);
    reg_check(REG_TAU_CFG, 32'h1);
    reg_check(REG_TAU_SEED_THR, 32'h0);
    reg_check(REG_TAU_THR, 32'h0);
    reg_check(REG_TAU_ISO, 32'h0);
    reg_check(REG_LRJ_SUBJET_THR, 32'h0);
    reg_check(REG_LRJ_SEED_THR, 32'h0);
    reg_check(REG_LRJ_THR, 32'h0);
    reg_check(REG_LRJ_CUT, 32'h0);
    for (int w = 0; w < 8; w++) begin
      reg_check(REG_LRJ_DETA_BASE + 16'(4 * w), 32'h0);
    end
    reg_check(REG_CAL_BASE, 32'h200);
    reg_check(REG_CAL_BASE + 16'h4, 32'h200);
    reg_check(REG_CAL_BASE + 16'hFC, 32'h200);
    reg_check(REG_HOT_MASK_BASE + 16'h5C, 32'h0);
    reg_check(REG_OOT_CFG, 32'h0);
    reg_check(REG_OOT_THR, 32'h0);
    reg_check(REG_OOT_REJECTED, 32'h0);
    reg_check(REG_LRJ_MERGE, 32'h0);
    reg_check(REG_MERGE_LOW_ABSENT, 32'h0);
    reg_check(REG_MERGE_HIGH_ABSENT, 32'h0);
    reg_check(REG_ANOMALY_COUNT, 32'h0);
    reg_check(REG_ANOMALY_CFG, 32'h0);
    reg_check(REG_ANOMALY_THR, 32'h0);
    reg_check(REG_ANOMALY_OFFSET, 32'h0);
    for (int j = 0; j < ANOMALY_HIDDEN; j++) begin
      reg_check(REG_ANOMALY_BIAS_BASE + 16'(4 * j), 32'h0);
    end
    for (int w = 0; w < ANOMALY_HIDDEN / 4; w++) begin
      reg_check(REG_ANOMALY_OUT_BASE + 16'(4 * w), 32'h0);
    end
    for (int k = 0; k < LINK_ERR_KINDS; k++) begin
      reg_check(REG_LINK_ERR_BASE + 16'(k * 128), 32'h0);
    end
  endtask

  task automatic test_lrj_registers();
    logic [31:0] data;
    logic err;
    logic [31:0] words[8];
    $display("[%0t] large-radius registers", $time);
    reg_write(REG_LRJ_SUBJET_THR, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_LRJ_SUBJET_THR, 32'h1F_FFFF);
    reg_write(REG_LRJ_SEED_THR, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_LRJ_SEED_THR, 32'h1F_FFFF);
    reg_write(REG_LRJ_THR, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_LRJ_THR, 32'h1F_FFFF);
    reg_write(REG_LRJ_CUT, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_LRJ_CUT, 32'h1FF);
    reg_write(REG_LRJ_SUBJET_THR, 32'h0012_3456, 1'b0);
    reg_write(REG_LRJ_SEED_THR, 32'h0001_2345, 1'b0);
    reg_write(REG_LRJ_THR, 32'h0010_0001, 1'b0);
    reg_write(REG_LRJ_CUT, 32'h0000_0155, 1'b0);
    reg_check(REG_LRJ_SUBJET_THR, 32'h12_3456);
    reg_check(REG_LRJ_SEED_THR, 32'h1_2345);
    reg_check(REG_LRJ_THR, 32'h10_0001);
    reg_check(REG_LRJ_CUT, 32'h155);
    expect_equal("shadow subjet threshold", menu.shadow.lrj_subjet_thr, 21'h12_3456);
    expect_equal("shadow seed threshold", menu.shadow.lrj_seed_thr, 21'h1_2345);
    expect_equal("shadow large-radius threshold", menu.shadow.lrj_thr, 21'h10_0001);
    expect_equal("shadow large-radius cut", menu.shadow.lrj_cut, 9'h155);
    for (int w = 0; w < 8; w++) begin
      words[w] = $urandom;
      reg_write(REG_LRJ_DETA_BASE + 16'(4 * w), words[w], 1'b0);
    end
    for (int w = 0; w < 8; w++) begin
      reg_check(REG_LRJ_DETA_BASE + 16'(4 * w), words[w]);
      for (int j = 0; j < 4; j++) begin
        expect_equal($sformatf("shadow delta-eta entry %0d", 4 * w + j),
                     menu.shadow.lrj_deta2[4*w+j], words[w][8*j+:8]);
      end
    end
    apb(1'b1, REG_LRJ_THR, 32'h7, 4'b0011, data, err);
    expect_equal("partial strobe write of LRJ_THR", err, 1'b1);
    apb(1'b1, REG_LRJ_DETA_BASE + 16'h8, 32'h7, 4'b1110, data, err);
    expect_equal("partial strobe write of LRJ_DETA2", err, 1'b1);
    reg_check(REG_LRJ_THR, 32'h10_0001);
    reg_check(REG_LRJ_DETA_BASE + 16'h8, words[2]);
    // Check that the word after the table is OOT_CFG
    reg_check(REG_LRJ_DETA_BASE + 16'h20, 32'h0);
    reg_write(REG_LRJ_SUBJET_THR, 32'h0, 1'b0);
    reg_write(REG_LRJ_SEED_THR, 32'h0, 1'b0);
    reg_write(REG_LRJ_THR, 32'h0, 1'b0);
    reg_write(REG_LRJ_CUT, 32'h0, 1'b0);
    for (int w = 0; w < 8; w++) begin
      reg_write(REG_LRJ_DETA_BASE + 16'(4 * w), 32'h0, 1'b0);
    end
  endtask

  task automatic test_oot_registers();
    logic [31:0] data;
    logic err;
    $display("[%0t] out-of-time registers", $time);
    for (int mode = 0; mode <= 2; mode++) begin
      reg_write(REG_OOT_CFG, 32'(mode), 1'b0);
      reg_check(REG_OOT_CFG, 32'(mode));
      expect_equal("shadow out-of-time mode", 32'(menu.shadow.oot_mode), 32'(mode));
    end
    reg_write(REG_OOT_CFG, 32'h3, 1'b1);
    reg_write(REG_OOT_CFG, 32'hFFFF_FFFF, 1'b1);
    reg_check(REG_OOT_CFG, 32'h2);
    reg_write(REG_OOT_CFG, 32'hFFFF_FFFD, 1'b0);
    reg_check(REG_OOT_CFG, 32'h1);
    apb(1'b1, REG_OOT_CFG, 32'h2, 4'b0001, data, err);
    expect_equal("partial strobe write of OOT_CFG", err, 1'b1);
    reg_check(REG_OOT_CFG, 32'h1);
    reg_write(REG_OOT_THR, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_OOT_THR, 32'h3FFF);
    reg_write(REG_OOT_THR, 32'h0000_1234, 1'b0);
    reg_check(REG_OOT_THR, 32'h1234);
    expect_equal("shadow out-of-time threshold", menu.shadow.oot_thr, 14'h1234);
    apb(1'b1, REG_OOT_THR, 32'h5, 4'b1110, data, err);
    expect_equal("partial strobe write of OOT_THR", err, 1'b1);
    reg_check(REG_OOT_THR, 32'h1234);
    reg_write(REG_OOT_CFG, 32'h0, 1'b0);
    reg_write(REG_OOT_THR, 32'h0, 1'b0);
  endtask

  task automatic test_merge_register();
    logic [31:0] data;
    logic err;
    $display("[%0t] merge register", $time);
    reg_write(REG_LRJ_MERGE, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_LRJ_MERGE, 32'h1);
    expect_equal("shadow merge bit", menu.shadow.lrj_merge, 1'b1);
    reg_write(REG_LRJ_MERGE, 32'hFFFF_FFFE, 1'b0);
    reg_check(REG_LRJ_MERGE, 32'h0);
    expect_equal("shadow merge bit", menu.shadow.lrj_merge, 1'b0);
    apb(1'b1, REG_LRJ_MERGE, 32'h1, 4'b0001, data, err);
    expect_equal("partial strobe write of LRJ_MERGE", err, 1'b1);
    reg_check(REG_LRJ_MERGE, 32'h0);
    reg_write(REG_LRJ_MERGE, 32'h1, 1'b0);
    reg_check(REG_LRJ_MERGE, 32'h1);
    reg_write(REG_LRJ_MERGE, 32'h0, 1'b0);
  endtask

  task automatic test_anomaly_registers();
    logic [31:0] data;
    logic err;
    logic [31:0] words[ANOMALY_HIDDEN];
    $display("[%0t] anomaly registers", $time);
    reg_write(REG_ANOMALY_CFG, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_ANOMALY_CFG, 32'hFF11);
    expect_equal("shadow anomaly enable", menu.shadow.anomaly_enable, 1'b1);
    expect_equal("shadow weight bank", menu.shadow.anomaly_bank, 1'b1);
    expect_equal("shadow shift s1", menu.shadow.anomaly_shift1, 4'hF);
    expect_equal("shadow shift s2", menu.shadow.anomaly_shift2, 4'hF);
    reg_write(REG_ANOMALY_CFG, 32'h0000_3A10, 1'b0);
    reg_check(REG_ANOMALY_CFG, 32'h3A10);
    expect_equal("shadow anomaly enable", menu.shadow.anomaly_enable, 1'b0);
    expect_equal("shadow weight bank", menu.shadow.anomaly_bank, 1'b1);
    expect_equal("shadow shift s1", menu.shadow.anomaly_shift1, 4'hA);
    expect_equal("shadow shift s2", menu.shadow.anomaly_shift2, 4'h3);
    reg_write(REG_ANOMALY_THR, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_ANOMALY_THR, 32'hFFFF);
    reg_write(REG_ANOMALY_THR, 32'h0001_8001, 1'b0);
    reg_check(REG_ANOMALY_THR, 32'h8001);
    expect_equal("shadow anomaly threshold", menu.shadow.anomaly_thr, 16'h8001);
    reg_write(REG_ANOMALY_OFFSET, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_ANOMALY_OFFSET, 32'hF_FFFF);
    reg_write(REG_ANOMALY_OFFSET, 32'h0008_0001, 1'b0);
    reg_check(REG_ANOMALY_OFFSET, 32'h8_0001);
    expect_equal("shadow anomaly offset", menu.shadow.anomaly_offset, 20'h8_0001);
    for (int j = 0; j < ANOMALY_HIDDEN; j++) begin
      words[j] = $urandom;
      reg_write(REG_ANOMALY_BIAS_BASE + 16'(4 * j), words[j], 1'b0);
    end
    for (int j = 0; j < ANOMALY_HIDDEN; j++) begin
      reg_check(REG_ANOMALY_BIAS_BASE + 16'(4 * j), words[j] & 32'hF_FFFF);
      expect_equal($sformatf("shadow bias %0d", j), menu.shadow.anomaly_bias[j], words[j][19:0]);
    end
    for (int w = 0; w < ANOMALY_HIDDEN / 4; w++) begin
      words[w] = $urandom;
      reg_write(REG_ANOMALY_OUT_BASE + 16'(4 * w), words[w], 1'b0);
    end
    for (int w = 0; w < ANOMALY_HIDDEN / 4; w++) begin
      reg_check(REG_ANOMALY_OUT_BASE + 16'(4 * w), words[w]);
      for (int k = 0; k < 4; k++) begin
        expect_equal($sformatf("shadow output weight %0d", 4 * w + k),
                     menu.shadow.anomaly_out_weight[4*w+k], words[w][8*k+:8]);
      end
    end
    apb(1'b1, REG_ANOMALY_THR, 32'h7, 4'b0011, data, err);
    expect_equal("partial strobe write of ANOMALY_THR", err, 1'b1);
    apb(1'b1, REG_ANOMALY_BIAS_BASE + 16'h3C, 32'h7, 4'b0111, data, err);
    expect_equal("partial strobe write of ANOMALY_BIAS", err, 1'b1);
    apb(1'b1, REG_ANOMALY_OUT_BASE + 16'h4, 32'h7, 4'b1000, data, err);
    expect_equal("partial strobe write of ANOMALY_OUT", err, 1'b1);
    reg_check(REG_ANOMALY_THR, 32'h8001);
    reg_check(REG_ANOMALY_OUT_BASE + 16'h4, words[1]);
    reg_write(REG_ANOMALY_CFG, 32'h0, 1'b0);
    reg_write(REG_ANOMALY_THR, 32'h0, 1'b0);
    reg_write(REG_ANOMALY_OFFSET, 32'h0, 1'b0);
    for (int j = 0; j < ANOMALY_HIDDEN; j++) begin
      reg_write(REG_ANOMALY_BIAS_BASE + 16'(4 * j), 32'h0, 1'b0);
    end
    for (int w = 0; w < ANOMALY_HIDDEN / 4; w++) begin
      reg_write(REG_ANOMALY_OUT_BASE + 16'(4 * w), 32'h0, 1'b0);
    end
  endtask

  function automatic logic [15:0] weight_address(input int bank, input int row, input int word);
    return REG_ANOMALY_W_BASE + 16'(bank) * REG_ANOMALY_W_BANK_STRIDE
         + 16'(row) * REG_ANOMALY_W_ROW_STRIDE + 16'(4 * word);
  endfunction

  // Write and read the weight window through the responder, against its own copy of the RAM
  task automatic test_weights();
    logic [31:0] data;
    logic err;
    logic [31:0] expected_word;
    logic [31:0] wdata;
    logic [3:0] strb;
    int bank;
    int row;
    int word;
    int max_wait;
    int start_accesses;
    $display("[%0t] weight RAM window", $time);
    max_wait = 0;
    start_accesses = weight_accesses;
    for (int active = 0; active < 2; active++) begin
      weight_active = 1'(active);
      for (int n = 0; n < 24; n++) begin
        bank = $urandom_range(0, 1);
        row = $urandom_range(0, NUM_GROUPS - 1);
        word = $urandom_range(0, ANOMALY_ROW_WORDS - 1);
        wdata = $urandom;
        strb = n < 4 ? 4'hF : 4'($urandom_range(0, 15));
        expected_word = weight_model[bank][row][word];
        apb(1'b1, weight_address(bank, row, word), wdata, strb, data, err);
        max_wait = last_wait > max_wait ? last_wait : max_wait;
        expect_equal($sformatf("weight write to bank %0d with bank %0d active", bank, active),
                     {err, data}, {bank == active, 32'h0});
        for (int j = 0; j < 4; j++) begin
          if (strb[j] && bank != active) expected_word[8*j+:8] = wdata[8*j+:8];
        end
        expect_equal("weight word after the write", weight_model[bank][row][word], expected_word);
        apb(1'b0, weight_address(bank, row, word), '0, 4'h0, data, err);
        max_wait = last_wait > max_wait ? last_wait : max_wait;
        expect_equal("weight read", {err, data}, {1'b0, expected_word});
      end
    end
    weight_active = 1'b0;
    expect_equal("weight accesses answered", weight_accesses - start_accesses > 40, 1'b1);
    expect_equal("longest weight wait", max_wait > 1 && max_wait <= MAX_WEIGHT_WAIT, 1'b1);
    apb(1'b1, weight_address(1, 7, 15), 32'h0102_0304, 4'hF, data, err);
    expect_equal("last weight word", err, 1'b0);
    reg_check(weight_address(1, 7, 15), 32'h0102_0304);
    start_accesses = weight_accesses;
    apb(1'b0, REG_ANOMALY_W_BASE + 16'h0400, '0, 4'h0, data, err);
    expect_equal("read past the weight RAM", {err, data}, {1'b1, 32'h0});
    apb(1'b1, REG_ANOMALY_W_BASE + 16'h0400, 32'h1, 4'hF, data, err);
    expect_equal("write past the weight RAM", err, 1'b1);
    apb(1'b0, 16'h3FFC, '0, 4'h0, data, err);
    expect_equal("read at the end of the weight window", err, 1'b1);
    expect_equal("no request for an unmapped address", weight_accesses, start_accesses);
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic err;
    $display("[%0t] register writes and refusals", $time);
    reg_write(REG_ORBIT_LENGTH, 32'd100, 1'b0);
    reg_check(REG_ORBIT_LENGTH, 32'd100);
    reg_write(REG_ORBIT_LENGTH, 32'd15, 1'b1);
    reg_check(REG_ORBIT_LENGTH, 32'd100);
    reg_write(REG_ORBIT_LENGTH, 32'hFFFF_F010, 1'b0);
    reg_check(REG_ORBIT_LENGTH, 32'h010);
    reg_write(REG_ORBIT_LENGTH, 32'd3564, 1'b0);
    reg_write(REG_ALIGN_DELAY, 32'd10, 1'b1);
    reg_write(REG_ALIGN_DELAY, 32'd11, 1'b0);
    reg_check(REG_ALIGN_DELAY, 32'd11);
    reg_write(REG_ALIGN_DELAY, 32'd63, 1'b0);
    reg_check(REG_ALIGN_DELAY, 32'd63);
    reg_write(REG_ALIGN_DELAY, 32'd40, 1'b0);
    reg_write(REG_L1_LATENCY, 32'd19, 1'b1);
    reg_write(REG_L1_LATENCY, 32'd121, 1'b1);
    reg_check(REG_L1_LATENCY, 32'd100);
    reg_write(REG_BUSY_THRESHOLD, 32'd9, 1'b1);
    reg_write(REG_BUSY_THRESHOLD, 32'd8, 1'b0);
    reg_check(REG_BUSY_THRESHOLD, 32'd8);
    reg_write(REG_BUSY_THRESHOLD, 32'd2, 1'b0);
    reg_write(REG_LINK_ENABLE, 32'hFF12_3456, 1'b0);
    reg_check(REG_LINK_ENABLE, 32'h12_3456);
    reg_write(REG_LINK_ENABLE, 32'hFF_FFFF, 1'b0);
    reg_write(REG_IDENT, 32'd1, 1'b1);
    reg_write(REG_STATUS, 32'd1, 1'b1);
    reg_write(REG_L1A_COUNT, 32'd1, 1'b1);
    reg_write(REG_LINK_ERR_BASE, 32'd1, 1'b1);
    reg_write(REG_OOT_REJECTED, 32'd1, 1'b1);
    reg_write(REG_MERGE_LOW_ABSENT, 32'd1, 1'b1);
    reg_write(REG_MERGE_HIGH_ABSENT, 32'd1, 1'b1);
    reg_write(REG_ANOMALY_COUNT, 32'd1, 1'b1);
    apb(1'b0, 16'h0068, '0, 4'h0, data, err);
    expect_equal("read unmapped", {err, data}, {1'b1, 32'h0});
    apb(1'b0, 16'h08D8, '0, 4'h0, data, err);
    expect_equal("read past ANOMALY_OFFSET", {err, data}, {1'b1, 32'h0});
    apb(1'b0, REG_LINK_ERR_BASE + 16'h60, '0, 4'h0, data, err);
    expect_equal("read past the link counters", err, 1'b1);
    apb(1'b0, REG_HOT_MASK_BASE + 16'h60, '0, 4'h0, data, err);
    expect_equal("read past the hot mask is ANOMALY_BIAS[0]", {err, data}, {1'b0, 32'h0});
    apb(1'b0, REG_ANOMALY_OUT_BASE + 16'h10, '0, 4'h0, data, err);
    expect_equal("read past ANOMALY_OUT", err, 1'b1);
    apb(1'b0, 16'h0838, '0, 4'h0, data, err);
    expect_equal("read menu hole", err, 1'b1);
    apb(1'b1, REG_SPY_BCID, 32'd7, 4'b0111, data, err);
    expect_equal("partial strobe write", err, 1'b1);
    reg_check(REG_SPY_BCID, 32'd0);
    reg_write(REG_OBJ_COUNTS, 32'h440D, 1'b1);
    reg_write(REG_OBJ_COUNTS, 32'h449C, 1'b1);
    reg_write(REG_OBJ_COUNTS, 32'h458C, 1'b1);
    reg_write(REG_OBJ_COUNTS, 32'h4F8C, 1'b1);
    for (int count = OUT_LRJETS + 1; count < 16; count++) begin
      reg_write(REG_OBJ_COUNTS, 32'h048C | (32'(count) << 12), 1'b1);
    end
    reg_check(REG_OBJ_COUNTS, 32'h448C);
    reg_write(REG_OBJ_COUNTS, 32'hFFFF_008C, 1'b0);
    reg_check(REG_OBJ_COUNTS, 32'h008C);
    expect_equal("shadow tau count", menu.shadow.tau_count, 4'd0);
    expect_equal("shadow large-radius count", menu.shadow.lrj_count, 4'd0);
    for (int count = 1; count <= OUT_LRJETS; count++) begin
      reg_write(REG_OBJ_COUNTS, 32'h048C | (32'(count) << 12), 1'b0);
      reg_check(REG_OBJ_COUNTS, 32'h048C | (32'(count) << 12));
      expect_equal("shadow large-radius count", menu.shadow.lrj_count, 4'(count));
    end
    reg_write(REG_OBJ_COUNTS, 32'h448C, 1'b0);
    test_lrj_registers();
    test_oot_registers();
    test_merge_register();
    test_anomaly_registers();
    reg_write(REG_TAU_CFG, 32'h0, 1'b1);
    reg_write(REG_TAU_CFG, 32'hFFFF_FFFC, 1'b1);
    reg_check(REG_TAU_CFG, 32'h1);
    reg_write(REG_TAU_CFG, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_TAU_CFG, 32'h303);
    expect_equal("shadow tau cone", menu.shadow.tau_cone, 2'd3);
    expect_equal("shadow tau pileup", menu.shadow.tau_pu_enable, 1'b1);
    expect_equal("shadow tau isolated only", menu.shadow.tau_iso_only, 1'b1);
    reg_write(REG_TAU_CFG, 32'h202, 1'b0);
    reg_check(REG_TAU_CFG, 32'h202);
    reg_write(REG_TAU_CFG, 32'h1, 1'b0);
    reg_write(REG_TAU_SEED_THR, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_TAU_SEED_THR, 32'h3FFF);
    reg_write(REG_TAU_THR, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_TAU_THR, 32'h3_FFFF);
    reg_write(REG_TAU_ISO, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_TAU_ISO, 32'h7FF);
    reg_write(REG_TAU_ISO, 32'h5A3, 1'b0);
    reg_check(REG_TAU_ISO, 32'h5A3);
    expect_equal("shadow tau isolation cut", menu.shadow.tau_iso_cut, 8'hA3);
    expect_equal("shadow tau isolation shift", menu.shadow.tau_iso_shift, 3'd5);
    reg_write(REG_TAU_SEED_THR, 32'h0, 1'b0);
    reg_write(REG_TAU_THR, 32'h0, 1'b0);
    reg_write(REG_TAU_ISO, 32'h0, 1'b0);
    reg_write(REG_JET_CFG, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_JET_CFG, 32'h103);
    reg_write(REG_JET_CFG, 32'h0, 1'b0);
    reg_write(REG_OLR_CFG, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_OLR_CFG, 32'h11F);
    reg_write(REG_OLR_CFG, 32'h0, 1'b0);
    reg_write(REG_CAL_BASE + 16'h8 * 5 + 16'h4, 32'hFFFF_FFFF, 1'b0);
    reg_check(REG_CAL_BASE + 16'h8 * 5 + 16'h4, 32'h3FFF_07FF);
    reg_check(REG_CAL_BASE + 16'h8 * 5, 32'h200);
    reg_write(REG_DPHI_BASE + 16'hC, 32'hA1B2_C3D4, 1'b0);
    reg_check(REG_DPHI_BASE + 16'hC, 32'hA1B2_C3D4);
    reg_write(REG_HOT_MASK_BASE + 16'h5C, 32'hDEAD_BEEF, 1'b0);
    reg_check(REG_HOT_MASK_BASE + 16'h5C, 32'hDEAD_BEEF);
    reg_check(REG_HOT_MASK_BASE + 16'h58, 32'h0);
    expect_equal("shadow hot mask", menu.shadow.hot_mask[23], 32'hDEAD_BEEF);
    expect_equal("shadow had gain", menu.shadow.cal[5].had_gain, 11'h7FF);
    expect_equal("shadow dphi", menu.shadow.dphi2[15], 8'hA1);
  endtask

  task automatic test_ctrl();
    $display("[%0t] CTRL commands", $time);
    fork
      reg_write(REG_CTRL, 32'h3, 1'b0);
      begin
        int seen;
        seen = 0;
        repeat (6) begin
          @(posedge clk);
          if (ctrl.resync && ctrl.realign) seen++;
        end
        expect_equal("resync and realign pulse once", seen, 1);
      end
    join
  endtask

  task automatic test_table();
    logic [31:0] data;
    logic err;
    $display("[%0t] delta-eta table", $time);
    active_bank = 1'b0;
    apb(1'b1, REG_DETA_BASE + 16'h0024, 32'h1122_3344, 4'hF, data, err);
    expect_equal("write to the active bank", err, 1'b1);
    apb(1'b1, REG_DETA_BASE + REG_DETA_BANK_STRIDE + 16'h0024, 32'h1122_3344, 4'hF, data, err);
    expect_equal("write to the free bank", err, 1'b0);
    if (last_wait > MAX_TABLE_WAIT) fail("table write too slow");
    apb(1'b1, REG_DETA_BASE + REG_DETA_BANK_STRIDE + 16'h0024, 32'hAAAA_BBBB, 4'b0100, data, err);
    expect_equal("strobed write", err, 1'b0);
    apb(1'b0, REG_DETA_BASE + REG_DETA_BANK_STRIDE + 16'h0024, '0, 4'h0, data, err);
    expect_equal("table read", {err, data}, {1'b0, 32'h11AA_3344});
    if (last_wait > MAX_TABLE_WAIT) fail("table read too slow");
    expect_equal("table model row", table_model[1][1][1], 32'h11AA_3344);
    apb(1'b0, REG_DETA_BASE + 16'h07FC, '0, 4'h0, data, err);
    expect_equal("read of the active bank", err, 1'b0);
  endtask

  task automatic test_switch();
    logic [31:0] data;
    logic err;
    int flight_seen;
    $display("[%0t] menu switch", $time);
    reg_write(REG_MENU_ID, 32'h0000_BEEF, 1'b0);
    reg_write(REG_OBJ_COUNTS, 32'h2235, 1'b0);
    reg_write(REG_OLR_CFG, 32'h100, 1'b0);
    reg_write(REG_ANOMALY_CFG, 32'h1211, 1'b0);
    reg_write(REG_ANOMALY_THR, 32'h40, 1'b0);
    shadow_menu_id   = 16'hBEEF;
    shadow_jet_count = 5;
    shadow_eg_count  = 3;
    shadow_tau_count = 2;
    shadow_lrj_count = 2;
    marker_pending   = 1'b1;
    reg_write(REG_CTRL, 32'h4, 1'b0);
    reg_check(REG_STATUS, 32'h7);
    reg_write(REG_PU_THR, 32'h1, 1'b1);
    reg_write(REG_TAU_CFG, 32'h2, 1'b1);
    reg_write(REG_TAU_ISO, 32'h1, 1'b1);
    reg_write(REG_OBJ_COUNTS, 32'h135, 1'b1);
    reg_write(REG_OBJ_COUNTS, 32'h3235, 1'b1);
    reg_write(REG_LRJ_SUBJET_THR, 32'h1, 1'b1);
    reg_write(REG_LRJ_SEED_THR, 32'h1, 1'b1);
    reg_write(REG_LRJ_THR, 32'h1, 1'b1);
    reg_write(REG_LRJ_CUT, 32'h1, 1'b1);
    reg_write(REG_LRJ_DETA_BASE + 16'h1C, 32'h1, 1'b1);
    reg_write(REG_OOT_CFG, 32'h1, 1'b1);
    reg_write(REG_OOT_THR, 32'h1, 1'b1);
    reg_write(REG_LRJ_MERGE, 32'h1, 1'b1);
    reg_write(REG_ANOMALY_CFG, 32'h1, 1'b1);
    reg_write(REG_ANOMALY_THR, 32'h1, 1'b1);
    reg_write(REG_ANOMALY_OFFSET, 32'h1, 1'b1);
    reg_write(REG_ANOMALY_BIAS_BASE + 16'h3C, 32'h1, 1'b1);
    reg_write(REG_ANOMALY_OUT_BASE + 16'hC, 32'h1, 1'b1);
    reg_write(REG_CTRL, 32'h4, 1'b1);
    apb(1'b1, REG_DETA_BASE + REG_DETA_BANK_STRIDE, 32'h1, 4'hF, data, err);
    expect_equal("write to the bank the shadow selects", err, 1'b1);
    weight_active = 1'b0;
    apb(1'b1, weight_address(1, 3, 5), 32'h1, 4'hF, data, err);
    expect_equal("weight write to the bank the shadow selects", err, 1'b1);
    apb(1'b1, weight_address(0, 3, 5), 32'h1, 4'hF, data, err);
    expect_equal("weight write to the active bank under a switch", err, 1'b1);
    apb(1'b0, weight_address(1, 3, 5), '0, 4'h0, data, err);
    expect_equal("weight read of the bank the shadow selects",
                 {err, data}, {1'b0, weight_model[1][3][5]});
    flight_seen = 0;
    while (switch_xing < 0) begin
      reg_read(REG_STATUS, data);
      if (data[STATUS_MENU_IN_FLIGHT]) flight_seen++;
    end
    wait_cycles(4);
    reg_check(REG_STATUS, 32'hB);
    reg_check(REG_ACTIVE_MENU_ID, 32'h0);
    reg_write(REG_MENU_ID, 32'h1, 1'b1);
    reg_write(REG_TAU_THR, 32'h1, 1'b1);
    reg_write(REG_LRJ_THR, 32'h1, 1'b1);
    reg_write(REG_OBJ_COUNTS, 32'h0235, 1'b1);
    reg_write(REG_OOT_CFG, 32'h2, 1'b1);
    reg_write(REG_OOT_THR, 32'h2, 1'b1);
    reg_write(REG_LRJ_MERGE, 32'h1, 1'b1);
    reg_write(REG_ANOMALY_CFG, 32'h0, 1'b1);
    apb(1'b1, weight_address(1, 0, 0), 32'h1, 4'hF, data, err);
    expect_equal("weight write to the shadow bank in flight", err, 1'b1);
    wait (out_xing == switch_xing && beat_of_frame == FRAME_BEATS);
    wait_cycles(2);
    reg_check(REG_STATUS, 32'h3);
    reg_check(REG_ACTIVE_MENU_ID, 32'hBEEF);
    reg_check(REG_TAU_CFG, 32'h1);
    reg_check(REG_TAU_THR, 32'h0);
    reg_check(REG_OBJ_COUNTS, 32'h2235);
    reg_check(REG_LRJ_SUBJET_THR, 32'h0);
    reg_check(REG_LRJ_SEED_THR, 32'h0);
    reg_check(REG_LRJ_THR, 32'h0);
    reg_check(REG_LRJ_CUT, 32'h0);
    reg_check(REG_LRJ_DETA_BASE + 16'h1C, 32'h0);
    reg_check(REG_OOT_CFG, 32'h0);
    reg_check(REG_OOT_THR, 32'h0);
    reg_check(REG_LRJ_MERGE, 32'h0);
    expect_equal("shadow merge bit after refused writes", menu.shadow.lrj_merge, 1'b0);
    reg_check(REG_ANOMALY_CFG, 32'h1211);
    reg_check(REG_ANOMALY_THR, 32'h40);
    reg_check(REG_ANOMALY_OFFSET, 32'h0);
    reg_check(REG_ANOMALY_BIAS_BASE + 16'h3C, 32'h0);
    reg_check(REG_ANOMALY_OUT_BASE + 16'hC, 32'h0);

    // The unit now uses bank 1, and the other bank takes writes again
    weight_active = 1'b1;
    apb(1'b1, weight_address(0, 2, 9), 32'hCAFE_F00D, 4'hF, data, err);
    expect_equal("weight write to the free bank after the switch", err, 1'b0);
    apb(1'b1, weight_address(1, 2, 9), 32'h1, 4'hF, data, err);
    expect_equal("weight write to the new active bank", err, 1'b1);
    reg_check(weight_address(0, 2, 9), 32'hCAFE_F00D);
    weight_active = 1'b0;
    reg_write(REG_ANOMALY_CFG, 32'h0, 1'b0);
    reg_write(REG_ANOMALY_THR, 32'h0, 1'b0);
    reg_write(REG_OOT_CFG, 32'h2, 1'b0);
    reg_check(REG_OOT_CFG, 32'h2);
    reg_write(REG_OOT_CFG, 32'h0, 1'b0);
    reg_write(REG_LRJ_MERGE, 32'h1, 1'b0);
    reg_check(REG_LRJ_MERGE, 32'h1);
    reg_write(REG_LRJ_MERGE, 32'h0, 1'b0);
    reg_write(REG_OLR_CFG, 32'h0, 1'b0);
  endtask

  // Switch to a new large-radius count and check the frames of each count
  int lrj_walk[5] = '{0, 1, 3, 2, 4};

  task automatic switch_lrj_count(input int count, input int crossings);
    logic [31:0] counts;
    counts = 32'h048C | (32'(count) << 12);
    $display("[%0t] large-radius count %0d by a menu switch", $time, count);
    wait (!marker_pending && (switch_xing < 0 || out_xing > switch_xing));
    reg_write(REG_MENU_ID, 32'(16'hA000 + count), 1'b0);
    reg_write(REG_OBJ_COUNTS, counts, 1'b0);
    shadow_menu_id   = 16'hA000 + 16'(count);
    shadow_jet_count = OUT_JETS;
    shadow_eg_count  = OUT_EGS;
    shadow_tau_count = OUT_TAUS;
    shadow_lrj_count = count;
    marker_pending   = 1'b1;
    reg_write(REG_CTRL, 32'h4, 1'b0);
    wait (!marker_pending);
    wait (out_xing == switch_xing && beat_of_frame == FRAME_BEATS);
    wait_cycles(2);
    reg_check(REG_ACTIVE_MENU_ID, 32'(16'hA000 + count));
    wait_xings(crossings);
  endtask

  task automatic test_lrjets();
    int start_frames;
    start_frames = frames_checked;
    foreach (lrj_walk[step]) begin
      switch_lrj_count(lrj_walk[step], 20);
    end
    expect_equal("frames during the large-radius walk", frames_checked - start_frames >= 20 * 5,
                 1'b1);
  endtask

  // Leave about one crossing in three without a large-radius list, with every slot sent
  task automatic test_lrj_missing(input int crossings);
    int start_frames;
    $display("[%0t] crossings without a large-radius list", $time);

    switch_lrj_count(OUT_LRJETS, 2);
    start_frames = frames_checked;
    lrj_skip_percent = 35;
    wait_xings(crossings);
    lrj_skip_percent = 0;
    wait_xings(OBJ_DELAY_XINGS + 4);

    // Require frames of both kinds
    $display("[%0t] %0d frames without a large-radius list", $time, lrj_skipped_frames);
    expect_equal("frames without a large-radius list", lrj_skipped_frames > 0, 1'b1);
    expect_equal("frames with a large-radius list",
                 frames_checked - start_frames > lrj_skipped_frames, 1'b1);
    expect_equal("crossings without a list left unchecked", lrj_skipped.size(), 0);
  endtask

  // Leave some crossings without their score, or with a score of another tag, and check the
  // frames and ANOMALY_COUNT
  task automatic test_scores(input int crossings);
    int start_frames;
    int start_missing;
    int start_flagged;
    $display("[%0t] anomaly scores, some missing or of another crossing", $time);
    start_frames = frames_checked;
    start_missing = frames_without_score;
    start_flagged = flagged_frames;
    score_skip_percent = 10;
    score_stray_percent = 10;
    wait_xings(crossings);
    score_skip_percent = 0;
    score_stray_percent = 0;
    wait_xings(OBJ_DELAY_XINGS + 4);
    oot_check("ANOMALY_COUNT after the scores");
    $display("[%0t] %0d frames without a score, %0d scores of another crossing, %0d flagged",
             $time, frames_without_score - start_missing, stray_scores,
             flagged_frames - start_flagged);
    expect_equal("frames without a score", frames_without_score > start_missing, 1'b1);
    expect_equal("scores of another crossing", stray_scores > 0, 1'b1);
    expect_equal("frames with the flag", flagged_frames > start_flagged, 1'b1);
    expect_equal("frames with a score", frames_checked - start_frames
                 > frames_without_score - start_missing, 1'b1);
  endtask

  task automatic test_counters();
    logic [31:0] data;
    $display("[%0t] link and strobe counters", $time);
    reg_write(REG_CTRL, 32'h8, 1'b0);
    for (int k = 0; k < LINK_ERR_KINDS; k++) begin
      for (int i = 0; i < NUM_LINKS; i++) begin
        link_err_expected[k][i] = 0;
      end
    end
    strobe_err_expected = 0;
    bc0_err_expected = 0;
    @(negedge clk);
    errors_on = 1'b1;
    wait_cycles(300);
    @(negedge clk);
    errors_on = 1'b0;
    wait_cycles(3);
    for (int k = 0; k < LINK_ERR_KINDS; k++) begin
      for (int i = 0; i < NUM_LINKS; i++) begin
        reg_check(REG_LINK_ERR_BASE + 16'(128 * k + 4 * i), 32'(link_err_expected[k][i]));
      end
    end
    reg_check(REG_STROBE_ERRORS, 32'(strobe_err_expected));
    reg_check(REG_BC0_ERRORS, 32'(bc0_err_expected));
    reg_write(REG_CTRL, 32'h8, 1'b0);
    wait_cycles(2);
    reg_check(REG_STROBE_ERRORS, 32'h0);
    reg_check(REG_LINK_ERR_BASE + 16'h4, 32'h0);
  endtask

  task automatic test_spy();
    logic [31:0] data;
    logic err;
    int target;
    int captured;
    $display("[%0t] tower spy", $time);
    apb(1'b0, REG_SPY_BASE, '0, 4'h0, data, err);
    expect_equal("spy read before any capture", {err, data}, {1'b0, 32'h0});
    apb(1'b0, REG_SPY_TIMING_BASE, '0, 4'h0, data, err);
    expect_equal("SPY_TIMING read before any capture", {err, data}, {1'b0, 32'h0});
    apb(1'b0, REG_SPY_TIMING_BASE + 16'h5C, '0, 4'h0, data, err);
    expect_equal("last SPY_TIMING read before any capture", {err, data}, {1'b0, 32'h0});
    target = xing + 3;
    reg_write(REG_SPY_BCID, 32'(target % ORBIT_LENGTH_RESET), 1'b0);
    reg_write(REG_CTRL, 32'h10, 1'b0);
    reg_read(REG_STATUS, data);
    expect_equal("spy armed", data[STATUS_SPY_ARMED], 1'b1);
    apb(1'b0, REG_SPY_BASE + 16'h10, '0, 4'h0, data, err);
    expect_equal("spy read while armed", err, 1'b1);
    apb(1'b0, REG_SPY_TIMING_BASE + 16'h8, '0, 4'h0, data, err);
    expect_equal("SPY_TIMING read while armed", err, 1'b1);
    apb(1'b1, REG_SPY_BASE + 16'h10, 32'h0, 4'hF, data, err);
    expect_equal("spy write", err, 1'b1);
    do begin
      reg_read(REG_STATUS, data);
    end while (!data[STATUS_SPY_DONE]);
    expect_equal("spy no longer armed", data[STATUS_SPY_ARMED], 1'b0);
    captured = target;
    for (int r = 0; r < NUM_ROWS; r++) begin
      for (int w = 0; w < 12; w++) begin
        apb(1'b0, REG_SPY_BASE + 16'(4 * (12 * r + w)), '0, 4'h0, data, err);
        if (last_wait > MAX_SPY_WAIT) fail("spy read too slow");
        expect_equal(
            $sformatf("spy row %0d word %0d", r, w), {err, data}, {
            1'b0, raw_sent[raw_key(captured, r, 2*w+1)], raw_sent[raw_key(captured, r, 2*w)]});
      end
    end
    for (int c = 0; c < NUM_COLS; c++) begin
      logic [31:0] want;
      for (int r = 0; r < NUM_ROWS; r++) begin
        want[r] = timing_sent[raw_key(captured, r, c)];
      end
      apb(1'b0, REG_SPY_TIMING_BASE + 16'(4 * c), '0, 4'h0, data, err);
      if (last_wait > MAX_SPY_WAIT) fail("SPY_TIMING read too slow");
      expect_equal($sformatf("SPY_TIMING[%0d]", c), {err, data}, {1'b0, want});
    end
    apb(1'b1, REG_SPY_TIMING_BASE, 32'h0, 4'hF, data, err);
    expect_equal("SPY_TIMING write", err, 1'b1);
    apb(1'b0, REG_SPY_TIMING_BASE + 16'h60, '0, 4'h0, data, err);
    expect_equal("spy read past the end", {err, data}, {1'b1, 32'h0});
    apb(1'b0, REG_SPY_BASE + 16'h7FC, '0, 4'h0, data, err);
    expect_equal("spy read at the end of the window", err, 1'b1);
  endtask

  task automatic oot_check(input string what);
    logic [31:0] data;
    reg_read(REG_OOT_REJECTED, data);
    expect_equal(what, data, 32'(oot_at_setup));
    reg_read(REG_MERGE_LOW_ABSENT, data);
    expect_equal({what, ", MERGE_LOW_ABSENT"}, data, 32'(absent_at_setup[SIDE_LOW]));
    reg_read(REG_MERGE_HIGH_ABSENT, data);
    expect_equal({what, ", MERGE_HIGH_ABSENT"}, data, 32'(absent_at_setup[SIDE_HIGH]));
    reg_read(REG_ANOMALY_COUNT, data);
    expect_equal({what, ", ANOMALY_COUNT"}, data, 32'(anomaly_at_setup));
  endtask

  // Clear the counters with the access phase offset cycles from a beat 9 that rejects towers and
  // has a side absent
  task automatic clear_near_monitor(input int offset);
    logic [31:0] data;
    int amount;
    logic [LRM_SIDES-1:0] absent;
    int found;
    amount = 0;
    absent = '0;
    for (int attempt = 0; attempt < 24 && (amount == 0 || absent == '0); attempt++) begin
      wait_xings(1);
      while (phase != (monitor_phase + offset - 2 + 2 * XING_CYCLES) % XING_CYCLES) begin
        @(negedge clk);
      end
      reg_write(REG_CTRL, 32'(1 << CTRL_COUNTER_CLEAR), 1'b0);
      wait_cycles(2);
      found = -1;
      foreach (monitor_cycles[index]) begin
        if (monitor_cycles[index] == clear_cycles[$] - offset) found = index;
      end
      if (found < 0) begin
        fail($sformatf("no beat 9 %0d cycles from the clear in cycle %0d", offset, clear_cycles[$]));
        return;
      end
      amount = monitor_amounts[found];
      absent = LRM_SIDES'(monitor_absent[found]);
    end
    if (amount == 0 || absent == '0) begin
      fail("no frame with rejected towers and an absent side next to the clear");
    end
    reg_read(REG_OOT_REJECTED, data);
    expect_equal($sformatf("OOT_REJECTED with a clear %0d cycles from beat 9", offset), data,
                 offset < 0 ? 32'(amount) : 32'h0);
    expect_equal("OOT_REJECTED against the model", data, 32'(oot_at_setup));
    reg_read(REG_MERGE_LOW_ABSENT, data);
    expect_equal($sformatf("MERGE_LOW_ABSENT with a clear %0d cycles from beat 9", offset), data,
                 offset < 0 ? 32'(absent[SIDE_LOW]) : 32'h0);
    expect_equal("MERGE_LOW_ABSENT against the model", data, 32'(absent_at_setup[SIDE_LOW]));
    reg_read(REG_MERGE_HIGH_ABSENT, data);
    expect_equal($sformatf("MERGE_HIGH_ABSENT with a clear %0d cycles from beat 9", offset), data,
                 offset < 0 ? 32'(absent[SIDE_HIGH]) : 32'h0);
    expect_equal("MERGE_HIGH_ABSENT against the model", data, 32'(absent_at_setup[SIDE_HIGH]));
  endtask

  task automatic test_oot_counter();
    $display("[%0t] OOT_REJECTED and COUNTER_CLEAR", $time);
    wait_xings(5);
    oot_check("OOT_REJECTED after running");
    for (int offset = -1; offset <= 1; offset++) begin
      clear_near_monitor(offset);
    end
    wait_xings(7);
    oot_check("OOT_REJECTED after the clears");
    expect_equal("frames with beat 9", oot_frames > 0, 1'b1);
    expect_equal("frames with each side absent",
                 absent_frames[SIDE_LOW] > 0 && absent_frames[SIDE_HIGH] > 0, 1'b1);
  endtask

  task automatic send_l1a_at(input int at_phase);
    while (phase != at_phase) @(negedge clk);
    l1a = 1'b1;
    @(negedge clk);
    l1a = 1'b0;
  endtask

  task automatic test_readout(input int accepts, input int ready_percent);
    $display("[%0t] readout of %0d accepts, ready %0d%%", $time, accepts, ready_percent);
    for (int n = 0; n < accepts; n++) begin
      send_l1a_at($urandom_range(0, XING_CYCLES - 1));
      if ($urandom_range(0, 7) == 0) begin
        while (phase != XING_CYCLES - 1) @(negedge clk);
        if ($urandom_range(0, 1) == 0) begin
          send_l1a_at(XING_CYCLES - 1);
        end
      end
      repeat ($urandom_range(
          0, 25
      )) begin
        @(negedge clk);
      end
    end
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((expected_events.size() != 0 || occupancy != 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) fail("events never left the stream");
  endtask

  // Random ready on the stream
  int ready_percent = 100;
  always @(negedge clk) begin
    m_axis_tready <= $urandom_range(1, 100) <= ready_percent;
  end

  task automatic test_full();
    logic [31:0] data;
    $display("[%0t] derandomizer full and dropped flag", $time);
    ready_percent = 0;
    for (int n = 0; n < DERAND_EVENTS + 3; n++) begin
      send_l1a_at(2);
    end
    wait_cycles(3);
    expect_equal("busy when full", busy, 1'b1);
    reg_read(REG_STATUS, data);
    expect_equal("status busy", data[STATUS_BUSY], 1'b1);
    ready_percent = 100;
    drain();
    send_l1a_at(4);
    wait_cycles(40);
    drain();
    wait_cycles(4);
    expect_equal("busy when empty", busy, 1'b0);
    reg_check(REG_L1A_DROPPED, 32'(accepts_dropped));
  endtask

  // Point an accept at a slot whose next frame starts lead cycles after the l1a, as after a
  // resync while the frames of earlier crossings are still to come
  task automatic accept_before_write(input int lead);
    int target;
    longint start;
    target = last_sof_xing + 3;
    start  = last_sof_cycle + 3 * XING_CYCLES;
    $display("[%0t] accept %0d cycles before the frame of crossing %0d, slot %0d, %s", $time,
             lead, target, target % LATBUF_XINGS,
             target < LATBUF_XINGS ? "never written" : "written before");
    while (cycle != start - lead) @(negedge clk);
    seq_shift = SEQ_W'(target - xing + l1_latency);
    l1a = 1'b1;
    @(negedge clk);
    l1a = 1'b0;
    wait_xings(3);
  endtask

  // Hit slots while their first frame is written, then again once every slot holds a frame
  task automatic test_accept_write();
    $display("[%0t] accepts 1 to 12 cycles before their slot is written", $time);
    for (int lead = 1; lead <= 8; lead++) begin
      accept_before_write(lead);
    end
    while (last_sof_xing < LATBUF_XINGS + 2) @(negedge clk);
    for (int lead = 1; lead <= 12; lead++) begin
      accept_before_write(lead);
    end
    drain();
    expect_equal("events of the write case", 128'(events_checked), 128'(accepts_taken));
  endtask

  // Send two accepts exactly 256 crossings apart, whose sequence numbers are the same
  task automatic test_accept_wrap();
    int first;
    $display("[%0t] two accepts 256 crossings apart", $time);
    drain();
    send_l1a_at(3);
    first = xing;
    wait_cycles(4);
    drain();
    while (xing != first + 256) @(negedge clk);
    send_l1a_at(3);
    wait_cycles(4);
    drain();
    expect_equal("accepts dropped", 128'(accepts_dropped), 128'(0));
  endtask

  initial begin
    int crossings;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 300;
    $display("tb_readout: test %s", test_name);
    ctrl.menu_marker_sent = 1'b0;
    ctrl.link_err = '0;
    ctrl.strobe_err = 1'b0;
    ctrl.bc0_err = 1'b0;
    objects.sb = '0;
    lrjets.sb = '0;
    sums.sb = '0;
    raw.sb = '0;
    table_access.ack = 1'b0;
    table_access.rdata = '0;
    weight_access.ack = 1'b0;
    weight_access.rdata = '0;
    score.sb = '0;
    score.result = '0;
    wait_cycles(3);
    expect_equal("busy in reset", busy, 1'b1);
    expect_equal("pready in reset", {pready, pslverr, prdata}, '0);
    expect_equal("stream in reset", {m_axis_tvalid, m_axis_tlast, m_axis_tdata}, '0);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
    expect_equal("busy after reset", busy, 1'b0);
    test_reset_values();
    reg_check(REG_BUSY_CYCLES, 32'h0);
    @(negedge clk);
    running = 1'b1;
    if (test_name == "all" || test_name == "regs") begin
      test_registers();
      test_ctrl();
      test_table();
      test_weights();
      test_counters();
    end
    wait_xings(L1_LATENCY_RESET + 2);
    if (test_name == "all" || test_name == "readout") begin
      test_readout(crossings / 10, 100);
      drain();
      ready_percent = 40;
      test_readout(crossings / 10, 40);
      drain();
      ready_percent = 100;
      test_full();
    end
    if (test_name == "all" || test_name == "switch") begin
      test_switch();
      test_readout(10, 100);
      drain();
    end
    if (test_name == "all" || test_name == "spy") begin
      test_spy();
    end
    if (test_name == "all" || test_name == "oot") begin
      test_oot_counter();
    end
    if (test_name == "all" || test_name == "lrjets") begin
      test_lrjets();
    end
    if (test_name == "accept_write") begin
      test_accept_write();
    end
    if (test_name == "accept_wrap") begin
      test_accept_wrap();
    end
    if (test_name == "lrj_missing") begin
      test_lrj_missing(crossings);
    end
    if (test_name == "all" || test_name == "scores") begin
      test_scores(test_name == "all" ? 60 : crossings);
    end
    reg_check(REG_L1A_COUNT, 32'(accepts_received));
    reg_check(REG_EVENT_COUNT, 32'(accepts_taken));
    reg_check(REG_L1A_DROPPED, 32'(accepts_dropped));
    oot_check("OOT_REJECTED at the end");
    $display("checks %0d, frames %0d, events %0d, accepts %0d, dropped %0d, large-radius lists %0d",
             check_count, frames_checked, events_checked, accepts_received, accepts_dropped,
             lrj_lists_sent);
    $display("beat 9 frames %0d, OOT_REJECTED %0d, low side absent %0d, high side absent %0d",
             oot_frames, oot_expected, absent_frames[SIDE_LOW], absent_frames[SIDE_HIGH]);
    $display("flagged frames %0d, frames without a score %0d, weight accesses %0d",
             flagged_frames, frames_without_score, weight_accesses);
    if (frames_checked == 0) fail("no frame checked");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
