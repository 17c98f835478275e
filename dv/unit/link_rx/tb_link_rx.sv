// Link receiver unit testbench

module tb_link_rx;
  import ery_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SETTLE_CYCLES = 100;

  // Frame faults of the link source
  typedef enum int {
    F_NONE,
    F_CRC,
    F_HEADER_BIT,
    F_WRONG_ID,
    F_LINK_ID,
    F_SOURCE,
    F_DROP,
    F_EXTRA_START,
    F_GAP,
    F_SPURIOUS,
    F_HEADER_LAG,
    F_TIMING_BIT,
    F_KINDS
  } fault_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bx_strobe = 1'b0;
  logic bc0 = 1'b0;
  logic [NUM_LINKS-1:0] link_valid = '0;
  logic [NUM_LINKS-1:0] link_start = '0;
  logic [NUM_LINKS-1:0][LINK_W-1:0] link_data = '0;

  ery_ctrl_if ctrl ();
  ery_raw_if raw ();

  ery_link_rx dut (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .bc0(bc0),
      .link_valid(link_valid),
      .link_start(link_start),
      .link_data(link_data),
      .ctrl(ctrl.rx),
      .raw(raw.src)
  );

  tb_link_rx_model model (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .bc0(bc0),
      .link_valid(link_valid),
      .link_start(link_start),
      .link_data(link_data),
      .orbit_length(ctrl.orbit_length),
      .align_delay(ctrl.align_delay),
      .link_enable(ctrl.link_enable),
      .resync(ctrl.resync),
      .realign(ctrl.realign),
      .menu_armed(ctrl.menu_armed),
      .phase_locked(ctrl.phase_locked),
      .bcid_locked(ctrl.bcid_locked),
      .xing_start(ctrl.xing_start),
      .xing_seq(ctrl.xing_seq),
      .xing_bcid(ctrl.xing_bcid),
      .link_err(ctrl.link_err),
      .strobe_err(ctrl.strobe_err),
      .bc0_err(ctrl.bc0_err),
      .menu_marker_sent(ctrl.menu_marker_sent),
      .sb(raw.sb),
      .rows(raw.rows),
      .timing(raw.timing)
  );

  always #1 clk = !clk;

  // Test state
  string test_name;
  int cycle = 0;
  int errors = 0;
  int orbit = 3564;
  int delay = 40;
  int xings = 120;
  int spread = -1;

  // Register settings and commands
  logic [NUM_LINKS-1:0] enable_setting = '1;
  bit resync_request = 1'b0;
  bit realign_request = 1'b0;
  bit arm_request = 1'b0;
  int reset_request = 0;
  logic menu_armed = 1'b0;
  int arm_cycle;

  // Source timing
  bit source_on = 1'b0;
  int source_t0 = 0;
  int source_bunch0 = 0;
  int strobe_drop_xing = -1;
  bit extra_strobe[int];

  // Link sources
  int offset[NUM_LINKS];
  int silent_from[NUM_LINKS];
  int silent_to[NUM_LINKS];
  fault_e fault[int];
  logic [LINK_W-1:0] frame_word[NUM_LINKS][FRAME_WORDS];
  bit frame_valid[NUM_LINKS][FRAME_WORDS];
  bit frame_start[NUM_LINKS][FRAME_WORDS];
  logic [PAYLOAD_WORDS*LINK_W-1:0] sent_payload[int];
  logic [NUM_ROWS-1:0] sent_timing[int];

  // Intent checks
  bit intent_on = 1'b0;
  int intent_from = 0;
  int intent_to = -1;
  int skip_from[NUM_LINKS];
  int skip_to[NUM_LINKS];
  bit always_bad[NUM_LINKS];
  int intent_err[NUM_LINKS][LINK_ERR_KINDS];
  bit check_intent_errors = 1'b0;
  int intent_beats = 0;
  int good_beats = 0;
  int markers_seen = 0;
  int first_checked = -1;

  // Reads expected after a resync burst
  typedef struct {
    int cycle;
    int seq;
    int bcid;
    bit bcid_locked;
    bit all_bad;
  } expected_read_t;
  expected_read_t burst_reads[$];
  int burst_watch_from = 0;
  int burst_watch_to = -1;
  int burst_reads_seen;

  function automatic int key(input int xing, input int link);
    return xing * NUM_LINKS + link;
  endfunction

  function automatic int bunch_of(input int xing);
    return (source_bunch0 + xing) % orbit;
  endfunction

  function automatic logic [CRC_W-1:0] crc16(input logic [LINK_W-1:0] words[FRAME_WORDS]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int word = 0; word < 9; word++) begin
      for (int bit_index = 63; bit_index >= 0; bit_index--) begin
        if (crc[15] ^ words[word][bit_index]) begin
          crc = (crc << 1) ^ 16'h1021;
        end else begin
          crc = crc << 1;
        end
      end
    end
    return crc;
  endfunction

  function automatic logic [LINK_W-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  // Build one frame of a link source
  task automatic build_frame(input int link, input int xing);
    logic [LINK_W-1:0] words[FRAME_WORDS];
    fault_e kind;
    int bunch;
    int link_id;
    bit source_error;
    int position;
    int flip;

    kind = fault.exists(key(xing, link)) ? fault[key(xing, link)] : F_NONE;
    bunch = bunch_of(xing);
    link_id = link;
    source_error = 1'b0;
    if (kind == F_WRONG_ID) bunch = (bunch + 1 + $urandom_range(orbit - 2)) % orbit;
    if (kind == F_LINK_ID) link_id = (link + 1 + $urandom_range(30)) % 32;
    if (kind == F_SOURCE) source_error = 1'b1;

    // Timing bits, reserved header bits and the trailer's upper bits are random
    words[0] = random_word();
    words[0][11:0] = 12'(bunch);
    words[0][20:16] = 5'(link_id);
    words[0][24] = source_error;
    for (int word = 1; word <= PAYLOAD_WORDS; word++) begin
      words[word] = random_word();
      if ($urandom_range(15) == 0) words[word][7:0] = 8'hFF;
      if ($urandom_range(15) == 0) words[word][15:8] = 8'hFF;
    end
    words[9] = random_word();
    words[9][15:0] = crc16(words);
    for (int word = 0; word < PAYLOAD_WORDS; word++) begin
      sent_payload[key(xing, link)][word*LINK_W+:LINK_W] = words[word+1];
    end
    sent_timing[key(xing, link)] = words[0][HDR_TIMING_LSB+:NUM_ROWS];

    for (int word = 0; word < FRAME_WORDS; word++) begin
      frame_word[link][word]  = words[word];
      frame_valid[link][word] = 1'b1;
      frame_start[link][word] = word == 0;
    end
    position = 1 + $urandom_range(8);
    flip = $urandom_range(kind == F_CRC ? CRC_W - 1 : BCID_W - 1);
    case (kind)
      F_CRC: frame_word[link][9][flip] = !frame_word[link][9][flip];
      F_HEADER_BIT: frame_word[link][0][flip] = !frame_word[link][0][flip];
      F_HEADER_LAG: frame_word[link][0][11:0] = 12'((bunch + orbit - 1) % orbit);
      F_TIMING_BIT: begin
        flip = HDR_TIMING_LSB + $urandom_range(NUM_ROWS - 1);
        frame_word[link][0][flip] = !frame_word[link][0][flip];
      end
      F_DROP: begin
        for (int word = 0; word < FRAME_WORDS; word++) begin
          frame_valid[link][word] = 1'b0;
          frame_start[link][word] = 1'b0;
        end
      end
      F_EXTRA_START: frame_start[link][position] = 1'b1;
      F_GAP: frame_valid[link][position] = 1'b0;
      F_SPURIOUS: begin
        for (int word = 0; word < FRAME_WORDS; word++) begin
          frame_valid[link][word] = 1'b0;
          frame_start[link][word] = 1'b0;
        end
        frame_valid[link][position] = 1'b1;
        frame_start[link][position] = 1'b1;
      end
      default: ;
    endcase
  endtask

  // Error kinds a fault produces on a locked link
  function automatic bit [LINK_ERR_KINDS-1:0] fault_errors(input fault_e kind);
    bit [LINK_ERR_KINDS-1:0] kinds;
    kinds = '0;
    case (kind)
      F_CRC, F_TIMING_BIT: kinds[LINK_ERR_CRC] = 1'b1;
      F_HEADER_BIT, F_HEADER_LAG: begin
        kinds[LINK_ERR_CRC]  = 1'b1;
        kinds[LINK_ERR_BCID] = 1'b1;
      end
      F_WRONG_ID: kinds[LINK_ERR_BCID] = 1'b1;
      F_LINK_ID: kinds[LINK_ERR_LINK_ID] = 1'b1;
      F_SOURCE: kinds[LINK_ERR_SOURCE] = 1'b1;
      F_DROP: kinds[LINK_ERR_MISSING] = 1'b1;
      F_EXTRA_START, F_GAP: kinds[LINK_ERR_FRAMING] = 1'b1;
      F_SPURIOUS: begin
        kinds[LINK_ERR_MISSING] = 1'b1;
        kinds[LINK_ERR_FRAMING] = 1'b1;
      end
      default: ;
    endcase
    return kinds;
  endfunction

  task automatic add_fault(input int link, input int xing, input fault_e kind, input bit counts);
    bit [LINK_ERR_KINDS-1:0] kinds;
    fault[key(xing, link)] = kind;
    kinds = fault_errors(kind);
    if (counts) begin
      for (int error_kind = 0; error_kind < LINK_ERR_KINDS; error_kind++) begin
        intent_err[link][error_kind] += int'(kinds[error_kind]);
      end
    end
  endtask

  // Drive every input for the next cycle
  always @(posedge clk) begin
    int relative;
    int xing;
    int word;
    bit silent;

    cycle <= cycle + 1;

    if (reset_request > 0) begin
      rst_n <= 1'b0;
      reset_request <= reset_request - 1;
    end else begin
      rst_n <= 1'b1;
    end

    ctrl.resync <= resync_request;
    ctrl.realign <= realign_request;
    resync_request <= 1'b0;
    realign_request <= 1'b0;
    ctrl.link_enable <= enable_setting;

    // The register file clears the arming once the marker has been sent
    if (arm_request) begin
      menu_armed = 1'b1;
      arm_cycle  = cycle + 1;
      arm_request <= 1'b0;
    end else if (ctrl.menu_marker_sent === 1'b1 || !rst_n) begin
      menu_armed = 1'b0;
    end
    ctrl.menu_armed <= menu_armed;

    // Strobe and bc0
    relative = cycle + 1 - source_t0;
    xing = relative / XING_CYCLES;
    if (extra_strobe.exists(cycle + 1)) begin
      bx_strobe <= 1'b1;
      bc0 <= 1'b0;
    end else if (source_on && relative >= 0 && relative % XING_CYCLES == 0 && xing != strobe_drop_xing) begin
      bx_strobe <= 1'b1;
      bc0 <= bunch_of(xing) == 0;
    end else begin
      bx_strobe <= 1'b0;
      bc0 <= 1'b0;
    end

    // Link words
    for (int link = 0; link < NUM_LINKS; link++) begin
      relative = cycle + 1 - source_t0 - offset[link];
      if (source_on && relative >= 0) begin
        xing   = relative / XING_CYCLES;
        word   = relative % XING_CYCLES;
        silent = xing >= silent_from[link] && xing < silent_to[link];
        if (word == 0) begin
          build_frame(link, xing);
        end
        link_valid[link] <= frame_valid[link][word] && !silent;
        link_start[link] <= frame_start[link][word] && !silent;
        link_data[link]  <= frame_word[link][word];
      end else begin
        link_valid[link] <= 1'b0;
        link_start[link] <= 1'b0;
        link_data[link]  <= '0;
      end
    end
  end

  // Check a read start against the burst's list
  task automatic check_burst_read(input int read_cycle);
    expected_read_t expected;
    if (read_cycle <= burst_watch_from || read_cycle > burst_watch_to) return;
    burst_reads_seen++;
    while (burst_reads.size() > 0 && burst_reads[0].cycle < read_cycle) begin
      errors++;
      $error("burst: no read at cycle %0d", burst_reads.pop_front().cycle);
    end
    if (burst_reads.size() == 0 || burst_reads[0].cycle != read_cycle) begin
      errors++;
      $error("burst: read at cycle %0d, none expected", read_cycle);
      return;
    end
    expected = burst_reads.pop_front();
    if (raw.sb.seq !== SEQ_W'(expected.seq) || raw.sb.bcid !== BCID_W'(expected.bcid)
        || raw.sb.bcid_locked !== expected.bcid_locked) begin
      errors++;
      $error("burst: read at cycle %0d seq %0d ID %0d locked %b, expected %0d %0d %0b",
             read_cycle, raw.sb.seq, raw.sb.bcid, raw.sb.bcid_locked, SEQ_W'(expected.seq),
             expected.bcid, expected.bcid_locked);
    end
    if (expected.all_bad && raw.sb.bad_links !== '1) begin
      errors++;
      $error("burst: old-lock read at cycle %0d has bad links %h, expected all bad", read_cycle,
             raw.sb.bad_links);
    end
  endtask

  // Check the raw stream against the source's intent
  always @(posedge clk) begin
    int relative;
    int xing;
    bit expect_bad;
    logic [LINK_W-1:0] payload_word;
    logic [NUM_ROWS-1:0] timing_bits;

    if (rst_n && raw.sb.valid === 1'b1 && raw.sb.menu_switch === 1'b1) begin
      markers_seen++;
      if (raw.sb.bcid != '0 || cycle - LINK_RX_READ_DEPTH < arm_cycle) begin
        errors++;
        $error("marker on crossing ID %0d read at %0d, armed at %0d", raw.sb.bcid,
               cycle - LINK_RX_READ_DEPTH, arm_cycle);
      end
      if (cycle - LINK_RX_READ_DEPTH - XING_CYCLES * orbit >= arm_cycle) begin
        errors++;
        $error("marker skipped an earlier crossing with ID 0");
      end
    end
    if (rst_n && raw.sb.valid === 1'b1 && raw.sb.bad_links != '1) begin
      good_beats++;
    end

    // Compare each read start after a burst with the expected list
    if (raw.sb.valid === 1'b1 && raw.sb.group == '0) begin
      check_burst_read(cycle - LINK_RX_READ_DEPTH);
    end

    if (intent_on && raw.sb.valid === 1'b1) begin
      relative = cycle - int'(raw.sb.group) - delay - LINK_RX_READ_DEPTH - source_t0;
      if (relative % XING_CYCLES != 0) begin
        errors++;
        $error("group %0d at cycle %0d is not at S(n) + %0d + %0d + group", raw.sb.group, cycle,
               delay, LINK_RX_READ_DEPTH);
      end
      xing = relative / XING_CYCLES;
      if (xing >= intent_from && xing <= intent_to) begin
        intent_beats++;
        if (first_checked < 0) first_checked = xing;
        if (raw.sb.bcid != BCID_W'(bunch_of(xing))) begin
          errors++;
          $error("crossing %0d carries ID %0d, expected %0d", xing, raw.sb.bcid, bunch_of(xing));
        end
        for (int link = 0; link < NUM_LINKS; link++) begin
          if (xing >= skip_from[link] && xing <= skip_to[link]) continue;
          expect_bad = always_bad[link] || !enable_setting[link]
                     || (xing >= silent_from[link] && xing < silent_to[link])
                     || (fault.exists(key(xing, link)) && fault[key(xing, link)] != F_NONE);
          if (raw.sb.bad_links[link] !== expect_bad) begin
            errors++;
            $error("crossing %0d link %0d bad flag %b, expected %0b", xing, link,
                   raw.sb.bad_links[link], expect_bad);
          end else if (!expect_bad) begin
            payload_word = sent_payload[key(xing, link)][int'(raw.sb.group)*LINK_W+:LINK_W];
            timing_bits  = sent_timing[key(xing, link)];
            for (int row = 0; row < ROWS_PER_GROUP; row++) begin
              if (raw.rows[row][link] !== payload_word[16*row+:16]) begin
                errors++;
                $error("crossing %0d link %0d row %0d tower %h, sent %h", xing, link,
                       4 * int'(raw.sb.group) + row, raw.rows[row][link], payload_word[16*row+:16]);
              end
              if (raw.timing[row][link] !== timing_bits[ROWS_PER_GROUP*int'(raw.sb.group)+row]) begin
                errors++;
                $error("crossing %0d link %0d row %0d timing bit %b, sent %b", xing, link,
                       4 * int'(raw.sb.group) + row, raw.timing[row][link],
                       timing_bits[ROWS_PER_GROUP*int'(raw.sb.group)+row]);
              end
            end
          end else begin
            for (int row = 0; row < ROWS_PER_GROUP; row++) begin
              if (raw.timing[row][link] !== 1'b0) begin
                errors++;
                $error("crossing %0d bad link %0d row %0d carries a timing bit", xing, link,
                       4 * int'(raw.sb.group) + row);
              end
            end
          end
        end
      end
    end
  end

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_until(input int target);
    while (cycle < target) @(negedge clk);
  endtask

  // Cycle of the strobe of source crossing xing
  function automatic int xing_cycle(input int xing);
    return source_t0 + XING_CYCLES * xing;
  endfunction

  function automatic int first_bc0_xing();
    return (orbit - source_bunch0) % orbit;
  endfunction

  // Reset, then start the source so that its first strobe is at a chosen phase
  task automatic start_run(input int first_strobe_delay);
    reset_request = 5;
    wait_cycles(7);
    source_t0 = cycle + 1 + first_strobe_delay;
    source_on = 1'b1;
  endtask

  task automatic random_offsets(input int largest);
    for (int link = 0; link < NUM_LINKS; link++) begin
      offset[link] = $urandom_range(largest);
    end
  endtask

  // Place link i at phase i mod 10, or at random offsets up to spread
  task automatic relock_offsets();
    if (spread < 0) begin
      for (int link = 0; link < NUM_LINKS; link++) offset[link] = link % XING_CYCLES;
    end else begin
      random_offsets(spread);
    end
  endtask

  // Check the first crossing of a lock seen on the raw stream, and that every link is locked
  task automatic check_first_crossing(input int expected, input string lock);
    if (first_checked != expected) begin
      errors++;
      $error("first crossing of %s on the raw stream is %0d, expected %0d", lock, first_checked,
             expected);
    end
  endtask

  task automatic check_links_locked(input string when);
    if (ctrl.link_locked != '1) begin
      errors++;
      $error("links locked %h %s", ctrl.link_locked, when);
    end
  endtask

  // Inject faults on random links and crossings
  task automatic random_faults(input int count, input fault_e kind, input int from, input int to);
    int link;
    int xing;
    fault_e chosen;
    for (int index = 0; index < count; index++) begin
      do begin
        link = $urandom_range(NUM_LINKS - 1);
        xing = from + $urandom_range(to - from);
      end while (fault.exists(
          key(xing, link)
      ) || fault.exists(
          key(xing - 1, link)
      ) || fault.exists(
          key(xing + 1, link)
      ));
      chosen = kind == F_NONE ? fault_e'(1 + $urandom_range(F_SPURIOUS - 1)) : kind;
      add_fault(link, xing, chosen, 1'b1);
    end
  endtask

  task automatic check_counts(input string what);
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int kind = 0; kind < LINK_ERR_KINDS; kind++) begin
        if (model.dut_err[link][kind] != intent_err[link][kind]) begin
          errors++;
          $error("%s: link %0d error kind %0d counted %0d, injected %0d", what, link, kind,
                 model.dut_err[link][kind], intent_err[link][kind]);
        end
      end
    end
  endtask

  // Scenarios
  task automatic run_faults(input fault_e kind, input int count);
    int first;
    int last;
    random_offsets(spread < 0 ? delay - ALIGN_DELAY_MIN : spread);
    start_run($urandom_range(9));
    first = first_bc0_xing() + 2;
    last  = xings - 10;
    random_faults(count, kind, first, last);
    intent_on = 1'b1;
    intent_from = first_bc0_xing();
    intent_to = last;
    check_intent_errors = 1'b1;
    wait_until(xing_cycle(xings));
  endtask

  task automatic run_late();
    random_offsets(delay - ALIGN_DELAY_MIN);
    offset[5] = delay - ALIGN_DELAY_MIN + 1 + $urandom_range(10);
    offset[6] = delay + $urandom_range(5);
    always_bad[5] = 1'b1;
    always_bad[6] = 1'b1;
    start_run($urandom_range(9));
    intent_on   = 1'b1;
    intent_from = first_bc0_xing();
    intent_to   = xings - 10;
    wait_until(xing_cycle(xings));
    if (model.dut_err[5][LINK_ERR_OVERFLOW] == 0) begin
      errors++;
      $error("late link counted no overflow");
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (link != 5 && link != 6 && model.dut_err[link][LINK_ERR_OVERFLOW] != 0) begin
        errors++;
        $error("link %0d counted overflows", link);
      end
    end
  endtask

  task automatic run_lag_limit();
    random_offsets(delay - ALIGN_DELAY_MIN);
    offset[3] = XING_CYCLES * LINK_LAG_MAX + $urandom_range(9);
    offset[4] = XING_CYCLES * (LINK_LAG_MAX + 1) + $urandom_range(9);
    always_bad[3] = 1'b1;
    always_bad[4] = 1'b1;
    start_run($urandom_range(9));
    intent_on   = 1'b1;
    intent_from = first_bc0_xing();
    intent_to   = xings - 10;
    wait_until(xing_cycle(xings));
    if (ctrl.link_locked[3] !== 1'b1 || ctrl.link_locked[4] !== 1'b0) begin
      errors++;
      $error("lag %0d link locked %b, lag %0d link locked %b", LINK_LAG_MAX, ctrl.link_locked[3],
             LINK_LAG_MAX + 1, ctrl.link_locked[4]);
    end
    for (int kind = 0; kind < LINK_ERR_KINDS; kind++) begin
      if (model.dut_err[4][kind] != 0) begin
        errors++;
        $error("unlocked link 4 counted errors of kind %0d", kind);
      end
    end
  endtask

  // Release reset just before a bc0, so that early frames belong to crossings before the lock
  task automatic run_early_bc0();
    int bc0_xing;
    random_offsets(delay - ALIGN_DELAY_MIN);
    start_run($urandom_range(9));
    bc0_xing = first_bc0_xing() + 2 * orbit;
    wait_until(xing_cycle(bc0_xing) - 5 - 1 - $urandom_range(8));
    reset_request = 4;
    $display("reset released at cycle %0d, bc0 at %0d", cycle + 5, xing_cycle(bc0_xing));
    wait_cycles(8);
    intent_on = 1'b1;
    intent_from = bc0_xing;
    intent_to = xings - 10;
    check_intent_errors = 1'b1;
    wait_until(xing_cycle(xings));
  endtask

  task automatic run_skew();
    int lowest;
    random_offsets(delay - ALIGN_DELAY_MIN);
    offset[$urandom_range(NUM_LINKS-1)] = 0;
    offset[$urandom_range(NUM_LINKS-1)] = delay - ALIGN_DELAY_MIN;
    start_run($urandom_range(9));
    lowest = first_bc0_xing();
    intent_on = 1'b1;
    intent_from = lowest;
    intent_to = xings - 10;
    check_intent_errors = 1'b1;
    wait_until(xing_cycle(xings));
  endtask

  task automatic run_silent();
    int first;
    random_offsets(delay - ALIGN_DELAY_MIN);
    start_run($urandom_range(9));
    first = first_bc0_xing() + 3;
    silent_from[9] = first;
    silent_to[9] = first + orbit + orbit / 2;
    silent_from[10] = 0;
    silent_to[10] = xings + 100;
    intent_err[9][LINK_ERR_MISSING] = silent_to[9] - silent_from[9];
    intent_on = 1'b1;
    intent_from = first_bc0_xing();
    intent_to = xings - 10;
    check_intent_errors = 1'b1;
    wait_until(xing_cycle(xings));
  endtask

  task automatic run_drop_spurious();
    int first;
    random_offsets(delay - ALIGN_DELAY_MIN);
    start_run($urandom_range(9));
    first = first_bc0_xing() + 5;
    add_fault(3, first, F_DROP, 1'b1);
    add_fault(4, first + 3, F_EXTRA_START, 1'b1);
    add_fault(5, first + 6, F_SPURIOUS, 1'b1);
    intent_on = 1'b1;
    intent_from = first_bc0_xing();
    intent_to = xings - 10;
    check_intent_errors = 1'b1;
    wait_until(xing_cycle(xings));
  endtask

  task automatic run_first_header();
    random_offsets(delay - ALIGN_DELAY_MIN);
    offset[7] = $urandom_range(9);
    start_run($urandom_range(9));
    add_fault(7, first_bc0_xing(), F_HEADER_LAG, 1'b0);
    intent_on = 1'b1;
    intent_from = first_bc0_xing();
    intent_to = xings - 10;
    check_intent_errors = 1'b1;
    wait_until(xing_cycle(xings));
    if (ctrl.link_locked[7] !== 1'b1) begin
      errors++;
      $error("link 7 did not lock after its corrupted first header");
    end
  endtask

  task automatic run_realign();
    int realign_xing;
    random_offsets(delay - ALIGN_DELAY_MIN);
    start_run($urandom_range(9));
    realign_xing = xings / 2;
    random_faults(6, F_NONE, first_bc0_xing() + 2, realign_xing - 10);
    intent_on   = 1'b1;
    intent_from = first_bc0_xing();
    intent_to   = xings - 10;
    for (int link = 0; link < NUM_LINKS; link++) begin
      skip_from[link] = realign_xing - 7;
      skip_to[link]   = realign_xing + 2;
    end
    wait_until(xing_cycle(realign_xing) + $urandom_range(9));
    $display("realign at cycle %0d", cycle);
    realign_request = 1'b1;
    wait_until(xing_cycle(xings));
  endtask

  task automatic run_reset_phases();
    int good_before;
    random_offsets(delay - ALIGN_DELAY_MIN);
    start_run($urandom_range(9));
    wait_cycles(XING_CYCLES * 2 * orbit);
    for (int phase = 0; phase < XING_CYCLES; phase++) begin
      while ((cycle + 5 - source_t0) % XING_CYCLES != phase) @(negedge clk);
      reset_request = 4;
      good_before   = good_beats;
      $display("reset released at phase %0d, cycle %0d", phase, cycle + 5);
      wait_cycles(XING_CYCLES * (2 * orbit + 10));
      if (good_beats == good_before || ctrl.link_locked != '1) begin
        errors++;
        $error("links did not recover after reset at phase %0d", phase);
      end
    end
  endtask

  task automatic run_phase_step();
    int good_before;
    int old_t0;
    int step_cycles;
    random_offsets(delay - ALIGN_DELAY_MIN);
    start_run($urandom_range(9));
    intent_on   = 1'b1;
    intent_from = first_bc0_xing();
    intent_to   = xings / 2 - 8;
    wait_until(xing_cycle(xings / 2));
    intent_on = 1'b0;
    old_t0 = source_t0;
    step_cycles = 3 + $urandom_range(4);
    source_t0 = source_t0 + step_cycles;
    $display("strobe phase step of %0d cycles at cycle %0d", step_cycles, cycle);

    // Resync just after a crossing start, so that the new phase starts a crossing whose read
    // would overlap the last one
    wait_cycles(XING_CYCLES * (orbit + 5));
    while ((cycle - old_t0) % XING_CYCLES != 0) @(negedge clk);
    resync_request = 1'b1;
    $display("resync at cycle %0d", cycle + 1);
    good_before = good_beats;
    wait_cycles(XING_CYCLES * (2 * orbit + 10));
    if (good_beats == good_before || ctrl.link_locked != '1) begin
      errors++;
      $error("links did not recover after the resync");
    end
    if (model.dut_strobe_err == 0 || model.dut_bc0_err == 0) begin
      errors++;
      $error("the phase step caused no strobe or bc0 error");
    end
  endtask

  // Reset for a single cycle at every phase of a crossing, so that some resets meet towers on
  // the raw stream
  task automatic run_reset_short();
    int good_before;
    random_offsets(delay - ALIGN_DELAY_MIN);
    start_run($urandom_range(9));
    wait_cycles(XING_CYCLES * 2 * orbit);
    for (int phase = 0; phase < XING_CYCLES; phase++) begin
      while ((cycle + 1 - source_t0) % XING_CYCLES != phase) @(negedge clk);
      reset_request = 1;
      good_before   = good_beats;
      $display("one-cycle reset at phase %0d, cycle %0d", phase, cycle + 1);
      wait_cycles(XING_CYCLES * (2 * orbit + 10));
      if (good_beats == good_before || ctrl.link_locked != '1) begin
        errors++;
        $error("links did not recover after the reset at phase %0d", phase);
      end
    end
  endtask

  // Resync after the start of crossing x0 and lock again on a new strobe phase with bc0, so
  // that the reads of the old crossings come after the new lock's first frames. A strobe
  // without bc0 and a second resync can come in between, for a short lock whose crossing is
  // lost.
  task automatic run_relock();
    int seq_mod;
    int resync_at;
    int extra_at;
    int resync2_at;
    int lock_at;
    int x0;
    int start0;
    int last_read;
    int new_first;

    if (!$value$plusargs("seqmod=%d", seq_mod)) seq_mod = $urandom_range(SLOTS - 1);
    if (!$value$plusargs("resync_at=%d", resync_at)) resync_at = 1 + $urandom_range(19);
    if (!$value$plusargs("lock_at=%d", lock_at)) lock_at = resync_at + 1 + $urandom_range(14);
    if (!$value$plusargs("extra_at=%d", extra_at)) extra_at = -1;
    if (!$value$plusargs("resync2_at=%d", resync2_at)) resync2_at = -1;
    relock_offsets();

    // Run the old lock with checks up to a crossing whose sequence number is seq_mod mod 8
    start_run($urandom_range(9));
    x0 = first_bc0_xing() + orbit + SLOTS;
    while (x0 % SLOTS != seq_mod) x0++;
    start0 = xing_cycle(x0);
    intent_on = 1'b1;
    intent_from = first_bc0_xing();
    intent_to = x0 - SLOTS;
    check_intent_errors = 1'b1;
    $display("crossing %0d starts at cycle %0d: resync at +%0d, strobe at +%0d, new lock at +%0d",
             x0, start0, resync_at, extra_at, lock_at);
    if (resync2_at >= 0) $display("second resync at +%0d", resync2_at);

    // Move the source to the new phase, crossing 0 with bc0
    wait_until(start0 + resync_at - 1);
    resync_request = 1'b1;
    intent_on = 1'b0;
    source_t0 = start0 + lock_at;
    source_bunch0 = 0;
    if (extra_at >= 0) extra_strobe[start0 + extra_at] = 1'b1;
    if (resync2_at >= 0) begin
      wait_until(start0 + resync2_at - 1);
      resync_request = 1'b1;
    end

    // A crossing that starts less than 10 cycles after the last one read is lost
    last_read = XING_CYCLES * ((resync_at - 1) / XING_CYCLES);
    if (extra_at >= 0 && extra_at - last_read >= XING_CYCLES) last_read = extra_at;
    new_first = lock_at - last_read >= XING_CYCLES ? 0 : 1;

    // Check the new lock from its first crossing sent, once the old reads have left
    wait_until(xing_cycle(new_first) + delay + LINK_RX_READ_DEPTH - 1);
    first_checked = -1;
    intent_on = 1'b1;
    intent_from = new_first;
    intent_to = xings - 10;
    wait_until(xing_cycle(xings));
    check_first_crossing(new_first, "the new lock");
    check_links_locked("after the relock");
  endtask

  // Resync count times after crossing x0, each resync followed by a strobe without bc0, and
  // let the last lock run on with bc0 at its crossing bc0_at
  task automatic resync_burst(input int x0, input int count, input int spacing,
                              input int first_at, input int bc0_at, input int check_to);
    int start0;
    int first_resync;
    int lock_cycle;
    int last_read;
    int strobe_cycle;
    int oldest;

    start0 = xing_cycle(x0);
    first_resync = start0 + first_at;
    lock_cycle = first_resync + spacing * (count - 1) + 1;
    $display("crossing %0d starts at cycle %0d: %0d resyncs from +%0d, %0d apart, new lock at +%0d",
             x0, start0, count, first_at, spacing, lock_cycle - start0);

    // Expect the old crossings read after the first resync with every link bad
    burst_reads.delete();
    oldest = x0;
    while (oldest > 0 && xing_cycle(oldest - 1) + delay > first_resync) oldest--;
    for (int xing = oldest; xing <= x0; xing++) begin
      burst_reads.push_back('{cycle: xing_cycle(xing) + delay, seq: xing, bcid: bunch_of(xing),
                              bcid_locked: 1'b1, all_bad: 1'b1});
    end

    // Expect one crossing of each burst lock, lost when it starts less than 10 cycles after
    // the last one read. Only the last lock is not cut by a resync before its read.
    last_read = start0;
    for (int index = 0; index < count; index++) begin
      strobe_cycle = first_resync + spacing * index + 1;
      if (strobe_cycle - last_read >= XING_CYCLES) begin
        burst_reads.push_back('{cycle: strobe_cycle + delay, seq: 0, bcid: 0, bcid_locked: 1'b0,
                                all_bad: index < count - 1});
        last_read = strobe_cycle;
      end
    end
    burst_watch_from = first_resync;
    burst_watch_to = lock_cycle + delay + XING_CYCLES - 1;
    $display("%0d reads expected from cycle %0d to %0d", burst_reads.size(), first_resync + 1,
             burst_watch_to);

    // Check the old lock up to the crossings read before the resync
    wait_until(first_resync - 1);
    if (intent_on) check_first_crossing(intent_from, "the lock checked");
    check_links_locked("before the burst");

    // Move the source to the last lock's phase and give the others their strobes
    resync_request = 1'b1;
    intent_on = 1'b0;
    source_t0 = lock_cycle;
    source_bunch0 = orbit - bc0_at;
    for (int index = 0; index < count - 1; index++) begin
      extra_strobe[first_resync + spacing * index + 1] = 1'b1;
    end
    for (int index = 1; index < count; index++) begin
      wait_until(first_resync + spacing * index - 1);
      resync_request = 1'b1;
    end

    // Check the last lock from its bc0 crossing, once the burst's reads have left
    wait_until(xing_cycle(bc0_at) + delay + LINK_RX_READ_DEPTH - 1);
    while (burst_reads.size() > 0) begin
      errors++;
      $error("burst: no read at cycle %0d", burst_reads.pop_front().cycle);
    end
    burst_watch_to = -1;
    first_checked = -1;
    intent_on = 1'b1;
    intent_from = bc0_at;
    intent_to = check_to;
  endtask

  // Bursts of resyncs, with the settings not given drawn for each burst
  task automatic run_resync_burst();
    int bursts;
    int count;
    int spacing;
    int first_at;
    int bc0_at;
    int x0;
    int next_x0;
    int burst_count;
    int burst_spacing;
    int burst_first_at;
    int burst_bc0_at;

    if (!$value$plusargs("bursts=%d", bursts)) bursts = 1;
    if (!$value$plusargs("resyncs=%d", count)) count = -1;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = -1;
    if (!$value$plusargs("burst_at=%d", first_at)) first_at = -1;
    if (!$value$plusargs("bc0_at=%d", bc0_at)) bc0_at = -1;
    if (bursts < 1 || count == 0 || (spacing >= 0 && spacing < 2) || first_at == 0
        || first_at > XING_CYCLES || bc0_at == 0) begin
      errors++;
      $error("burst settings out of range: %0d bursts, %0d resyncs %0d apart from +%0d, bc0 at %0d",
             bursts, count, spacing, first_at, bc0_at);
      return;
    end
    relock_offsets();

    start_run($urandom_range(9));
    x0 = first_bc0_xing() + orbit + SLOTS + $urandom_range(SLOTS - 1);
    intent_on = 1'b1;
    intent_from = first_bc0_xing();
    intent_to = x0 - SLOTS;
    check_intent_errors = 1'b1;

    for (int burst = 0; burst < bursts; burst++) begin
      burst_count = count >= 0 ? count : 4 + $urandom_range(11);
      burst_spacing = spacing >= 0 ? spacing : 2 + $urandom_range(3);
      burst_first_at = first_at >= 0 ? first_at : 1 + $urandom_range(XING_CYCLES - 1);
      burst_bc0_at = bc0_at >= 0 ? bc0_at : 1 + $urandom_range(3);
      next_x0 = burst_bc0_at + 2 * SLOTS + $urandom_range(SLOTS - 1);
      resync_burst(x0, burst_count, burst_spacing, burst_first_at, burst_bc0_at,
                   burst == bursts - 1 ? xings - 10 : next_x0 - SLOTS);
      x0 = next_x0;
    end

    wait_until(xing_cycle(xings));
    check_first_crossing(intent_from, "the last lock");
    check_links_locked("after the bursts");
    $display("%0d reads checked after the bursts", burst_reads_seen);
    if (burst_reads_seen == 0) begin
      errors++;
      $error("no read was checked after a burst");
    end
  endtask

  task automatic run_reset_mid();
    int good_before;
    random_offsets(delay - ALIGN_DELAY_MIN);
    start_run($urandom_range(9));
    wait_until(xing_cycle(xings / 2) + $urandom_range(9));
    $display("reset at cycle %0d", cycle);
    reset_request = 3 + $urandom_range(10);
    wait_cycles(20);
    good_before = good_beats;
    wait_cycles(XING_CYCLES * (2 * orbit + 10));
    if (good_beats == good_before) begin
      errors++;
      $error("no good crossing after the reset");
    end
  endtask

  task automatic run_menu();
    random_offsets(delay - ALIGN_DELAY_MIN);
    start_run($urandom_range(9));
    arm_request = 1'b1;
    for (int arm = 0; arm < 4; arm++) begin
      wait_until(xing_cycle(first_bc0_xing() + (arm + 1) * orbit + $urandom_range(orbit - 1)
                 ) + $urandom_range(9));
      wait (!menu_armed);

      // Let the last marker leave the read stage first, so that it is checked against the
      // arming that sent it and not against this one
      wait_cycles(LINK_RX_READ_DEPTH + 1);
      arm_request = 1'b1;
      $display("menu armed at cycle %0d", cycle + 1);
    end
    wait_until(xing_cycle(first_bc0_xing() + 9 * orbit));
    if (markers_seen != 5) begin
      errors++;
      $error("%0d menu markers, expected 5", markers_seen);
    end
  endtask

  task automatic run_enable();
    int off_xing;
    random_offsets(delay - ALIGN_DELAY_MIN);
    enable_setting[2] = 1'b0;
    start_run($urandom_range(9));
    intent_on = 1'b1;
    intent_from = first_bc0_xing();
    intent_to = xings - 10;
    off_xing = xings / 3;
    skip_from[6] = off_xing - 7;
    skip_to[6] = off_xing + 20;
    wait_until(xing_cycle(off_xing) + $urandom_range(9));
    $display("link 6 disabled at cycle %0d", cycle);
    enable_setting[6] = 1'b0;
    wait_cycles(XING_CYCLES * 12);
    $display("link 6 enabled at cycle %0d", cycle);
    enable_setting[6] = 1'b1;
    wait_until(xing_cycle(xings));
  endtask

  task automatic run_random();
    random_offsets(delay - ALIGN_DELAY_MIN);
    start_run($urandom_range(9));
    random_faults(xings / 4, F_NONE, first_bc0_xing() + 2, xings - 10);
    for (int index = 0; index < 3; index++) begin
      int link;
      int from;
      link = $urandom_range(NUM_LINKS - 1);
      from = first_bc0_xing() + 2 + $urandom_range(xings - 30);
      if (silent_to[link] == -1) begin
        silent_from[link] = from;
        silent_to[link]   = from + 1 + $urandom_range(12);
        for (int xing = from - 1; xing <= silent_to[link]; xing++) begin
          if (fault.exists(key(xing, link))) begin
            for (int kind = 0; kind < LINK_ERR_KINDS; kind++) begin
              intent_err[link][kind] -= int'(fault_errors(fault[key(xing, link)]) [kind]);
            end
            fault.delete(key(xing, link));
          end
        end
        intent_err[link][LINK_ERR_MISSING] += silent_to[link] - silent_from[link];
      end
    end
    intent_on = 1'b1;
    intent_from = first_bc0_xing();
    intent_to = xings - 10;
    check_intent_errors = 1'b1;
    wait_until(xing_cycle(xings));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "faults";
    void'($value$plusargs("orbit=%d", orbit));
    void'($value$plusargs("delay=%d", delay));
    void'($value$plusargs("xings=%d", xings));
    void'($value$plusargs("spread=%d", spread));
    for (int link = 0; link < NUM_LINKS; link++) begin
      offset[link] = 0;
      silent_from[link] = -1;
      silent_to[link] = -1;
      skip_from[link] = -1;
      skip_to[link] = -2;
      always_bad[link] = 1'b0;
      for (int kind = 0; kind < LINK_ERR_KINDS; kind++) begin
        intent_err[link][kind] = 0;
      end
    end
    source_bunch0 = orbit - 2 - $urandom_range(3);
    ctrl.orbit_length = BCID_W'(orbit);
    ctrl.align_delay = ALIGN_DELAY_W'(delay);
    ctrl.link_enable = '1;
    ctrl.resync = 1'b0;
    ctrl.realign = 1'b0;
    ctrl.menu_armed = 1'b0;
    $display("test %s: orbit %0d, align delay %0d, %0d crossings", test_name, orbit, delay, xings);

    case (test_name)
      "faults": begin
        int kind;
        int count;
        if (!$value$plusargs("kind=%d", kind)) kind = 0;
        if (!$value$plusargs("count=%d", count)) count = 8;
        run_faults(fault_e'(kind), count);
      end
      "late": run_late();
      "skew": run_skew();
      "lag_limit": run_lag_limit();
      "early_bc0": run_early_bc0();
      "silent": run_silent();
      "drop_spurious": run_drop_spurious();
      "first_header": run_first_header();
      "realign": run_realign();
      "reset_phases": run_reset_phases();
      "phase_step": run_phase_step();
      "reset_mid": run_reset_mid();
      "reset_short": run_reset_short();
      "relock": run_relock();
      "resync_burst": run_resync_burst();
      "menu": run_menu();
      "enable": run_enable();
      "random": run_random();
      default: begin
        errors++;
        $error("unknown test %s", test_name);
      end
    endcase

    // Drain and compare
    wait_cycles(SETTLE_CYCLES);
    model.final_check();
    if (check_intent_errors) begin
      check_counts("intent");
    end
    if (model.beats_checked == 0) begin
      errors++;
      $error("the model checked no raw group");
    end
    if (intent_on && intent_beats == 0) begin
      errors++;
      $error("no raw group fell in the intent window");
    end
    $display("checked %0d raw groups against the model, %0d against the source, %0d reads",
             model.beats_checked, intent_beats, model.reads_done);
    $display("strobe errors %0d, bc0 errors %0d, markers %0d", model.dut_strobe_err,
             model.dut_bc0_err, model.dut_markers);
    if (errors == 0 && model.mismatches == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors, %0d model mismatches", errors, model.mismatches);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
