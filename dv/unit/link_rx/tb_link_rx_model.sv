// Link receiver reference model and scoreboard

module tb_link_rx_model
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Inputs of the unit
    input logic                                 bx_strobe,
    input logic                                 bc0,
    input logic [    NUM_LINKS-1:0]             link_valid,
    input logic [    NUM_LINKS-1:0]             link_start,
    input logic [    NUM_LINKS-1:0][LINK_W-1:0] link_data,
    input logic [       BCID_W-1:0]             orbit_length,
    input logic [ALIGN_DELAY_W-1:0]             align_delay,
    input logic [    NUM_LINKS-1:0]             link_enable,
    input logic                                 resync,
    input logic                                 realign,
    input logic                                 menu_armed,

    // Outputs of the unit
    input logic                                                   phase_locked,
    input logic                                                   bcid_locked,
    input logic                                                   xing_start,
    input logic          [         SEQ_W-1:0]                     xing_seq,
    input logic          [        BCID_W-1:0]                     xing_bcid,
    input logic          [     NUM_LINKS-1:0][LINK_ERR_KINDS-1:0] link_err,
    input logic                                                   strobe_err,
    input logic                                                   bc0_err,
    input logic                                                   menu_marker_sent,
    input sideband_t                                              sb,
    input raw_tower_t    [ROWS_PER_GROUP-1:0][      NUM_COLS-1:0] rows,
    input group_timing_t                                          timing
);

  typedef enum int {
    UNLOCKED,
    ATTEMPT,
    LOCKED
  } link_state_e;

  typedef struct {
    int unsigned due;
    sideband_t sb;
    raw_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows;
    group_timing_t timing;
  } beat_t;

  typedef struct {
    int unsigned due;
    int xing;
  } read_t;

  localparam int NEVER = -1000;

  // Scoreboard results
  int mismatches = 0;
  int beats_checked = 0;
  int reads_done = 0;
  int exp_err[NUM_LINKS][LINK_ERR_KINDS];
  int pending_err[NUM_LINKS][LINK_ERR_KINDS];
  int registered_err[NUM_LINKS][LINK_ERR_KINDS];
  int dut_err[NUM_LINKS][LINK_ERR_KINDS];
  int exp_strobe_err = 0;
  int dut_strobe_err = 0;
  int exp_bc0_err = 0;
  int dut_bc0_err = 0;
  int exp_markers = 0;
  int dut_markers = 0;

  // Timer
  int unsigned cycle = 0;
  bit reset_seen = 1'b0;
  bit m_phase_locked;
  bit m_bcid_locked;
  int m_last_start;
  int m_xing;
  int m_bcid;
  int m_seq;
  bit expect_start;
  int expect_start_xing;

  // Crossings by absolute index
  int table_bcid[int];
  int table_seq[int];
  bit table_bcid_locked[int];
  int table_start[int];

  // Reads and expected beats
  read_t reads[$];
  beat_t beats[$];
  int last_accept;

  // Links
  link_state_e state[NUM_LINKS];
  int lock_phase[NUM_LINKS];
  int lock_lag[NUM_LINKS];
  int word_count[NUM_LINKS];
  logic [LINK_W-1:0] frame_words[NUM_LINKS][FRAME_WORDS];
  bit frame_header[NUM_LINKS];
  bit frame_framing[NUM_LINKS];
  bit frame_overflow[NUM_LINKS];
  int frame_xing[NUM_LINKS];
  int frame_phase[NUM_LINKS];

  // Alignment slots
  bit slot_unread[NUM_LINKS][SLOTS];
  bit slot_good[NUM_LINKS][SLOTS];
  int slot_xing[NUM_LINKS][SLOTS];
  int slot_trailer[NUM_LINKS][SLOTS];
  logic [LINK_W-1:0] slot_data[NUM_LINKS][SLOTS][PAYLOAD_WORDS];
  logic [NUM_ROWS-1:0] slot_timing[NUM_LINKS][SLOTS];

  // CRC-16-CCITT, bit by bit
  function automatic logic [CRC_W-1:0] frame_crc(input logic [LINK_W-1:0] words[FRAME_WORDS]);
    logic [15:0] crc;
    logic feedback;
    crc = 16'hFFFF;
    for (int word = 0; word < FRAME_WORDS - 1; word++) begin
      for (int bit_index = 63; bit_index >= 0; bit_index--) begin
        feedback = crc[15] ^ words[word][bit_index];
        crc = (crc << 1) ^ (feedback ? 16'h1021 : 16'h0000);
      end
    end
    return crc;
  endfunction

  function automatic int wrap(input int value, input int modulus);
    int result;
    result = value % modulus;
    if (result < 0) begin
      result += modulus;
    end
    return result;
  endfunction

  function automatic int slot_of(input int seq_number);
    return wrap(seq_number, SLOTS);
  endfunction

  // Forget a link's lock and stored frames
  task automatic clear_link(input int link);
    state[link] = UNLOCKED;
    word_count[link] = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_unread[link][slot] = 1'b0;
      slot_good[link][slot] = 1'b0;
      slot_trailer[link][slot] = NEVER;
      slot_xing[link][slot] = NEVER;
    end
  endtask

  task automatic clear_all();
    m_phase_locked = 1'b0;
    m_bcid_locked = 1'b0;
    m_last_start = NEVER;
    m_bcid = 0;
    m_seq = 0;
    expect_start = 1'b0;
    last_accept = NEVER;
    reads.delete();
    beats.delete();
    for (int link = 0; link < NUM_LINKS; link++) begin
      clear_link(link);
    end
  endtask

  initial begin
    m_xing = 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int kind = 0; kind < LINK_ERR_KINDS; kind++) begin
        exp_err[link][kind] = 0;
        pending_err[link][kind] = 0;
        registered_err[link][kind] = 0;
        dut_err[link][kind] = 0;
      end
    end
    clear_all();
  end

  // Keep a frame by the crossing it belongs to, which no resync or wrap gives to another
  task automatic store_frame(input int link, input int target_xing, input int now);
    int slot;
    slot = slot_of(table_seq[target_xing]);
    slot_good[link][slot] = 1'b1;
    slot_unread[link][slot] = 1'b1;
    slot_xing[link][slot] = target_xing;
    slot_trailer[link][slot] = now;
    slot_timing[link][slot] = frame_words[link][0][HDR_TIMING_LSB+:NUM_ROWS];
    for (int word = 0; word < PAYLOAD_WORDS; word++) begin
      slot_data[link][slot][word] = frame_words[link][word+1];
    end
  endtask

  // Read of one crossing for all links
  task automatic do_read(input int xing, input int now);
    int seq_number;
    int slot;
    bit accept;
    logic [NUM_LINKS-1:0] good;
    beat_t beat;
    bit marker;

    seq_number = table_seq[xing];
    slot = slot_of(seq_number);
    accept = now >= last_accept + XING_CYCLES;
    for (int link = 0; link < NUM_LINKS; link++) begin
      good[link] = link_enable[link] && state[link] == LOCKED && slot_good[link][slot]
                 && slot_xing[link][slot] == xing && slot_trailer[link][slot] <= now - 2;
    end
    marker = accept && menu_armed && table_bcid_locked[xing] && table_bcid[xing] == 0;
    if (marker) begin
      exp_markers++;
    end
    if (marker != menu_marker_sent) begin
      mismatches++;
      $error("model: cycle %0d menu marker %0b, expected %0b", now, menu_marker_sent, marker);
    end
    if (accept) begin
      last_accept = now;
      reads_done++;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        beat.due = now + LINK_RX_READ_DEPTH + group;
        beat.sb = '0;
        beat.sb.valid = 1'b1;
        beat.sb.group = GROUP_W'(group);
        beat.sb.bcid = BCID_W'(table_bcid[xing]);
        beat.sb.seq = SEQ_W'(seq_number);
        beat.sb.bad_links = ~good;
        beat.sb.menu_switch = marker && group == 0;
        beat.sb.bcid_locked = table_bcid_locked[xing];
        beat.sb.bcid_locked = table_bcid_locked[xing];
        for (int link = 0; link < NUM_LINKS; link++) begin
          for (int row = 0; row < ROWS_PER_GROUP; row++) begin
            beat.rows[row][link] = good[link] ? slot_data[link][slot][group][16*row+:16] : '0;
            beat.timing[row][link] = good[link] && slot_timing[link][slot][ROWS_PER_GROUP*group+row];
          end
        end
        beats.push_back(beat);
      end
    end

    // Release the slot, keeping a frame whose trailer came too late for this read and a frame
    // of a later crossing
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (slot_trailer[link][slot] <= now - 2 && slot_xing[link][slot] <= xing) begin
        slot_good[link][slot]   = 1'b0;
        slot_unread[link][slot] = 1'b0;
      end
    end
  endtask

  // End of a locked frame period
  task automatic end_period(input int link, input int now);
    bit [LINK_ERR_KINDS-1:0] errors;
    logic [LINK_W-1:0] header;
    int expected_bcid;
    int target;

    errors = '0;
    header = frame_words[link][0];
    target = table_seq[frame_xing[link]] - lock_lag[link];
    expected_bcid = wrap(table_bcid[frame_xing[link]] - lock_lag[link], int'(orbit_length));
    if (frame_header[link]) begin
      if (int'(header[11:0]) != expected_bcid) errors[LINK_ERR_BCID] = 1'b1;
      if (int'(header[20:16]) != link) errors[LINK_ERR_LINK_ID] = 1'b1;
      if (header[24]) errors[LINK_ERR_SOURCE] = 1'b1;
      if (link_valid[link] && frame_crc(frame_words[link]) != frame_words[link][9][15:0]) begin
        errors[LINK_ERR_CRC] = 1'b1;
      end
      if (frame_overflow[link]) errors[LINK_ERR_OVERFLOW] = 1'b1;
    end
    if (frame_header[link] && frame_framing[link]) errors[LINK_ERR_FRAMING] = 1'b1;
    for (int kind = 0; kind < LINK_ERR_KINDS; kind++) begin
      pending_err[link][kind] += int'(errors[kind]);
    end
    if (frame_header[link] && errors == '0 && target >= 0) begin
      store_frame(link, frame_xing[link] - lock_lag[link], now);
    end
  endtask

  // End of a lock attempt
  task automatic end_attempt(input int link, input int now);
    logic [LINK_W-1:0] header;
    int header_bcid;
    int lag;
    int target;
    bit pass;

    header = frame_words[link][0];
    header_bcid = int'(header[11:0]);
    lag = wrap(table_bcid[frame_xing[link]] - header_bcid, int'(orbit_length));
    pass = !frame_framing[link] && int'(header[20:16]) == link && !header[24]
         && header_bcid < int'(orbit_length) && lag <= LINK_LAG_MAX
         && frame_crc(frame_words[link]) == frame_words[link][9][15:0];
    if (pass) begin
      state[link] = LOCKED;
      lock_phase[link] = frame_phase[link];
      lock_lag[link] = lag;
      target = table_seq[frame_xing[link]] - lag;
      if (target >= 0) begin
        store_frame(link, frame_xing[link] - lag, now);
      end
    end else begin
      state[link] = UNLOCKED;
    end
  endtask

  // One link word
  task automatic link_word(input int link, input int now, input int phase, input bit id_locked);
    bit valid;
    bit start;
    bit header;
    int position;
    int target;
    int slot;

    valid  = link_valid[link];
    start  = link_start[link];
    header = valid && start;

    if (state[link] == LOCKED) begin
      position = wrap(phase - lock_phase[link], XING_CYCLES);
      if (position == 0) begin
        frame_header[link] = header;
        frame_framing[link] = 1'b0;
        frame_overflow[link] = 1'b0;
        frame_xing[link] = m_xing;
        if (!header) begin
          pending_err[link][LINK_ERR_MISSING]++;
        end
        if (header) begin
          target = table_seq[m_xing] - lock_lag[link];
          if (target >= 0) begin
            slot = slot_of(target);
            frame_overflow[link] = slot_unread[link][slot];
            slot_good[link][slot] = 1'b0;
          end
        end
      end else if (frame_header[link] ? (!valid || start) : header) begin
        if (!frame_header[link] && !frame_framing[link]) begin
          pending_err[link][LINK_ERR_FRAMING]++;
        end
        frame_framing[link] = 1'b1;
      end
      frame_words[link][position] = link_data[link];
      if (position == FRAME_WORDS - 1) begin
        end_period(link, now);
      end
    end else if (header && id_locked) begin
      state[link] = ATTEMPT;
      word_count[link] = 1;
      frame_words[link][0] = link_data[link];
      frame_framing[link] = 1'b0;
      frame_xing[link] = m_xing;
      frame_phase[link] = phase;
    end else if (state[link] == ATTEMPT) begin
      frame_words[link][word_count[link]] = link_data[link];
      if (!valid || start) begin
        frame_framing[link] = 1'b1;
      end
      word_count[link]++;
      if (word_count[link] == FRAME_WORDS) begin
        end_attempt(link, now);
      end
    end
  endtask

  // Compare the unit's outputs in this cycle
  task automatic compare_outputs(input int now);
    beat_t beat;
    bit due;

    due = beats.size() > 0 && beats[0].due == now;
    if (due) begin
      beat = beats.pop_front();
      beats_checked++;
      if (sb !== beat.sb) begin
        mismatches++;
        $error("model: cycle %0d sideband %h, expected %h", now, sb, beat.sb);
      end
      if (rows !== beat.rows) begin
        mismatches++;
        for (int link = 0; link < NUM_LINKS; link++) begin
          for (int row = 0; row < ROWS_PER_GROUP; row++) begin
            if (rows[row][link] !== beat.rows[row][link]) begin
              $error("model: cycle %0d group %0d link %0d row %0d tower %h, expected %h", now,
                     beat.sb.group, link, row, rows[row][link], beat.rows[row][link]);
            end
          end
        end
      end
      if (timing !== beat.timing) begin
        mismatches++;
        for (int link = 0; link < NUM_LINKS; link++) begin
          for (int row = 0; row < ROWS_PER_GROUP; row++) begin
            if (timing[row][link] !== beat.timing[row][link]) begin
              $error("model: cycle %0d group %0d link %0d row %0d timing bit %b, expected %b", now,
                     beat.sb.group, link, row, timing[row][link], beat.timing[row][link]);
            end
          end
        end
      end
    end else if (sb.valid !== 1'b0) begin
      mismatches++;
      $error("model: cycle %0d unexpected raw group %0d", now, sb.group);
    end else if (timing !== '0 || rows !== '0) begin
      mismatches++;
      $error("model: cycle %0d towers or timing bits between crossings", now);
    end

    if (xing_start !== expect_start) begin
      mismatches++;
      $error("model: cycle %0d crossing start %b, expected %0b", now, xing_start, expect_start);
    end else if (expect_start
                 && (xing_seq !== SEQ_W'(table_seq[expect_start_xing])
                     || xing_bcid !== BCID_W'(table_bcid[expect_start_xing]))) begin
      mismatches++;
      $error("model: cycle %0d crossing seq %0d bcid %0d, expected %0d %0d", now, xing_seq,
             xing_bcid, table_seq[expect_start_xing], table_bcid[expect_start_xing]);
    end
    if (phase_locked !== m_phase_locked || bcid_locked !== m_bcid_locked) begin
      mismatches++;
      $error("model: cycle %0d lock status %b %b, expected %0b %0b", now, phase_locked,
             bcid_locked, m_phase_locked, m_bcid_locked);
    end
  endtask

  // Count the unit's event pulses
  task automatic count_pulses();
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int kind = 0; kind < LINK_ERR_KINDS; kind++) begin
        if (link_err[link][kind] === 1'b1) begin
          dut_err[link][kind]++;
        end
      end
    end
    if (strobe_err === 1'b1) dut_strobe_err++;
    if (bc0_err === 1'b1) dut_bc0_err++;
    if (menu_marker_sent === 1'b1 && rst_n) dut_markers++;
  endtask

  // Count a frame's errors when its pulse is due, unless a reset dropped them on the way
  task automatic commit_errors();
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int kind = 0; kind < LINK_ERR_KINDS; kind++) begin
        exp_err[link][kind] += registered_err[link][kind];
        registered_err[link][kind] = rst_n ? pending_err[link][kind] : 0;
        pending_err[link][kind] = 0;
      end
    end
  endtask

  // One clock cycle of the specification
  task automatic step(input int now);
    bit start;
    bit lock_now;
    bit id_lock_now;
    int new_bcid;
    int phase;
    bit id_locked;

    // Outputs are defined from the cycle after the first reset
    if (reset_seen) begin
      compare_outputs(now);
      count_pulses();
    end
    commit_errors();
    expect_start = 1'b0;

    if (!rst_n) begin
      reset_seen = 1'b1;
      clear_all();
      return;
    end

    // Crossing timing
    lock_now = !m_phase_locked && bx_strobe && !resync;
    start = !resync && (m_phase_locked ? now == m_last_start + XING_CYCLES : bx_strobe);
    id_lock_now = start && bx_strobe && bc0 && !m_bcid_locked;
    new_bcid = 0;
    if (start && !lock_now && !id_lock_now) begin
      new_bcid = m_bcid + 1 >= int'(orbit_length) ? 0 : m_bcid + 1;
    end
    if (m_phase_locked && !resync) begin
      if (bx_strobe && !start) begin
        exp_strobe_err++;
      end
      if (bc0 && (m_bcid_locked ? !(start && new_bcid == 0) : !(start && bx_strobe))) begin
        exp_bc0_err++;
      end
    end
    if (start) begin
      m_xing++;
      m_seq = lock_now ? 0 : m_seq + 1;
      m_bcid = new_bcid;
      m_last_start = now;
      m_phase_locked = 1'b1;
      if (id_lock_now) begin
        m_bcid_locked = 1'b1;
      end
      table_bcid[m_xing] = m_bcid;
      table_seq[m_xing] = m_seq;
      table_bcid_locked[m_xing] = m_bcid_locked;
      table_start[m_xing] = now;
      expect_start = 1'b1;
      expect_start_xing = m_xing;
      reads.push_back('{due: now + align_delay, xing: m_xing});
    end
    phase = now - m_last_start;
    id_locked = m_bcid_locked && !resync;

    // Reads that start in this cycle
    if (reads.size() > 0 && reads[0].due == now) begin
      do_read(reads.pop_front().xing, now);
    end else if (menu_marker_sent !== 1'b0) begin
      mismatches++;
      $error("model: cycle %0d menu marker without a read", now);
    end

    // Commands
    if (resync) begin
      m_phase_locked = 1'b0;
      m_bcid_locked  = 1'b0;
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (resync || realign || !link_enable[link]) begin
        clear_link(link);
      end
    end

    // Link words
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (link_enable[link]) begin
        link_word(link, now, phase, id_locked);
      end
    end
  endtask

  always @(posedge clk) begin
    step(int'(cycle));
    cycle <= cycle + 1;
  end

  // Final comparison of the event counts
  task automatic final_check();
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int kind = 0; kind < LINK_ERR_KINDS; kind++) begin
        if (exp_err[link][kind] != dut_err[link][kind]) begin
          mismatches++;
          $error("model: link %0d error kind %0d counted %0d, expected %0d", link, kind,
                 dut_err[link][kind], exp_err[link][kind]);
        end
      end
    end
    if (exp_strobe_err != dut_strobe_err || exp_bc0_err != dut_bc0_err) begin
      mismatches++;
      $error("model: strobe errors %0d bc0 errors %0d, expected %0d %0d", dut_strobe_err,
             dut_bc0_err, exp_strobe_err, exp_bc0_err);
    end
    if (exp_markers != dut_markers) begin
      mismatches++;
      $error("model: %0d menu markers, expected %0d", dut_markers, exp_markers);
    end
  endtask

endmodule
