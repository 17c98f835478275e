// Large-radius merging ring testbench

module tb_lrmerge;
  import ery_pkg::*;

  localparam int RING = NUM_INSTANCES;
  localparam int JETS = OUT_JETS;
  localparam int DEPTH = LRJET_DEPTH + LRMERGE_DEPTH;
  localparam int ET_FULL = (1 << WSUM_W) - 1;
  localparam int LIST_ET_FULL = (1 << LRJ_ET_W) - 1;
  localparam int TABLE_FULL = (1 << DETA2_W) - 1;
  localparam int SCHEDULE = 64;
  localparam logic [LRM_CHECK_W-1:0] RESET_CHECK = 16'hD8A6;

  typedef jet_t [JETS-1:0] jets_t;
  typedef lrpiece_t [JETS-1:0] entries_t;
  typedef lrjet_t [OUT_LRJETS-1:0] list_t;

  typedef enum int {
    FAULT_NONE,
    FAULT_JETS_CHECK,
    FAULT_PIECES_BCID,
    FAULT_JETS_DROPPED,
    FAULT_PIECES_KIND,
    FAULT_PIECES_INVALID,
    FAULT_PIECES_CHECK,
    FAULT_JETS_BCID
  } fault_e;

  typedef struct {
    int        cycle;
    sideband_t sb;
    list_t     list;
    logic [LRM_SIDES-1:0] absent;
  } expected_t;

  typedef struct {
    int       cycle;
    sideband_t sb;
    entries_t entries;
  } pieces_due_t;

  logic clk = 1'b0;
  logic [RING-1:0] rst_n = '0;
  int cycle = 0;
  int errors = 0;
  int crossings = 0;
  int lists_checked = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  tb_watchdog #(.LIMIT(400000)) u_watchdog (.clk(clk));

  // Ring of units and the wires between them, with faults laid on single words
  menu_t     shadow     [RING];
  sideband_t objects_sb [RING];
  jets_t     objects_jets[RING];
  sideband_t pieces_sb  [RING];
  entries_t  pieces_entries[RING];
  sideband_t list_sb    [RING];
  list_t     list_jets  [RING];
  logic [LRM_SIDES-1:0] list_absent[RING];
  nb_word_t  low_out    [RING];
  nb_word_t  high_out   [RING];
  nb_word_t  low_in     [RING];
  nb_word_t  high_in    [RING];
  nb_word_t  low_fault  [RING];
  nb_word_t  high_fault [RING];
  nb_word_t  fault_schedule[SCHEDULE][RING][LRM_SIDES];

  for (genvar unit = 0; unit < RING; unit++) begin : g_unit
    ery_menu_if menu ();
    ery_olr_if objects ();
    ery_lrpiece_if pieces ();
    ery_lrjet_if lrjets ();

    assign menu.shadow = shadow[unit];
    assign objects.sb = objects_sb[unit];
    assign objects.jets = objects_jets[unit];
    assign objects.egs = '0;
    assign pieces.sb = pieces_sb[unit];
    assign pieces.pieces = pieces_entries[unit];
    assign list_sb[unit] = lrjets.sb;
    assign list_jets[unit] = lrjets.jets;
    assign list_absent[unit] = lrjets.absent;
    assign low_in[unit] = high_out[(unit+RING-1)%RING] ^ low_fault[unit];
    assign high_in[unit] = low_out[(unit+1)%RING] ^ high_fault[unit];

    ery_lrmerge u_dut (
        .clk(clk),
        .rst_n(rst_n[unit]),
        .instance_id(INSTANCE_W'(unit)),
        .menu(menu.unit),
        .objects(objects.dst),
        .pieces(pieces.dst),
        .lrjets(lrjets.src),
        .nb_low_out(low_out[unit]),
        .nb_high_out(high_out[unit]),
        .nb_low_in(low_in[unit]),
        .nb_high_in(high_in[unit])
    );
  end

  // State of the model: menus in force, queues of entries and lists
  menu_t       active[RING];
  int          marker_cycle[RING];
  pieces_due_t pieces_queue[RING][$];
  expected_t   expected_queue[RING][$];
  int          sent_cycle[RING];
  logic [SEQ_W-1:0] next_seq = '0;

  // Shapes the model met, to show that the random crossings reach the cases of the rule
  int merged_low = 0;
  int merged_high = 0;
  int seeds_dropped = 0;
  int subjets_across = 0;
  int ties_by_phi = 0;
  int counts_clipped = 0;
  int ets_clipped = 0;
  int sides_absent = 0;
  int merges_closing = 0;
  int faults_laid = 0;
  int entries_listed = 0;
  int resets = 0;
  int jets_withheld = 0;
  int reset_left[RING];
  int reset_cycle[RING];
  int short_resets = 0;

  // CRC of the menu fields that the boundary rule reads
  function automatic logic [LRM_CHECK_W-1:0] menu_check(input menu_t m);
    logic [LRM_CHECK_W-1:0] crc;
    bit bits[$];
    bits.push_back(m.lrj_merge);
    for (int b = DR2_W - 1; b >= 0; b--) bits.push_back(m.lrj_cut[b]);
    for (int entry = 0; entry < LRJ_DETA_ENTRIES; entry++) begin
      for (int b = DETA2_W - 1; b >= 0; b--) bits.push_back(m.lrj_deta2[entry][b]);
    end
    for (int entry = 0; entry <= LRM_REACH; entry++) begin
      for (int b = DPHI2_W - 1; b >= 0; b--) bits.push_back(m.dphi2[entry][b]);
    end
    crc = LRM_CHECK_INIT;
    foreach (bits[i]) begin
      if (crc[15] ^ bits[i]) crc = (crc << 1) ^ LRM_CHECK_POLY;
      else crc = crc << 1;
    end
    return crc;
  endfunction

  // Local rule of one instance, giving the piece of every jet
  function automatic entries_t local_rule(input jets_t jets, input menu_t m);
    bit subjet[JETS];
    bit candidate[JETS];
    bit seed[JETS];
    bit near[JETS][JETS];
    int owner[JETS];
    entries_t entries;
    for (int j = 0; j < JETS; j++) begin
      subjet[j] = jets[j].valid && jets[j].et >= m.lrj_subjet_thr;
      candidate[j] = subjet[j] && jets[j].et >= m.lrj_seed_thr;
    end
    for (int i = 0; i < JETS; i++) begin
      for (int j = 0; j < JETS; j++) begin
        int eta_step = jets[i].eta > jets[j].eta ? jets[i].eta - jets[j].eta : jets[j].eta - jets[i].eta;
        int phi_step = jets[i].phi > jets[j].phi ? jets[i].phi - jets[j].phi : jets[j].phi - jets[i].phi;
        near[i][j] = int'(m.lrj_deta2[eta_step]) + int'(m.dphi2[phi_step]) <= int'(m.lrj_cut);
        if (m.lrj_merge && phi_step > LRM_REACH) near[i][j] = 0;
      end
    end
    for (int j = 0; j < JETS; j++) begin
      seed[j] = candidate[j];
      for (int i = 0; i < j; i++) if (seed[i] && near[i][j]) seed[j] = 0;
    end
    entries = '0;
    for (int j = 0; j < JETS; j++) begin
      entries[j].jet = jets[j];
      owner[j] = -1;
      if (!subjet[j]) continue;
      for (int i = 0; i < JETS; i++) begin
        if (seed[i] && (i == j || near[i][j])) begin
          owner[j] = i;
          break;
        end
      end
    end
    for (int j = 0; j < JETS; j++) begin
      if (seed[j]) begin
        entries[j].piece.kind = PIECE_SEED;
        for (int i = 0; i < JETS; i++) begin
          if (owner[i] == j) begin
            entries[j].piece.sum += LRJ_SUM_W'(jets[i].et);
            entries[j].piece.subjets += 1'b1;
            entries[j].piece.sat |= jets[i].sat;
          end
        end
      end else if (subjet[j] && owner[j] < 0) begin
        entries[j].piece.kind = PIECE_SUBJET;
        entries[j].piece.sum = LRJ_SUM_W'(jets[j].et);
        entries[j].piece.subjets = 1;
        entries[j].piece.sat = jets[j].sat;
      end
    end
    return entries;
  endfunction

  // One piece at a boundary, with its place in the ring
  typedef struct {
    bit     own;
    int     slot;
    bit     seed;
    longint et;
    int     eta;
    int     global_phi;
    longint sum;
    int     count;
    bit     sat;
  } piece_rec_t;

  function automatic bit comes_before(input piece_rec_t a, input piece_rec_t b);
    if (a.et != b.et) return a.et > b.et;
    if (a.eta != b.eta) return a.eta < b.eta;
    return a.global_phi < b.global_phi;
  endfunction

  function automatic bit cross_near(input piece_rec_t own, input piece_rec_t other, input int side,
                                    input menu_t m);
    int step;
    int eta_step;
    step = side == SIDE_HIGH ? other.global_phi - own.global_phi
                             : own.global_phi - other.global_phi;
    step = (step % RING_PHI + RING_PHI) % RING_PHI;
    eta_step = own.eta > other.eta ? own.eta - other.eta : other.eta - own.eta;
    if (step > LRM_REACH) return 0;
    return int'(m.lrj_deta2[eta_step]) + int'(m.dphi2[step]) <= int'(m.lrj_cut);
  endfunction

  // Boundary rule and list of one instance, from the entries it sees
  function automatic list_t ring_rule(input int unit, input entries_t own_entries,
                                      input entries_t low_entries, input entries_t high_entries,
                                      input bit [LRM_SIDES-1:0] taken, input menu_t m);
    longint final_sum[JETS];
    int     final_count[JETS];
    bit     final_sat[JETS];
    bit     reported[JETS];
    bit     listed[JETS];
    list_t  list;

    for (int j = 0; j < JETS; j++) begin
      reported[j] = own_entries[j].jet.valid && own_entries[j].piece.kind == PIECE_SEED;
      final_sum[j] = longint'(own_entries[j].piece.sum);
      final_count[j] = int'(own_entries[j].piece.subjets);
      final_sat[j] = own_entries[j].piece.sat;
    end

    for (int side = 0; side < LRM_SIDES; side++) begin
      piece_rec_t pieces_here[$];
      piece_rec_t order[$];
      bit kept[$];
      int other_unit = side == SIDE_HIGH ? (unit + 1) % RING : (unit + RING - 1) % RING;
      if (!taken[side]) continue;

      // Gather the pieces of both halves that face this boundary
      for (int j = 0; j < JETS; j++) begin
        lrpiece_t mine = own_entries[j];
        lrpiece_t theirs = side == SIDE_HIGH ? high_entries[j] : low_entries[j];
        if (mine.jet.valid && mine.piece.kind != PIECE_NONE && (mine.jet.phi >= HALF_COLS) == (side == SIDE_HIGH))
          pieces_here.push_back('{1, j, mine.piece.kind == PIECE_SEED, mine.jet.et, mine.jet.eta,
                                  CORE_COLS * unit + mine.jet.phi, mine.piece.sum,
                                  mine.piece.subjets, mine.piece.sat});
        if (theirs.jet.valid && theirs.piece.kind != PIECE_NONE && (theirs.jet.phi >= HALF_COLS) != (side == SIDE_HIGH))
          pieces_here.push_back('{0, j, theirs.piece.kind == PIECE_SEED, theirs.jet.et,
                                  theirs.jet.eta, CORE_COLS * other_unit + theirs.jet.phi,
                                  theirs.piece.sum, theirs.piece.subjets, theirs.piece.sat});
      end

      // Put every piece in ring order
      while (pieces_here.size() > 0) begin
        int best = 0;
        for (int i = 1; i < pieces_here.size(); i++) if (comes_before(pieces_here[i], pieces_here[best])) best = i;
        order.push_back(pieces_here[best]);
        pieces_here.delete(best);
      end
      for (int i = 0; i + 1 < order.size(); i++) begin
        if (order[i].own != order[i+1].own && order[i].et == order[i+1].et
            && order[i].eta == order[i+1].eta && order[i].seed && order[i+1].seed)
          ties_by_phi++;
      end

      // Keep the seeds in ring order
      foreach (order[i]) begin
        bit keep = order[i].seed;
        for (int e = 0; e < i; e++) begin
          if (kept[e] && order[e].own != order[i].own
              && cross_near(order[i].own ? order[i] : order[e], order[i].own ? order[e] : order[i], side, m))
            keep = 0;
        end
        kept.push_back(keep);
        if (order[i].seed && !keep) seeds_dropped++;
      end

      // Merge every other piece into its first near kept seed of the other side
      foreach (order[i]) begin
        if (kept[i]) continue;
        foreach (order[e]) begin
          if (kept[e] && order[e].own != order[i].own
              && cross_near(order[i].own ? order[i] : order[e], order[i].own ? order[e] : order[i], side, m)) begin
            if (order[i].own) begin
              reported[order[i].slot] = 0;
            end else begin
              final_sum[order[e].slot] += order[i].sum;
              final_count[order[e].slot] += order[i].count;
              final_sat[order[e].slot] |= order[i].sat;
              if (side == SIDE_LOW) merged_low++;
              else merged_high++;
              if (!order[i].seed) subjets_across++;
              if ((unit == RING - 1 && side == SIDE_HIGH) || (unit == 0 && side == SIDE_LOW)) merges_closing++;
            end
            break;
          end
        end
        if (order[i].own && order[i].seed) reported[order[i].slot] = 0;
      end
    end

    // Order the candidates and place the best four
    for (int j = 0; j < JETS; j++) listed[j] = reported[j] && final_sum[j] >= longint'(m.lrj_thr);
    list = '0;
    for (int slot = 0; slot < OUT_LRJETS; slot++) begin
      int best = -1;
      longint rounded;
      for (int j = 0; j < JETS; j++) begin
        if (listed[j] && (best < 0 || final_sum[j] > final_sum[best])) best = j;
      end
      if (best < 0) break;
      listed[best] = 0;
      rounded = (final_sum[best] + 2) >> 2;
      list[slot].valid = 1;
      entries_listed++;
      list[slot].et = rounded > LIST_ET_FULL ? LRJ_ET_W'(LIST_ET_FULL) : LRJ_ET_W'(rounded);
      list[slot].phi = own_entries[best].jet.phi;
      list[slot].eta = own_entries[best].jet.eta;
      list[slot].subjets = final_count[best] > LRM_SUBJETS_MAX ? LRJ_SUBJETS_W'(LRM_SUBJETS_MAX)
                                                               : LRJ_SUBJETS_W'(final_count[best]);
      list[slot].sat = final_sat[best] || rounded > LIST_ET_FULL;
      if (final_count[best] > LRM_SUBJETS_MAX) counts_clipped++;
      if (rounded > LIST_ET_FULL) ets_clipped++;
    end
    return list;
  endfunction

  // Random stimulus
  function automatic menu_t random_menu(input menu_t base);
    menu_t m = base;
    int scale = $urandom_range(1, 4);
    for (int step = 0; step < LRJ_DETA_ENTRIES; step++) begin
      int value = scale * step * step;
      m.lrj_deta2[step] = DETA2_W'(value > TABLE_FULL ? TABLE_FULL : value);
    end
    for (int step = 0; step < CORE_COLS; step++) begin
      int value = scale * step * step + $urandom_range(0, 1);
      m.dphi2[step] = DPHI2_W'(value > TABLE_FULL ? TABLE_FULL : value);
    end
    m.lrj_cut = $urandom_range(0, 5) == 0 ? DR2_W'((1 << DR2_W) - 1) : DR2_W'($urandom_range(0, scale * 70));
    m.lrj_merge = $urandom_range(0, 7) != 0;
    m.lrj_subjet_thr = WSUM_W'($urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : 0);
    m.lrj_seed_thr = WSUM_W'($urandom_range(0, 1) ? $urandom_range(0, 80) : $urandom_range(100, 300));
    m.lrj_thr = WSUM_W'($urandom_range(0, 1) ? $urandom_range(0, 300) : 0);
    m.menu_id = 16'($urandom);
    return m;
  endfunction

  function automatic jets_t random_jets(input int regime, input int eta_base);
    jets_t jets;
    int count = $urandom_range(0, 3) == 0 ? $urandom_range(0, JETS) : $urandom_range(6, JETS);
    bit used[NUM_ROWS][CORE_COLS];
    jets = '0;
    for (int j = 0; j < JETS; j++) jets[j] = jet_t'($urandom) & ~jet_t'(1);
    for (int j = 0; j < count; j++) begin
      int eta, phi;
      do begin
        eta = eta_base + $urandom_range(0, 6) - 3;
        eta = eta < 0 ? 0 : eta > NUM_ROWS - 1 ? NUM_ROWS - 1 : eta;
        case (regime)
          1: phi = $urandom_range(HALF_COLS, CORE_COLS - 1);
          2: phi = $urandom_range(0, HALF_COLS - 1);
          default: phi = $urandom_range(0, 1) ? $urandom_range(0, 3) : $urandom_range(0, 1) ? $urandom_range(12, 15) : $urandom_range(0, 15);
        endcase
      end while (used[eta][phi]);
      used[eta][phi] = 1;
      jets[j].valid = 1;
      jets[j].eta = ETA_W'(eta);
      jets[j].phi = PHI_W'(phi);
      jets[j].sat = $urandom_range(0, 29) == 0;
      case (regime)
        3: jets[j].et = WSUM_W'($urandom_range(ET_FULL - 4000, ET_FULL));
        4: jets[j].et = WSUM_W'($urandom_range(60, 64));
        default: jets[j].et = WSUM_W'($urandom_range(20, 400));
      endcase
    end

    // Rank order: ET, then lower eta, then lower phi
    for (int pass = 0; pass < count; pass++) begin
      for (int j = 0; j + 1 < count; j++) begin
        if (jets[j].et < jets[j+1].et || (jets[j].et == jets[j+1].et
            && (jets[j].eta > jets[j+1].eta || (jets[j].eta == jets[j+1].eta && jets[j].phi > jets[j+1].phi)))) begin
          jet_t held = jets[j];
          jets[j] = jets[j+1];
          jets[j+1] = held;
        end
      end
    end
    return jets;
  endfunction

  // Seeds that block each other in turn across the boundary above unit first, 24 long
  // Each own seed is within R only of the other side's seeds one eta row away, and the ETs
  // fall along the chain, so resolving it takes one round per seed.
  function automatic jets_t chain_jets(input int unit, input int first);
    jets_t jets = '0;
    bit low = unit == first;
    bit high = unit == (first + 1) % RING;
    for (int j = 0; j < JETS; j++) begin
      int eta = 2 * j + (high ? 1 : 0);
      if (!low && !high) break;
      jets[j].valid = 1'b1;
      jets[j].eta = ETA_W'(eta);
      jets[j].phi = PHI_W'(low ? CORE_COLS - 1 : 0);
      jets[j].et = WSUM_W'(1000 - 10 * eta);
    end
    return jets;
  endfunction

  function automatic menu_t chain_menu();
    menu_t m = MENU_RESET;
    for (int step = 0; step < LRJ_DETA_ENTRIES; step++) begin
      m.lrj_deta2[step] = DETA2_W'(4 * step * step > TABLE_FULL ? TABLE_FULL : 4 * step * step);
    end
    for (int step = 0; step < CORE_COLS; step++) begin
      m.dphi2[step] = DPHI2_W'(4 * step * step > TABLE_FULL ? TABLE_FULL : 4 * step * step);
    end
    m.lrj_cut = DR2_W'(8);
    m.lrj_merge = 1'b1;
    return m;
  endfunction

  function automatic nb_word_t fault_mask(input fault_e fault);
    nb_word_t mask = '0;
    case (fault)
      FAULT_JETS_CHECK, FAULT_PIECES_CHECK: mask.check = LRM_CHECK_W'(1) << $urandom_range(0, LRM_CHECK_W - 1);
      FAULT_JETS_BCID, FAULT_PIECES_BCID: mask.bcid = BCID_W'(1) << $urandom_range(0, BCID_W - 1);
      FAULT_PIECES_KIND: mask.kind = nb_kind_e'(1'b1);
      FAULT_PIECES_INVALID: mask.valid = 1'b1;
      default: mask = '0;
    endcase
    return mask;
  endfunction

  // Apply the faults laid for this cycle
  always @(negedge clk) begin
    for (int unit = 0; unit < RING; unit++) begin
      low_fault[unit] = fault_schedule[cycle%SCHEDULE][unit][SIDE_LOW];
      high_fault[unit] = fault_schedule[cycle%SCHEDULE][unit][SIDE_HIGH];
      fault_schedule[cycle%SCHEDULE][unit] = '{default: '0};
    end
  end

  // Present the entries of each crossing, then check every list in its cycle
  always @(negedge clk) begin
    for (int unit = 0; unit < RING; unit++) begin
      if (!rst_n[unit] && cycle > reset_cycle[unit] && (low_out[unit] !== '0 || high_out[unit] !== '0)) begin
        errors++;
        $error("unit %0d cycle %0d: words sent during reset", unit, cycle);
      end
      if (low_out[unit].valid && (low_out[unit].check !== menu_check(active[unit])
                                  || high_out[unit].check !== menu_check(active[unit]))) begin
        errors++;
        $error("unit %0d cycle %0d: check words %h and %h, expected %h", unit, cycle,
               low_out[unit].check, high_out[unit].check, menu_check(active[unit]));
      end
      pieces_sb[unit] = '0;
      pieces_entries[unit] = '0;
      if (pieces_queue[unit].size() > 0 && pieces_queue[unit][0].cycle == cycle) begin
        automatic pieces_due_t due = pieces_queue[unit].pop_front();
        pieces_sb[unit] = due.sb;
        pieces_entries[unit] = due.entries;
      end
      if (expected_queue[unit].size() > 0 && expected_queue[unit][0].cycle == cycle) begin
        automatic expected_t expected = expected_queue[unit].pop_front();
        lists_checked++;
        if (list_sb[unit] !== expected.sb) begin
          errors++;
          $error("unit %0d cycle %0d: list sideband %h, expected %h", unit, cycle, list_sb[unit], expected.sb);
        end
        if (list_absent[unit] !== expected.absent) begin
          errors++;
          $error("unit %0d seq %0d: absent sides %b, expected %b", unit, expected.sb.seq,
                 list_absent[unit], expected.absent);
        end
        for (int slot = 0; slot < OUT_LRJETS; slot++) begin
          if (list_jets[unit][slot] !== expected.list[slot]) begin
            errors++;
            $error("unit %0d seq %0d slot %0d: got et %0d eta %0d phi %0d n %0d sat %0d valid %0d, expected et %0d eta %0d phi %0d n %0d sat %0d valid %0d",
                   unit, expected.sb.seq, slot, list_jets[unit][slot].et, list_jets[unit][slot].eta,
                   list_jets[unit][slot].phi, list_jets[unit][slot].subjets, list_jets[unit][slot].sat,
                   list_jets[unit][slot].valid, expected.list[slot].et, expected.list[slot].eta,
                   expected.list[slot].phi, expected.list[slot].subjets, expected.list[slot].sat,
                   expected.list[slot].valid);
          end
        end
      end else if (rst_n[unit] && (list_sb[unit] !== '0 || list_jets[unit] !== '0 || list_absent[unit] !== '0)) begin
        errors++;
        $error("unit %0d cycle %0d: list outside the cycle of a crossing", unit, cycle);
      end
    end
  end

  // Send one crossing to the ring: who sends, its menus and faults, and the lists due
  // A clean crossing has random jets but is sent by every unit, without faults.
  task automatic send_crossing(input int gap, input bit [RING-1:0] marked, input int chain = -1,
                               input bit clean = 0);
    jets_t     jets[RING];
    entries_t  entries[RING];
    sideband_t sb[RING];
    bit        sends[RING];
    bit        withheld[RING];
    fault_e    fault[RING][LRM_SIDES];
    logic [BCID_W-1:0] bcid = BCID_W'($urandom);
    int regime = $urandom_range(0, 9);
    int eta_base = $urandom_range(0, NUM_ROWS - 1);
    bit directed = chain >= 0 || clean;
    regime = regime < 5 ? 0 : regime - 4;

    for (int unit = 0; unit < RING; unit++) begin
      sends[unit] = rst_n[unit] && (directed || $urandom_range(0, 29) != 0);

      // Withhold the jet word of a crossing that comes before the last one's piece word is out
      withheld[unit] = sends[unit] && cycle - sent_cycle[unit] <= NB_PIECES_STAGE - NB_JETS_STAGE;
      if (withheld[unit]) jets_withheld++;
      if (sends[unit]) sent_cycle[unit] = cycle;

      if (marked[unit] && sends[unit]) begin
        active[unit] = shadow[unit];
        marker_cycle[unit] = cycle;
      end
      jets[unit] = chain >= 0 ? chain_jets(unit, chain)
                              : random_jets(regime == 5 ? (unit % 2 == 0 ? 1 : 2) : regime, eta_base);
      entries[unit] = local_rule(jets[unit], active[unit]);
      sb[unit] = '0;
      sb[unit].valid = sends[unit];
      sb[unit].bcid = !directed && $urandom_range(0, 39) == 0 ? bcid + 1'b1 : bcid;
      sb[unit].seq = next_seq;
      sb[unit].group = '0;
      sb[unit].menu_switch = marked[unit] && sends[unit];
      sb[unit].bcid_locked = 1'b1;
      for (int side = 0; side < LRM_SIDES; side++) begin
        fault[unit][side] = !directed && $urandom_range(0, 24) == 0 ? fault_e'($urandom_range(1, 7))
                                                                    : FAULT_NONE;
      end
    end
    next_seq++;

    // Lay the faults on the words that cross to each unit
    for (int unit = 0; unit < RING; unit++) begin
      for (int side = 0; side < LRM_SIDES; side++) begin
        int at;
        nb_word_t mask;
        int other = side == SIDE_HIGH ? (unit + 1) % RING : (unit + RING - 1) % RING;
        if (fault[unit][side] == FAULT_NONE) continue;
        faults_laid++;
        at = fault[unit][side] inside {FAULT_JETS_CHECK, FAULT_JETS_DROPPED, FAULT_JETS_BCID}
           ? cycle + NB_JETS_STAGE
                                                                              : cycle + NB_PIECES_STAGE;
        mask = fault_mask(fault[unit][side]);
        if (fault[unit][side] == FAULT_JETS_DROPPED) mask.valid = sends[other];
        fault_schedule[at%SCHEDULE][unit][side] = mask;
      end
    end

    // The lists the ring must give
    for (int unit = 0; unit < RING; unit++) begin
      bit [LRM_SIDES-1:0] taken;
      expected_t expected;
      if (!sends[unit]) continue;
      for (int side = 0; side < LRM_SIDES; side++) begin
        int other = side == SIDE_HIGH ? (unit + 1) % RING : (unit + RING - 1) % RING;
        taken[side] = active[unit].lrj_merge && sends[other] && !withheld[other]
                   && sb[other].bcid == sb[unit].bcid
                   && menu_check(active[other]) == menu_check(active[unit])
                   && fault[unit][side] == FAULT_NONE;
        if (active[unit].lrj_merge && !taken[side]) sides_absent++;
      end
      expected.cycle = cycle + DEPTH;
      expected.sb = sb[unit];
      expected.absent = {LRM_SIDES{active[unit].lrj_merge}} & ~taken;
      expected.list = ring_rule(unit, entries[unit], entries[(unit+RING-1)%RING],
                                entries[(unit+1)%RING], taken, active[unit]);
      expected_queue[unit].push_back(expected);
      pieces_queue[unit].push_back('{cycle + LRJET_DEPTH, sb[unit], entries[unit]});
      objects_sb[unit] = sb[unit];
      objects_jets[unit] = jets[unit];
    end
    crossings++;

    @(negedge clk);
    for (int unit = 0; unit < RING; unit++) begin
      objects_sb[unit] = '0;
      objects_jets[unit] = random_jets(0, 0);
      objects_jets[unit][0].valid = 1'b0;
    end
    repeat (gap - 1) @(negedge clk);
  endtask

  // Switch the menus of the whole ring to one menu, or of some units to several
  task automatic new_menus(output bit [RING-1:0] marked);
    menu_t common = random_menu(shadow[0]);
    bit split = $urandom_range(0, 3) == 0;
    marked = '0;
    for (int unit = 0; unit < RING; unit++) begin
      if (cycle <= marker_cycle[unit] + DEPTH) return;
    end
    for (int unit = 0; unit < RING; unit++) begin
      if (split && $urandom_range(0, 2) == 0) continue;
      shadow[unit] = split && $urandom_range(0, 1) ? random_menu(shadow[unit]) : common;
      marked[unit] = 1'b1;
    end
  endtask

  // Reset one unit for exactly one cycle while its list stage holds a crossing with jets
  task automatic reset_one_cycle(input int unit);
    expected_t cut;
    int tries = 0;
    do begin
      send_crossing(XING_CYCLES, '0, -1, 1);
      cut = expected_queue[unit][$];
      tries++;
    end while (!cut.list[0].valid && tries < 100);
    if (!cut.list[0].valid) begin
      errors++;
      $error("unit %0d: no crossing with a large-radius jet in %0d tries", unit, tries);
      return;
    end

    // Drop the reset over the edge that loads the list, and the cut crossing with it
    while (cycle < cut.cycle - 1) @(negedge clk);
    void'(expected_queue[unit].pop_back());
    rst_n[unit] = 1'b0;
    reset_cycle[unit] = cycle;
    shadow[unit] = MENU_RESET;
    active[unit] = MENU_RESET;
    marker_cycle[unit] = -100;
    @(negedge clk);
    if (list_sb[unit] !== '0 || list_jets[unit] !== '0 || list_absent[unit] !== '0) begin
      errors++;
      $error("unit %0d cycle %0d: list of seq %0d still loaded after a reset of one cycle", unit,
             cycle, cut.sb.seq);
    end
    rst_n[unit] = 1'b1;
    short_resets++;
    resets++;
  endtask

  int crossings_wanted;
  int short_resets_wanted;

  initial begin
    bit [RING-1:0] marked;
    if (!$value$plusargs("crossings=%d", crossings_wanted)) crossings_wanted = 200;
    if (!$value$plusargs("short_resets=%d", short_resets_wanted)) short_resets_wanted = 0;
    if (menu_check(MENU_RESET) !== RESET_CHECK) begin
      errors++;
      $error("check word of the reset menu is %h, expected %h", menu_check(MENU_RESET), RESET_CHECK);
    end
    for (int unit = 0; unit < RING; unit++) begin
      shadow[unit] = MENU_RESET;
      active[unit] = MENU_RESET;
      marker_cycle[unit] = -100;
      sent_cycle[unit] = -100;
      reset_left[unit] = 0;
      reset_cycle[unit] = 0;
      objects_sb[unit] = '0;
      objects_jets[unit] = '0;
      pieces_sb[unit] = '0;
      pieces_entries[unit] = '0;
      low_fault[unit] = '0;
      high_fault[unit] = '0;
    end
    foreach (fault_schedule[i, unit, side]) fault_schedule[i][unit][side] = '0;
    repeat (4) @(negedge clk);
    rst_n = '1;
    repeat (2) @(negedge clk);

    // One crossing on the reset menu, which does not merge
    send_crossing(XING_CYCLES, '0);

    // Run the longest chains of blocking seeds at every boundary
    for (int unit = 0; unit < RING; unit++) shadow[unit] = chain_menu();
    for (int first = 0; first < RING; first++) send_crossing(XING_CYCLES, first == 0 ? '1 : '0, first);

    // Then random crossings from one merging menu on every unit
    marked = '0;
    while (cycle <= marker_cycle[0] + DEPTH) @(negedge clk);
    shadow[0] = random_menu(MENU_RESET);
    shadow[0].lrj_merge = 1'b1;
    for (int unit = 1; unit < RING; unit++) shadow[unit] = shadow[0];
    send_crossing(XING_CYCLES, '1);

    // Pairs of crossings 1 to 6 cycles apart, as a resync can give
    for (int gap = 1; gap <= NB_PIECES_STAGE - NB_JETS_STAGE; gap++) begin
      send_crossing(gap, '0, -1, 1);
      send_crossing(XING_CYCLES, '0, -1, 1);
    end

    // Resets of one cycle on every unit in turn
    for (int count = 0; count < short_resets_wanted; count++) begin
      reset_one_cycle(count % RING);
      $display("tb_lrmerge: reset of one cycle %0d on unit %0d, %0d errors", count + 1,
               count % RING, errors);
    end

    while (crossings < crossings_wanted) begin
      // Now and then hold one unit in reset for a few crossings, once the ring is idle
      if ($urandom_range(0, 39) == 0) begin
        automatic int unit = $urandom_range(0, RING - 1);
        repeat (DEPTH + 1) @(negedge clk);
        rst_n[unit] = 1'b0;
        reset_cycle[unit] = cycle;
        reset_left[unit] = $urandom_range(1, 4);
        shadow[unit] = MENU_RESET;
        active[unit] = MENU_RESET;
        marker_cycle[unit] = -100;
        resets++;
      end
      marked = '0;
      if ($urandom_range(0, 7) == 0) new_menus(marked);
      send_crossing($urandom_range(XING_CYCLES, XING_CYCLES + 3), marked);
      for (int unit = 0; unit < RING; unit++) begin
        if (!rst_n[unit] && --reset_left[unit] <= 0) rst_n[unit] = 1'b1;
      end
      if (crossings % 50 == 0) $display("tb_lrmerge: %0d crossings sent, %0d lists checked, %0d errors",
                                        crossings, lists_checked, errors);
    end
    repeat (DEPTH + 4) @(negedge clk);

    $display("tb_lrmerge: %0d crossings, %0d lists checked, %0d large-radius jets listed", crossings,
             lists_checked, entries_listed);
    $display("tb_lrmerge: merged low %0d high %0d, seeds dropped %0d, subjets across %0d, ties by phi %0d",
             merged_low, merged_high, seeds_dropped, subjets_across, ties_by_phi);
    $display("tb_lrmerge: counts clipped %0d, ETs clipped %0d, sides absent %0d, faults %0d, closing merges %0d, resets %0d",
             counts_clipped, ets_clipped, sides_absent, faults_laid, merges_closing, resets);
    $display("tb_lrmerge: jet words withheld %0d, resets of one cycle %0d", jets_withheld,
             short_resets);
    if (merged_low == 0 || merged_high == 0 || seeds_dropped == 0 || subjets_across == 0
        || sides_absent == 0 || merges_closing == 0 || resets == 0
        || short_resets != short_resets_wanted
        || jets_withheld < RING * (NB_PIECES_STAGE - NB_JETS_STAGE)) begin
      errors++;
      $error("the crossings missed a case of the rule");
    end
    if (errors == 0 && lists_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
