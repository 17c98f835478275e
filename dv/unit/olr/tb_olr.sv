// Overlap removal unit testbench

module tb_olr;
  import ery_pkg::*;

  localparam int BANKS = 2;
  localparam int TABLE_BYTES = NUM_ROWS;
  localparam int ROW_WORDS = DETA_RAM_W / APB_DATA_W;
  localparam int ACK_LIMIT = 24;
  localparam int WATCHDOG_CYCLES = 200000;

  typedef jet_t [JET_SORT_K-1:0] jet_list_t;
  typedef eg_t [EG_SORT_K-1:0] eg_list_t;
  typedef jet_t [OUT_JETS-1:0] jet_out_t;
  typedef eg_t [OUT_EGS-1:0] eg_out_t;

  typedef struct {
    int cycle;
    sideband_t sb;
    jet_out_t jets;
    eg_out_t egs;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   crossings_sent = 0;
  int   crossings_checked = 0;

  ery_menu_if menu ();
  ery_sorted_if #(
      .K(JET_SORT_K),
      .ITEM_W(JET_W)
  ) jet_sorted ();
  ery_sorted_if #(
      .K(EG_SORT_K),
      .ITEM_W(EG_W)
  ) eg_sorted ();
  ery_ram_access_if #(
      .ROW_INDEX_W (ETA_W),
      .WORD_INDEX_W(DETA_WORD_W)
  ) table_access ();
  ery_olr_if objects ();

  ery_olr u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu.unit),
      .jets(jet_sorted.dst),
      .egs(eg_sorted.dst),
      .table_access(table_access.owner),
      .objects(objects.src)
  );

  always #5 clk = ~clk;

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  // Count cycles for the schedule
  always @(posedge clk) cycle <= cycle + 1;

  // Reference model of the table and the active menu
  logic [DETA2_W-1:0] table_model[BANKS][NUM_ROWS][TABLE_BYTES];
  menu_t model_active;
  menu_t next_shadow;
  expected_t expected_queue[$];

  // Statistics that show each case did what it was built for
  int jets_removed = 0;
  int egs_removed = 0;
  int matches_on_cut = 0;
  int table_reads = 0;
  int table_writes = 0;
  int racing_ops = 0;
  int worst_ack = 0;

  function automatic bit qualifies(eg_t eg, menu_t m);
    if (!eg.valid) return 1'b0;
    if (m.olr_qual_et && eg.et < m.olr_eg_min_et) return 1'b0;
    if (m.olr_qual_iso && !eg.iso) return 1'b0;
    if (m.olr_qual_hoe && !eg.hoe) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int distance(eg_t eg, jet_t jet, menu_t m);
    int dphi;
    dphi = int'(eg.phi) - int'(jet.phi);
    if (dphi < 0) dphi = -dphi;
    return int'(table_model[m.olr_bank][eg.eta][jet.eta]) + int'(m.dphi2[dphi]);
  endfunction

  function automatic bit pair_matches(eg_t eg, jet_t jet, menu_t m);
    return m.olr_enable && qualifies(eg, m) && jet.valid && distance(eg, jet, m) <= int'(m.olr_cut);
  endfunction

  task automatic model_crossing(input jet_list_t jets, input eg_list_t egs, input menu_t m,
                                output jet_out_t jets_out, output eg_out_t egs_out);
    int jet_slot;
    int eg_slot;
    int jet_limit;
    int eg_limit;
    jets_out  = '0;
    egs_out   = '0;
    jet_slot  = 0;
    eg_slot   = 0;
    jet_limit = int'(m.jet_count) < OUT_JETS ? int'(m.jet_count) : OUT_JETS;
    eg_limit  = int'(m.eg_count) < OUT_EGS ? int'(m.eg_count) : OUT_EGS;
    for (int j = 0; j < JET_SORT_K; j++) begin
      bit removed;
      removed = 1'b0;
      if (!m.olr_jet_priority) begin
        for (int e = 0; e < EG_SORT_K; e++) begin
          if (pair_matches(egs[e], jets[j], m)) begin
            removed = 1'b1;
            if (distance(egs[e], jets[j], m) == int'(m.olr_cut)) matches_on_cut++;
          end
        end
      end
      if (jets[j].valid && removed) jets_removed++;
      if (jets[j].valid && !removed) begin
        if (jet_slot < jet_limit) jets_out[jet_slot] = jets[j];
        jet_slot++;
      end
    end
    for (int e = 0; e < EG_SORT_K; e++) begin
      bit removed;
      removed = 1'b0;
      if (m.olr_jet_priority) begin
        for (int j = 0; j < JET_SORT_K; j++) begin
          if (pair_matches(egs[e], jets[j], m)) begin
            removed = 1'b1;
            if (distance(egs[e], jets[j], m) == int'(m.olr_cut)) matches_on_cut++;
          end
        end
      end
      if (egs[e].valid && removed) egs_removed++;
      if (egs[e].valid && !removed) begin
        if (eg_slot < eg_limit) egs_out[eg_slot] = egs[e];
        eg_slot++;
      end
    end
  endtask

  // Crossing driver: one slot every ten cycles. The e/gamma list goes out in the slot and
  // the jet list EG_LIST_WAIT cycles later, as the sorters present them in the block.
  typedef struct {
    int cycle;
    sideband_t sb;
    jet_list_t jets;
    bit switch_menu;
    menu_t shadow;
  } jet_beat_t;

  int next_slot = 0;
  jet_beat_t jet_queue[$];

  task automatic send_crossing(input jet_list_t jets, input eg_list_t egs, input bit switch_menu,
                               input menu_t shadow_value, input int gap = 0);
    expected_t expected;
    jet_beat_t beat;
    if (next_slot < cycle + 2) next_slot = cycle + 2;
    next_slot += gap;
    while (cycle < next_slot - 1) @(negedge clk);
    @(negedge clk);
    if (switch_menu) model_active = shadow_value;
    expected.cycle = cycle + EG_LIST_WAIT + OLR_DEPTH;
    expected.sb = '0;
    expected.sb.valid = 1'b1;
    expected.sb.group = GROUP_W'(NUM_GROUPS - 1);
    expected.sb.bcid = BCID_W'(crossings_sent * 7 + 1);
    expected.sb.seq = SEQ_W'(crossings_sent);
    expected.sb.bad_links = NUM_LINKS'($urandom);
    expected.sb.menu_switch = switch_menu;
    model_crossing(jets, egs, model_active, expected.jets, expected.egs);
    expected_queue.push_back(expected);
    beat.cycle = cycle + EG_LIST_WAIT;
    beat.sb = expected.sb;
    beat.jets = jets;
    beat.switch_menu = switch_menu;
    beat.shadow = shadow_value;
    jet_queue.push_back(beat);
    eg_sorted.sb <= expected.sb;
    eg_sorted.item <= egs;
    for (int k = 0; k < EG_SORT_K; k++) eg_sorted.key[k] <= KEY_W'($urandom);
    @(negedge clk);
    eg_sorted.sb <= '0;
    eg_sorted.item <= '0;
    crossings_sent++;
    next_slot = cycle + XING_CYCLES - 1;
  endtask

  // Jet lists, and the shadow menu that their marker loads, in their own cycle
  always @(negedge clk) begin
    if (jet_queue.size() > 0 && jet_queue[0].cycle == cycle) begin
      jet_beat_t beat;
      beat = jet_queue.pop_front();
      if (beat.switch_menu) menu.shadow <= beat.shadow;
      jet_sorted.sb <= beat.sb;
      jet_sorted.item <= beat.jets;
      for (int k = 0; k < JET_SORT_K; k++) jet_sorted.key[k] <= KEY_W'($urandom);
    end else begin
      jet_sorted.sb <= '0;
      jet_sorted.item <= '0;
    end
  end

  // Output monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (expected_queue.size() > 0 && expected_queue[0].cycle == cycle) begin
        expected_t expected;
        expected = expected_queue.pop_front();
        crossings_checked++;
        if (objects.sb !== expected.sb) begin
          errors++;
          $error("crossing %0d: sideband %h, expected %h", expected.sb.seq, objects.sb,
                 expected.sb);
        end
        for (int k = 0; k < OUT_JETS; k++) begin
          if (objects.jets[k] !== expected.jets[k]) begin
            errors++;
            $error("crossing %0d: jet slot %0d is %h, expected %h", expected.sb.seq, k,
                   objects.jets[k], expected.jets[k]);
          end
        end
        for (int k = 0; k < OUT_EGS; k++) begin
          if (objects.egs[k] !== expected.egs[k]) begin
            errors++;
            $error("crossing %0d: e/gamma slot %0d is %h, expected %h", expected.sb.seq, k,
                   objects.egs[k], expected.egs[k]);
          end
        end
      end else if (objects.sb.valid !== 1'b0) begin
        errors++;
        $error("output valid in cycle %0d without a crossing due", cycle);
      end else if (objects.jets !== '0 || objects.egs !== '0) begin
        errors++;
        $error("output slots not zero in cycle %0d", cycle);
      end
    end
  end

  // Register-file side of the table
  logic table_busy = 1'b0;

  task automatic table_op(input bit write, input bit bank, input int row, input int word,
                          input logic [APB_DATA_W-1:0] wdata, input logic [APB_STRB_W-1:0] wstrb);
    int start;
    int waited;
    bit raced;
    logic [APB_DATA_W-1:0] expected_word;
    while (table_busy) @(negedge clk);
    table_busy = 1'b1;
    @(negedge clk);
    table_access.req   <= 1'b1;
    table_access.write <= write;
    table_access.bank  <= bank;
    table_access.row   <= ETA_W'(row);
    table_access.word  <= 3'(word);
    table_access.wdata <= wdata;
    table_access.wstrb <= wstrb;
    start = cycle;
    raced = 1'b0;
    do begin
      @(negedge clk);
      if (expected_queue.size() > 0) raced = 1'b1;
    end while (table_access.ack !== 1'b1 && cycle - start <= ACK_LIMIT + 4);
    waited = cycle - start;
    if (waited > worst_ack) worst_ack = waited;
    if (table_access.ack !== 1'b1 || waited > ACK_LIMIT) begin
      errors++;
      $error("table %s bank %0d row %0d word %0d: acknowledged after %0d cycles",
             write ? "write" : "read", bank, row, word, waited);
    end
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      expected_word[8*lane+:8] = table_model[bank][row][4*word+lane];
    end
    if (write) begin
      for (int lane = 0; lane < APB_STRB_W; lane++) begin
        if (wstrb[lane]) table_model[bank][row][4*word+lane] = wdata[8*lane+:8];
      end
      table_writes++;
    end else begin
      table_reads++;
      if (table_access.rdata !== expected_word) begin
        errors++;
        $error("table read bank %0d row %0d word %0d: %h, expected %h", bank, row, word,
               table_access.rdata, expected_word);
      end
    end
    if (raced) racing_ops++;

    // Hold the request through the acknowledge cycle
    @(negedge clk);
    table_access.req   <= 1'b0;
    table_access.write <= 1'b0;
    table_access.wdata <= '0;
    table_access.wstrb <= '0;
    table_busy = 1'b0;
  endtask

  task automatic fill_bank(input bit bank, input int mode);
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int word = 0; word < ROW_WORDS; word++) begin
        logic [APB_DATA_W-1:0] value;
        value = $urandom;
        if (mode == 1) begin
          for (int lane = 0; lane < APB_STRB_W; lane++) begin
            int gap;
            gap = row - (4 * word + lane);
            value[8*lane+:8] = 8'(gap * gap < 255 ? gap * gap : 255);
          end
        end
        table_op(1'b1, bank, row, word, value, '1);
      end
    end
  endtask

  // Switch to bank 1 and let its first crossing leave the matrix
  task automatic select_first_bank();
    jet_list_t jets;
    eg_list_t egs;
    menu_t m;
    m = base_menu();
    m.olr_bank = 1'b1;
    random_lists(jets, egs, JET_SORT_K, EG_SORT_K);
    send_crossing(jets, egs, 1'b1, m);
    repeat (OLR_DEPTH + 8) @(negedge clk);
  endtask

  // Background traffic to the bank that no crossing uses
  bit traffic_on = 1'b0;
  bit traffic_bank = 1'b1;

  initial begin
    forever begin
      @(negedge clk);
      if (traffic_on) begin
        int row;
        int word;
        row  = $urandom_range(0, NUM_ROWS - 1);
        word = $urandom_range(0, ROW_WORDS - 1);
        if ($urandom_range(0, 1) == 0) begin
          table_op(1'b1, traffic_bank, row, word, $urandom, APB_STRB_W'($urandom_range(1, 15)));
        end else begin
          table_op(1'b0, $urandom_range(0, 1), row, word, '0, '0);
        end
      end
    end
  end

  // Object builders
  function automatic jet_t make_jet(int eta, int phi, int et);
    jet_t jet;
    jet = '0;
    jet.valid = 1'b1;
    jet.eta = ETA_W'(eta);
    jet.phi = PHI_W'(phi);
    jet.et = WSUM_W'(et);
    jet.sat = et[0];
    return jet;
  endfunction

  function automatic eg_t make_eg(int eta, int phi, int et, bit iso, bit hoe);
    eg_t eg;
    eg = '0;
    eg.valid = 1'b1;
    eg.eta = ETA_W'(eta);
    eg.phi = PHI_W'(phi);
    eg.et = EG_ET_W'(et);
    eg.iso = iso;
    eg.hoe = hoe;
    eg.sat = et[1];
    return eg;
  endfunction

  function automatic menu_t base_menu();
    menu_t m;
    m = MENU_RESET;
    m.menu_id = 16'(crossings_sent);
    m.olr_enable = 1'b1;
    m.olr_cut = DR2_W'(20);
    m.olr_bank = model_active.olr_bank;
    for (int d = 0; d < CORE_COLS; d++) m.dphi2[d] = DPHI2_W'(d * d < 255 ? d * d : 255);
    return m;
  endfunction

  task automatic random_lists(output jet_list_t jets, output eg_list_t egs, input int jet_valid,
                              input int eg_valid);
    jets = '0;
    egs  = '0;
    for (int j = 0; j < jet_valid; j++) begin
      jets[j] = make_jet($urandom_range(0, 31), $urandom_range(0, 15), $urandom_range(1, 2000000));
    end
    for (int e = 0; e < eg_valid; e++) begin
      egs[e] = make_eg(
          $urandom_range(
              0, 31
          ),
          $urandom_range(
              0, 15
          ),
          $urandom_range(
              1, 16000
          ),
          $urandom_range(
              0, 1
          ),
          $urandom_range(
              0, 1)
      );
    end
  endtask

  function automatic menu_t random_menu();
    menu_t m;
    m = base_menu();
    m.olr_enable = $urandom_range(0, 7) != 0;
    m.olr_jet_priority = $urandom_range(0, 1);
    m.olr_qual_et = $urandom_range(0, 1);
    m.olr_qual_iso = $urandom_range(0, 1);
    m.olr_qual_hoe = $urandom_range(0, 1);
    m.olr_eg_min_et = EG_ET_W'($urandom_range(0, 16000));
    m.olr_cut = DR2_W'($urandom_range(0, 511));
    for (int d = 0; d < CORE_COLS; d++) m.dphi2[d] = DPHI2_W'($urandom);
    m.jet_count = OBJ_COUNT_W'($urandom_range(0, OUT_JETS));
    m.eg_count  = OBJ_COUNT_W'($urandom_range(0, OUT_EGS));
    return m;
  endfunction

  // Directed cases
  task automatic case_cut_boundary();
    jet_list_t jets;
    eg_list_t egs;
    menu_t m;
    int dr2;
    $display("case: e/gamma on, inside and outside the cut");
    jets = '0;
    egs = '0;
    egs[0] = make_eg(10, 5, 300, 1, 1);
    jets[0] = make_jet(12, 7, 5000);
    jets[1] = make_jet(25, 0, 4000);
    jets[2] = make_jet(10, 5, 3000);
    for (int step = -1; step <= 1; step++) begin
      m = base_menu();
      dr2 = distance(egs[0], jets[0], m);
      m.olr_cut = DR2_W'(dr2 + step);
      send_crossing(jets, egs, 1'b1, m);
    end
  endtask

  task automatic case_policies();
    jet_list_t jets;
    eg_list_t egs;
    menu_t m;
    $display("case: every removal policy and qualification test");
    jets = '0;
    egs = '0;
    egs[0] = make_eg(8, 3, 100, 0, 0);
    egs[1] = make_eg(8, 9, 900, 1, 0);
    egs[2] = make_eg(20, 3, 900, 0, 1);
    egs[3] = make_eg(20, 9, 900, 1, 1);
    jets[0] = make_jet(8, 3, 9000);
    jets[1] = make_jet(8, 9, 8000);
    jets[2] = make_jet(20, 3, 7000);
    jets[3] = make_jet(20, 9, 6000);
    jets[4] = make_jet(30, 15, 5000);
    for (int policy = 0; policy < 16; policy++) begin
      m = base_menu();
      m.olr_cut = DR2_W'(0);
      m.olr_enable = policy != 0;
      m.olr_jet_priority = policy >= 8;
      m.olr_qual_et = policy[0];
      m.olr_qual_iso = policy[1];
      m.olr_qual_hoe = policy[2];
      m.olr_eg_min_et = EG_ET_W'(500);
      send_crossing(jets, egs, 1'b1, m);
    end
  endtask

  task automatic case_shared_jet();
    jet_list_t jets;
    eg_list_t egs;
    menu_t m;
    $display("case: several e/gamma on one jet, and a jet near non-qualifying e/gamma only");
    jets = '0;
    egs = '0;
    jets[0] = make_jet(16, 8, 9000);
    jets[1] = make_jet(3, 2, 8000);
    egs[0] = make_eg(16, 8, 900, 1, 1);
    egs[1] = make_eg(17, 9, 800, 1, 1);
    egs[2] = make_eg(16, 7, 700, 1, 1);
    egs[3] = make_eg(3, 2, 600, 0, 1);
    egs[4] = make_eg(4, 2, 50, 1, 1);
    m = base_menu();
    m.olr_cut = DR2_W'(3);
    m.olr_qual_iso = 1'b1;
    m.olr_qual_et = 1'b1;
    m.olr_eg_min_et = EG_ET_W'(100);
    send_crossing(jets, egs, 1'b1, m);
    m.olr_jet_priority = 1'b1;
    send_crossing(jets, egs, 1'b1, m);
  endtask

  task automatic case_partial_lists();
    jet_list_t jets;
    eg_list_t egs;
    menu_t m;
    $display("case: short lists and small object counts");
    m = base_menu();
    m.olr_cut = DR2_W'(60);
    for (int n = 0; n < 6; n++) begin
      random_lists(jets, egs, $urandom_range(0, JET_SORT_K), $urandom_range(0, EG_SORT_K));
      m.jet_count = OBJ_COUNT_W'(n == 0 ? 0 : $urandom_range(1, OUT_JETS - 1));
      m.eg_count  = OBJ_COUNT_W'(n == 0 ? 0 : $urandom_range(1, OUT_EGS - 1));
      send_crossing(jets, egs, 1'b1, m);
      send_crossing(jets, egs, 1'b0, m);
    end
  endtask

  task automatic case_random(input int count);
    jet_list_t jets;
    eg_list_t egs;
    menu_t m;
    $display("case: %0d random crossings back to back with table traffic", count);
    m = base_menu();
    traffic_bank = !model_active.olr_bank;
    traffic_on = 1'b1;
    for (int n = 0; n < count; n++) begin
      bit switch_menu;
      switch_menu = $urandom_range(0, 3) == 0;
      if (switch_menu) m = random_menu();
      random_lists(jets, egs, $urandom_range(0, 3) == 0 ? $urandom_range(0, JET_SORT_K
                   ) : JET_SORT_K, $urandom_range(0, 3) == 0 ? $urandom_range(0, EG_SORT_K
                   ) : EG_SORT_K);
      // Cluster the objects so that pairs fall on both sides of the cut
      for (int e = 0; e < EG_SORT_K; e++) begin
        if (egs[e].valid && $urandom_range(0, 1) == 0) begin
          int j;
          j = $urandom_range(0, JET_SORT_K - 1);
          egs[e].eta = jets[j].eta;
          egs[e].phi = jets[j].phi;
        end
      end
      send_crossing(jets, egs, switch_menu, m, $urandom_range(0, 9) == 0 ? $urandom_range(1, 30
                    ) : 0);
      if (n % 50 == 49) $display("  %0d crossings sent", n + 1);
    end
    traffic_on = 1'b0;
  endtask

  task automatic case_bank_switch();
    jet_list_t jets;
    eg_list_t egs;
    menu_t m;
    bit new_bank;
    $display("case: delta-eta bank changed on the marker");
    new_bank   = !model_active.olr_bank;
    traffic_on = 1'b0;
    while (table_busy) @(negedge clk);
    fork
      fill_bank(new_bank, 0);
      begin
        m = base_menu();
        m.olr_cut = DR2_W'(200);
        for (int n = 0; n < 8; n++) begin
          random_lists(jets, egs, JET_SORT_K, EG_SORT_K);
          send_crossing(jets, egs, n == 0, m);
        end
      end
    join
    m = base_menu();
    m.olr_cut = DR2_W'(200);
    m.olr_bank = new_bank;
    for (int n = 0; n < 4; n++) begin
      random_lists(jets, egs, JET_SORT_K, EG_SORT_K);
      send_crossing(jets, egs, n == 0, m);
    end
    traffic_bank = !new_bank;
    traffic_on   = 1'b1;
    for (int n = 0; n < 20; n++) begin
      random_lists(jets, egs, JET_SORT_K, EG_SORT_K);
      send_crossing(jets, egs, 1'b0, m);
    end
    traffic_on = 1'b0;
  endtask

  // Sequence
  initial begin
    int random_count;
    if (!$value$plusargs("crossings=%d", random_count)) random_count = 200;
    menu.shadow = MENU_RESET;
    model_active = MENU_RESET;
    jet_sorted.sb = '0;
    jet_sorted.key = '0;
    jet_sorted.item = '0;
    eg_sorted.sb = '0;
    eg_sorted.key = '0;
    eg_sorted.item = '0;
    table_access.req = 1'b0;
    table_access.write = 1'b0;
    table_access.bank = 1'b0;
    table_access.row = '0;
    table_access.word = '0;
    table_access.wdata = '0;
    table_access.wstrb = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if (table_access.active_bank !== 1'b0) begin
      errors++;
      $error("active bank after reset is %b", table_access.active_bank);
    end

    // Fill bank 1 and select it before filling bank 0, because the active bank takes no writes
    $display("filling both delta-eta banks");
    fill_bank(1'b1, 1);
    select_first_bank();
    fill_bank(1'b0, 0);
    for (int n = 0; n < 32; n++) begin
      table_op(1'b0, $urandom_range(0, 1), $urandom_range(0, 31), $urandom_range(0, 7), '0, '0);
    end

    case_cut_boundary();
    case_policies();
    case_shared_jet();
    case_partial_lists();
    case_bank_switch();
    case_random(random_count);
    case_bank_switch();

    repeat (OLR_DEPTH + 40) @(negedge clk);
    while (table_busy) @(negedge clk);

    $display(
        "crossings sent %0d, checked %0d; jets removed %0d, e/gamma removed %0d, on the cut %0d",
        crossings_sent, crossings_checked, jets_removed, egs_removed, matches_on_cut);
    $display("table reads %0d, writes %0d, racing the matrix %0d, slowest acknowledge %0d cycles",
             table_reads, table_writes, racing_ops, worst_ack);
    if (crossings_checked != crossings_sent || expected_queue.size() != 0) begin
      errors++;
      $error("%0d crossings sent but %0d checked", crossings_sent, crossings_checked);
    end
    if (jets_removed == 0 || egs_removed == 0 || matches_on_cut == 0 || racing_ops == 0) begin
      errors++;
      $error("a case did not exercise what it was built for");
    end
    if (table_access.active_bank !== model_active.olr_bank) begin
      errors++;
      $error("active bank %b, expected %b", table_access.active_bank, model_active.olr_bank);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
