// Large-radius entry unit testbench

module tb_lrjet;
  import ery_pkg::*;

  localparam int JETS = OUT_JETS;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int ET_FULL = (1 << WSUM_W) - 1;
  localparam int TABLE_FULL = (1 << DETA2_W) - 1;
  localparam int CUT_FULL = (1 << DR2_W) - 1;

  typedef jet_t [JETS-1:0] jets_t;
  typedef lrpiece_t [JETS-1:0] entries_t;

  typedef struct {
    int        cycle;
    sideband_t sb;
    entries_t  entries;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   crossings_sent = 0;
  int   crossings_checked = 0;

  ery_menu_if menu ();
  ery_olr_if objects ();
  ery_lrpiece_if pieces ();

  ery_lrjet u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu.unit),
      .objects(objects.dst),
      .pieces(pieces.src)
  );

  always #5 clk = ~clk;

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  // Count cycles for the schedule
  always @(posedge clk) cycle <= cycle + 1;

  // Menu in force for the crossings being sent, and the entries they must give
  menu_t model_menu;
  expected_t expected_queue[$];
  logic [SEQ_W-1:0] next_seq = '0;
  int marker_cycle = -100;
  int et_limit = 255;

  // Shapes that the reference met, to show each case did what it was built for
  int pairs_on_cut = 0;
  int pairs_beyond_cut = 0;
  int candidates_suppressed = 0;
  int chains = 0;
  int below_subjet = 0;
  int subjets_not_candidates = 0;
  int twelve_subjets = 0;
  int full_sums = 0;
  int unassigned = 0;
  int reach_kept = 0;
  int reach_cut = 0;
  int far_without_merge = 0;
  int merge_markers = 0;
  int seeds_eta0 = 0;
  int seeds_eta31 = 0;
  int seeds_phi0 = 0;
  int seeds_phi15 = 0;
  int saturated = 0;
  int markers = 0;
  int near_flips = 0;
  int resets = 0;

  function automatic int phi_steps(input jet_t one, input jet_t other);
    int step;
    step = int'(one.phi) - int'(other.phi);
    return step < 0 ? -step : step;
  endfunction

  function automatic int distance(input jet_t one, input jet_t other, input menu_t m);
    int eta_step;
    eta_step = int'(one.eta) - int'(other.eta);
    if (eta_step < 0) eta_step = -eta_step;
    return int'(m.lrj_deta2[eta_step]) + int'(m.dphi2[phi_steps(one, other)]);
  endfunction

  // Reference of the rule, written with plain loops
  function automatic entries_t reference(input jets_t jets, input menu_t m);
    bit subjet[JETS];
    bit candidate[JETS];
    bit seed[JETS];
    bit near[JETS][JETS];
    int owner[JETS];
    longint sum[JETS];
    int members[JETS];
    bit sat[JETS];
    entries_t entries;

    for (int j = 0; j < JETS; j++) begin
      subjet[j] = jets[j].valid && int'(jets[j].et) >= int'(m.lrj_subjet_thr);
      candidate[j] = subjet[j] && int'(jets[j].et) >= int'(m.lrj_seed_thr);
      if (jets[j].valid && !subjet[j]) below_subjet++;
      if (subjet[j] && !candidate[j]) subjets_not_candidates++;
    end

    // Pairs within R, never beyond the reach when merging is on
    for (int i = 0; i < JETS; i++) begin
      for (int j = 0; j < JETS; j++) begin
        automatic bit admitted = distance(jets[i], jets[j], m) <= int'(m.lrj_cut);
        automatic bit beyond = phi_steps(jets[i], jets[j]) > LRM_REACH;
        near[i][j] = i != j && admitted && !(m.lrj_merge && beyond);
        if (i < j && subjet[i] && subjet[j]) begin
          if (distance(jets[i], jets[j], m) == int'(m.lrj_cut)) pairs_on_cut++;
          if (distance(jets[i], jets[j], m) == int'(m.lrj_cut) + 1) pairs_beyond_cut++;
          if (admitted && m.lrj_merge && phi_steps(jets[i], jets[j]) == LRM_REACH) reach_kept++;
          if (admitted && m.lrj_merge && beyond) reach_cut++;
          if (admitted && !m.lrj_merge && beyond) far_without_merge++;
        end
      end
    end

    // Greedy chain
    for (int j = 0; j < JETS; j++) begin
      seed[j] = candidate[j];
      for (int i = 0; i < j; i++) begin
        if (seed[i] && near[i][j]) seed[j] = 0;
      end
      if (candidate[j] && !seed[j]) candidates_suppressed++;
    end
    for (int a = 0; a < JETS; a++) begin
      for (int b = a + 1; b < JETS; b++) begin
        for (int c = b + 1; c < JETS; c++) begin
          if (seed[a] && candidate[b] && !seed[b] && near[a][b] && near[b][c] && seed[c]) chains++;
        end
      end
    end

    // Membership and sums
    for (int s = 0; s < JETS; s++) begin
      sum[s] = 0;
      members[s] = 0;
      sat[s] = 0;
    end
    for (int j = 0; j < JETS; j++) begin
      owner[j] = -1;
      if (!subjet[j]) continue;
      for (int i = 0; i < JETS; i++) begin
        if (seed[i] && (i == j || near[i][j])) begin
          owner[j] = i;
          break;
        end
      end
      if (owner[j] >= 0) begin
        sum[owner[j]] += longint'(jets[j].et);
        members[owner[j]]++;
        sat[owner[j]] |= jets[j].sat;
      end
    end

    // One entry for every jet
    entries = '0;
    for (int j = 0; j < JETS; j++) begin
      entries[j].jet = jets[j];
      if (seed[j]) begin
        entries[j].piece.kind = PIECE_SEED;
        entries[j].piece.sum = LRJ_SUM_W'(sum[j]);
        entries[j].piece.subjets = LRJ_SUBJETS_W'(members[j]);
        entries[j].piece.sat = sat[j];
        if (members[j] == JETS) twelve_subjets++;
        if (sum[j] == longint'(JETS) * ET_FULL) full_sums++;
        if (sat[j]) saturated++;
        if (jets[j].eta == 0) seeds_eta0++;
        if (jets[j].eta == NUM_ROWS - 1) seeds_eta31++;
        if (jets[j].phi == 0) seeds_phi0++;
        if (jets[j].phi == CORE_COLS - 1) seeds_phi15++;
      end else if (subjet[j] && owner[j] < 0) begin
        entries[j].piece.kind = PIECE_SUBJET;
        entries[j].piece.sum = LRJ_SUM_W'(jets[j].et);
        entries[j].piece.subjets = LRJ_SUBJETS_W'(1);
        entries[j].piece.sat = jets[j].sat;
        unassigned++;
      end
    end
    return entries;
  endfunction

  // Check every cycle: the entries of a crossing in its cycle, zero elsewhere
  always @(negedge clk) begin
    if (rst_n) begin
      if (expected_queue.size() > 0 && expected_queue[0].cycle == cycle) begin
        automatic expected_t expected = expected_queue.pop_front();
        crossings_checked++;
        if (pieces.sb !== expected.sb) begin
          errors++;
          $error("cycle %0d: sideband %h, expected %h (seq %0d)", cycle, pieces.sb, expected.sb,
                 expected.sb.seq);
        end
        for (int j = 0; j < JETS; j++) begin
          if (pieces.pieces[j] !== expected.entries[j]) begin
            errors++;
            $error("seq %0d entry %0d: got %h (kind %0d sum %0d n %0d sat %0d), expected %h",
                   expected.sb.seq, j, pieces.pieces[j], pieces.pieces[j].piece.kind,
                   pieces.pieces[j].piece.sum, pieces.pieces[j].piece.subjets,
                   pieces.pieces[j].piece.sat, expected.entries[j]);
          end
        end
      end else if (pieces.sb !== '0 || pieces.pieces !== '0) begin
        errors++;
        $error("cycle %0d: entries or sideband outside the cycle of a crossing", cycle);
      end
      if (expected_queue.size() > 0 && expected_queue[0].cycle < cycle) begin
        errors++;
        $error("cycle %0d: entries of seq %0d never came", cycle, expected_queue[0].sb.seq);
        void'(expected_queue.pop_front());
      end
    end
  end

  function automatic jet_t make_jet(input int et, input int eta, input int phi, input bit sat = 0);
    jet_t jet;
    jet.valid = 1'b1;
    jet.et = WSUM_W'(et);
    jet.eta = ETA_W'(eta);
    jet.phi = PHI_W'(phi);
    jet.sat = sat;
    return jet;
  endfunction

  // Invalid slots carry noise, which the unit must ignore
  function automatic jets_t noise();
    jets_t jets;
    for (int j = 0; j < JETS; j++) begin
      jets[j] = jet_t'($urandom);
      jets[j].valid = 1'b0;
    end
    return jets;
  endfunction

  // Give both tables 4 times the squared step, so that diagonal neighbours sit on the cut of 8
  function automatic menu_t directed_menu();
    menu_t m;
    m = MENU_RESET;
    for (int step = 0; step < LRJ_DETA_ENTRIES; step++) begin
      m.lrj_deta2[step] = DETA2_W'(4 * step * step > TABLE_FULL ? TABLE_FULL : 4 * step * step);
    end
    for (int step = 0; step < CORE_COLS; step++) begin
      m.dphi2[step] = DPHI2_W'(4 * step * step > TABLE_FULL ? TABLE_FULL : 4 * step * step);
    end
    m.lrj_cut = DR2_W'(8);
    m.lrj_subjet_thr = WSUM_W'(32);
    m.lrj_seed_thr = WSUM_W'(64);
    m.menu_id = 16'h1001;
    return m;
  endfunction

  function automatic menu_t random_menu();
    menu_t m;
    int scale;
    int regime;
    m = menu.shadow;
    scale = $urandom_range(1, 8);
    for (int step = 0; step < LRJ_DETA_ENTRIES; step++) begin
      automatic int value = scale * step * step + $urandom_range(0, scale);
      if ($urandom_range(0, 3) == 0) value = $urandom_range(0, TABLE_FULL);
      m.lrj_deta2[step] = DETA2_W'(value > TABLE_FULL ? TABLE_FULL : value);
    end
    for (int step = 0; step < CORE_COLS; step++) begin
      automatic int value = scale * step * step + $urandom_range(0, scale);
      if ($urandom_range(0, 3) == 0) value = $urandom_range(0, TABLE_FULL);
      m.dphi2[step] = DPHI2_W'(value > TABLE_FULL ? TABLE_FULL : value);
    end
    case ($urandom_range(
        0, 9
    ))
      0: m.lrj_cut = '0;
      1: m.lrj_cut = DR2_W'(CUT_FULL);
      default: m.lrj_cut = DR2_W'($urandom_range(0, 12 * scale));
    endcase

    // ET range of the jets sent under this menu, with thresholds to match
    regime = $urandom_range(0, 9);
    et_limit = regime < 6 ? 63 : regime < 8 ? 4095 : regime < 9 ? ET_FULL : ET_FULL;
    m.lrj_subjet_thr = WSUM_W'($urandom_range(0, et_limit / 3));
    m.lrj_seed_thr = WSUM_W'($urandom_range(0, et_limit / 2));
    m.lrj_thr = WSUM_W'($urandom_range(0, 1) ? $urandom_range(0, et_limit) : 0);
    if (regime == 9) begin
      m.lrj_subjet_thr = '0;
      m.lrj_seed_thr   = '0;
    end
    m.lrj_merge = 1'($urandom_range(0, 1));
    m.menu_id   = 16'($urandom);
    m.lrj_count = OBJ_COUNT_W'($urandom_range(0, OUT_LRJETS));
    return m;
  endfunction

  function automatic jets_t random_jets();
    jets_t jets;
    int count;
    int eta_base;
    int phi_base;
    int spread;
    jets = noise();
    count = $urandom_range(0, 3) == 0 ? $urandom_range(0, JETS) : $urandom_range(8, JETS);
    eta_base = $urandom_range(0, NUM_ROWS - 1);
    phi_base = $urandom_range(0, CORE_COLS - 1);
    spread = $urandom_range(0, 3) == 0 ? NUM_ROWS : $urandom_range(1, 5);
    for (int j = 0; j < count; j++) begin
      automatic int eta = eta_base + $urandom_range(0, spread) - spread / 2;
      automatic int phi = phi_base + $urandom_range(0, spread) - spread / 2;
      automatic
      int
      et = et_limit == ET_FULL && $urandom_range(
          0, 1
      ) ? $urandom_range(
          ET_FULL / 2, ET_FULL
      ) : $urandom_range(
          0, et_limit
      );
      eta = eta < 0 ? 0 : eta > NUM_ROWS - 1 ? NUM_ROWS - 1 : eta;
      phi = phi < 0 ? 0 : phi > CORE_COLS - 1 ? CORE_COLS - 1 : phi;
      jets[j] = make_jet(et, eta, phi, $urandom_range(0, 19) == 0);
    end

    // Sorted by ET as the overlap matrix sends them, most of the time
    if ($urandom_range(0, 3) != 0) begin
      for (int pass = 0; pass < count; pass++) begin
        for (int j = 0; j + 1 < count; j++) begin
          if (jets[j].et < jets[j+1].et) begin
            automatic jet_t held = jets[j];
            jets[j]   = jets[j+1];
            jets[j+1] = held;
          end
        end
      end
    end

    // Scatter the invalid slots now and then
    if ($urandom_range(0, 4) == 0) begin
      for (int j = 0; j < JETS; j++) begin
        automatic int   other = $urandom_range(0, JETS - 1);
        automatic jet_t held = jets[j];
        jets[j] = jets[other];
        jets[other] = held;
      end
    end
    return jets;
  endfunction

  // Change the shadow menu, never while a marker is on its way through the unit
  task automatic write_shadow(input menu_t m);
    while (cycle <= marker_cycle + LRJET_DEPTH) @(negedge clk);
    menu.shadow = m;
  endtask

  // Present one crossing in this cycle and leave the bus idle for the rest of the gap
  task automatic send(input jets_t jets, input bit marker, input int gap);
    expected_t expected;
    sideband_t sb;
    sb = '0;
    sb.valid = 1'b1;
    sb.group = GROUP_W'($urandom);
    sb.bcid = BCID_W'($urandom);
    sb.seq = next_seq;
    sb.bad_links = $urandom_range(0, 7) == 0 ? NUM_LINKS'($urandom) : '0;
    sb.menu_switch = marker;
    sb.bcid_locked = 1'b1;
    next_seq = next_seq + 1'b1;
    if (marker) begin
      if (menu.shadow.lrj_merge != model_menu.lrj_merge) merge_markers++;
      model_menu   = menu.shadow;
      marker_cycle = cycle;
      markers++;
    end
    expected.cycle = cycle + LRJET_DEPTH;
    expected.sb = sb;
    expected.entries = reference(jets, model_menu);
    expected_queue.push_back(expected);
    crossings_sent++;
    objects.sb   = sb;
    objects.jets = jets;
    @(negedge clk);
    objects.sb = '0;
    objects.jets = noise();
    objects.jets[0].valid = 1'b1;
    repeat (gap - 1) @(negedge clk);
  endtask

  task automatic drain();
    repeat (LRJET_DEPTH + 2) @(negedge clk);
  endtask

  task automatic case_cut_edges();
    menu_t m;
    jets_t jets;
    $display("case: pairs on the cut and one beyond it");
    m = directed_menu();
    write_shadow(m);
    jets = noise();
    jets[0] = make_jet(200, 10, 5);
    jets[1] = make_jet(100, 11, 6);
    jets[2] = make_jet(90, 20, 5);
    jets[3] = make_jet(80, 21, 6);
    send(jets, 1'b1, 10);
    m.lrj_cut = DR2_W'(7);
    write_shadow(m);
    send(jets, 1'b1, 10);
    drain();
  endtask

  task automatic case_chain();
    jets_t jets;
    $display("case: chain A-B-C, thresholds");
    write_shadow(directed_menu());
    jets = noise();
    jets[0] = make_jet(300, 10, 5);
    jets[1] = make_jet(200, 11, 5);
    jets[2] = make_jet(150, 12, 5);
    jets[3] = make_jet(40, 12, 6);
    jets[4] = make_jet(10, 10, 6);
    jets[5] = make_jet(70, 30, 2);
    send(jets, 1'b1, 10);
    drain();
  endtask

  task automatic case_twelve();
    menu_t m;
    jets_t jets;
    $display("case: twelve subjets, the largest sum, saturation");
    m = directed_menu();
    m.lrj_cut = DR2_W'(CUT_FULL);
    m.lrj_subjet_thr = '0;
    m.lrj_seed_thr = '0;
    write_shadow(m);
    for (int j = 0; j < JETS; j++) jets[j] = make_jet(1000 - j, 3 + j, j);
    send(jets, 1'b1, 10);
    for (int j = 0; j < JETS; j++) jets[j] = make_jet(ET_FULL, 3 + j, j, j == 11);
    send(jets, 1'b0, 10);
    jets = noise();
    jets[0] = make_jet(ET_FULL, 4, 4);
    send(jets, 1'b0, 10);
    jets[0] = make_jet(101, 4, 4);
    jets[1] = make_jet(101, 5, 4, 1'b1);
    send(jets, 1'b0, 10);
    jets[1] = make_jet(102, 5, 4);
    send(jets, 1'b0, 10);
    drain();
  endtask

  task automatic case_edges();
    menu_t m;
    jets_t jets;
    $display("case: seeds at the edges");
    m = directed_menu();
    write_shadow(m);
    jets = noise();
    jets[0] = make_jet(500, 0, 0);
    jets[1] = make_jet(400, 31, 15);
    jets[2] = make_jet(300, 0, 15);
    jets[3] = make_jet(300, 31, 0);
    jets[4] = make_jet(250, 15, 7);
    jets[5] = make_jet(200, 8, 3);
    jets[6] = make_jet(100, 8, 4);
    jets[7] = make_jet(200, 22, 11);
    send(jets, 1'b1, 10);
    jets[0] = make_jet(100, 0, 0);
    jets[1] = make_jet(100, 31, 15);
    send(jets, 1'b0, 10);
    drain();
  endtask

  // Pairs that cross the cut between two menus, sent a cycle apart so that both are in flight
  task automatic case_switch_race();
    menu_t first;
    menu_t second;
    jets_t jets;
    $display("case: menu switch between crossings a cycle apart");
    first = directed_menu();
    write_shadow(first);
    jets = noise();
    jets[0] = make_jet(300, 10, 5);
    jets[1] = make_jet(200, 11, 6);
    jets[2] = make_jet(100, 14, 9);
    jets[3] = make_jet(90, 16, 9);
    send(jets, 1'b1, 10);
    drain();
    second = first;
    second.lrj_cut = DR2_W'(7);
    second.lrj_deta2[2] = DETA2_W'(7);
    second.dphi2[1] = DPHI2_W'(5);
    second.lrj_subjet_thr = WSUM_W'(95);
    second.lrj_seed_thr = WSUM_W'(150);
    write_shadow(second);
    if ((distance(
            jets[0], jets[1], first
        ) <= int'(first.lrj_cut)) == (distance(
            jets[0], jets[1], second
        ) <= int'(second.lrj_cut)) || (distance(
            jets[2], jets[3], first
        ) <= int'(first.lrj_cut)) == (distance(
            jets[2], jets[3], second
        ) <= int'(second.lrj_cut))) begin
      errors++;
      $error("the pairs of the switch case do not cross the cut");
    end else begin
      near_flips += 2;
    end
    for (int round = 0; round < 3; round++) begin
      send(jets, 1'b0, 1);
      send(jets, 1'b1, 1);
      send(jets, 1'b0, 1);
      drain();
      first.menu_id++;
      write_shadow(first);
      send(jets, 1'b0, 1);
      send(jets, 1'b1, round + 1);
      send(jets, 1'b0, 1);
      drain();
      write_shadow(second);
    end
  endtask

  // Pairs 8 and 9 columns apart that every distance admits, with merging off and on
  task automatic case_reach();
    menu_t off;
    menu_t on;
    jets_t jets;
    $display("case: pairs 8 and 9 columns apart, merging off and on");
    off = directed_menu();
    for (int step = 0; step < CORE_COLS; step++) off.dphi2[step] = DPHI2_W'(step);
    off.lrj_cut = DR2_W'(40);
    on = off;
    on.lrj_merge = 1'b1;
    on.menu_id++;
    jets = noise();
    jets[0] = make_jet(300, 10, 0);
    jets[1] = make_jet(200, 10, 8);
    jets[2] = make_jet(180, 20, 0);
    jets[3] = make_jet(170, 20, 9);
    jets[4] = make_jet(150, 28, 15);
    jets[5] = make_jet(40, 28, 6);
    jets[6] = make_jet(40, 27, 7, 1'b1);
    jets[7] = make_jet(50, 2, 12);
    jets[8] = make_jet(45, 2, 3);
    write_shadow(off);
    send(jets, 1'b1, 10);
    write_shadow(on);
    send(jets, 1'b1, 10);
    drain();

    // Flip the merge bit between crossings a cycle apart
    for (int round = 0; round < 2; round++) begin
      write_shadow(round == 0 ? off : on);
      send(jets, 1'b0, 1);
      send(jets, 1'b1, 1);
      send(jets, 1'b0, 1);
      drain();
      write_shadow(round == 0 ? on : off);
      send(jets, 1'b1, 1);
      send(jets, 1'b0, 1);
      drain();
    end
  endtask

  task automatic case_random(input int count);
    $display("case: %0d random crossings", count);
    for (int n = 0; n < count; n++) begin
      automatic bit marker = 1'b0;
      automatic int gap = $urandom_range(0, 1) ? XING_CYCLES : $urandom_range(1, XING_CYCLES - 1);
      case ($urandom_range(
          0, 15
      ))
        0, 1: begin
          write_shadow(random_menu());
          marker = 1'b1;
        end
        2: begin
          write_shadow(random_menu());
        end
        3: begin
          if (cycle > marker_cycle + LRJET_DEPTH) marker = 1'b1;
        end
        default: ;
      endcase
      if ($urandom_range(0, 199) == 0) begin
        reset_in_traffic();
      end
      send(random_jets(), marker, gap);
    end
    drain();
  endtask

  // Reset with crossings in flight; their entries are lost and the menu returns to its reset value
  task automatic reset_in_traffic(input int length = 0);
    rst_n = 1'b0;
    expected_queue.delete();
    model_menu   = MENU_RESET;
    marker_cycle = -100;
    resets++;
    repeat (length > 0 ? length : $urandom_range(1, 4)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic case_reset();
    $display("case: reset in traffic");
    write_shadow(directed_menu());
    send(random_jets(), 1'b1, 3);
    send(random_jets(), 1'b0, 2);
    send(random_jets(), 1'b0, 1);
    reset_in_traffic();
    for (int n = 0; n < 6; n++) send(random_jets(), 1'b0, $urandom_range(1, 10));
    drain();

    // Reset for one cycle with a crossing at each stage in turn
    for (int stage = 1; stage <= LRJET_DEPTH; stage++) begin
      send(random_jets(), 1'b0, stage);
      reset_in_traffic(1);
      send(random_jets(), 1'b0, XING_CYCLES);
      drain();
    end
  endtask

  initial begin
    int random_count;
    if (!$value$plusargs("crossings=%d", random_count)) random_count = 200;

    menu.shadow  = MENU_RESET;
    model_menu   = MENU_RESET;
    objects.sb   = '0;
    objects.egs  = '0;
    objects.jets = noise();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    $display("case: reset menu");
    for (int n = 0; n < 4; n++) send(random_jets(), 1'b0, XING_CYCLES);
    case_cut_edges();
    case_chain();
    case_twelve();
    case_edges();
    case_switch_race();
    case_reach();
    case_reset();
    case_random(random_count);
    drain();

    $display("crossings sent %0d, checked %0d, markers %0d, resets %0d", crossings_sent,
             crossings_checked, markers, resets);
    $display("pairs on the cut %0d, beyond it %0d, crossing it between menus %0d", pairs_on_cut,
             pairs_beyond_cut, near_flips);
    $display("candidates suppressed %0d, chains %0d, below subjet %0d, subjets not candidates %0d",
             candidates_suppressed, chains, below_subjet, subjets_not_candidates);
    $display("twelve subjets %0d, largest sums %0d, unassigned subjets %0d", twelve_subjets,
             full_sums, unassigned);
    $display("merging on: pairs 8 apart admitted %0d, 9 or more apart cut %0d; off: %0d admitted",
             reach_kept, reach_cut, far_without_merge);
    $display("seeds at eta 0 %0d, eta 31 %0d, phi 0 %0d, phi 15 %0d, saturated %0d", seeds_eta0,
             seeds_eta31, seeds_phi0, seeds_phi15, saturated);
    $display("markers that flip the merge bit %0d", merge_markers);
    if (crossings_checked + expected_queue.size() == 0 || expected_queue.size() != 0) begin
      errors++;
      $error("%0d entry sets still expected", expected_queue.size());
    end
    if (pairs_on_cut == 0 || pairs_beyond_cut == 0 || candidates_suppressed == 0 || chains == 0
        || below_subjet == 0 || subjets_not_candidates == 0 || twelve_subjets == 0
        || full_sums == 0 || unassigned == 0 || reach_kept == 0 || reach_cut == 0
        || far_without_merge == 0 || merge_markers == 0 || seeds_eta0 == 0 || seeds_eta31 == 0
        || seeds_phi0 == 0 || seeds_phi15 == 0 || saturated == 0 || near_flips == 0
        || resets == 0) begin
      errors++;
      $error("a case did not form the shape it was built for");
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
