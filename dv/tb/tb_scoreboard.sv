// Trigger frame and readout scoreboard

module tb_scoreboard
  import ery_pkg::*;
  import tb_vector_pkg::*;
#(
    parameter int LATENCY_LIMIT = 80,
    parameter int REPORT_LIMIT  = 20
) (
    input logic                clk,
    input longint              cycle,
    input logic                rst_n,
    input logic                trig_valid,
    input logic                trig_sof,
    input logic   [TRIG_W-1:0] trig_data,
    input logic                axis_tvalid,
    input logic                axis_tready,
    input logic   [AXIS_W-1:0] axis_tdata,
    input logic                axis_tlast
);

  localparam int SEQ_FIELD_LSB = 72;
  localparam int SEQ_MODULO = 1 << SEQ_W;
  localparam longint LAST_PAYLOAD_WORD = longint'(PAYLOAD_WORDS);
  localparam longint XING = longint'(XING_CYCLES);
  localparam longint OFFSET = longint'(FRAME_OFFSET);
  localparam longint LIMIT = longint'(LATENCY_LIMIT);
  localparam longint SPECIFIED = longint'(LATENCY);
  localparam longint SMALLEST_SLACK = longint'(ALIGN_DELAY_MIN);
  localparam longint UNKNOWN = -1;
  localparam int NONE = -1;

  typedef logic [FRAME_BEATS-1:0][TRIG_W-1:0] beats_t;
  typedef logic [EVENT_WORDS-1:0][AXIS_W-1:0] words_t;

  typedef struct {
    longint seq;
    beats_t value;
    beats_t care;
    bit     dont_care;
    int     line;
    int     epoch;
  } frame_t;

  typedef struct {
    longint seq;
    int     sent;
    beats_t value;
    beats_t care;
    bit     dont_care;
    int     line;
    int     epoch;
  } cut_t;

  typedef struct {
    words_t value;
    words_t care;
    int     line;
  } event_t;

  typedef struct {
    longint base;
  } epoch_t;

  typedef struct {
    int     epoch;
    longint seq;
  } listed_t;

  // Expected results
  frame_t expected_frames            [$];
  event_t expected_events            [$];
  cut_t   expected_cuts              [$];
  listed_t listed                    [$];
  longint figures                    [string];
  int     frames_listed = 0;
  int     cuts_listed = 0;
  int     events_listed = 0;

  // Crossing timing
  epoch_t epochs                     [$];
  longint crossing_start             [longint];
  longint align_delay = UNKNOWN;
  longint max_skew = 0;
  longint window_end = 0;

  // Frame capture
  bit     in_frame = 0;
  int     beat_count = 0;
  longint frame_cycle;
  beats_t frame_beats;
  bit     frame_matched;
  frame_t frame_expected;
  bit     frame_unlisted = 0;
  logic   [TRIG_W-1:0] unlisted_header;
  bit     cut_matched;
  cut_t   cut_expected;
  bit     running = 0;

  // Event capture
  int     word_count = 0;
  words_t event_words;

  // Results
  int     fd_actual = 0;
  string  actual_path;
  string  part_path;
  longint frames_seen = 0;
  longint frames_checked = 0;
  longint frames_dont_care = 0;
  longint frames_missing = 0;
  longint frames_extra = 0;
  longint frames_wrong = 0;
  longint frames_cut = 0;
  longint cuts_checked = 0;
  longint cuts_wrong = 0;
  longint cuts_missing = 0;
  longint events_seen = 0;
  longint events_checked = 0;
  longint events_extra = 0;
  longint events_wrong = 0;
  longint events_cut = 0;
  longint lost = 0;
  longint duplicated = 0;
  longint reordered = 0;
  longint latency = UNKNOWN;
  longint latency_samples = 0;
  bit     latency_varies = 0;
  longint previous_seq = -1;
  int     previous_seq_epoch = NONE;
  int     errors = 0;
  int     reported = 0;

  function automatic void fail(input string message);
    errors++;
    if (reported < REPORT_LIMIT) $error("scoreboard: %s", message);
    else if (reported == REPORT_LIMIT) $error("scoreboard: further mismatches not shown");
    reported++;
  endfunction

  // Load expect.txt and open actual.txt
  task automatic load(input string case_dir, output bit ok);
    string_q         lines;
    string_q         fields;
    bit              read_ok;
    frame_t          frame;
    event_t          item;
    cut_t            cut;
    longint          sent;
    listed_t         whole[$];
    listed_t         cut_order[$];
    longint          number;
    longint          lock;
    int              epoch;
    logic    [127:0] value;
    logic    [127:0] care;

    ok = 0;
    epoch = 0;
    read_lines({case_dir, "/expect.txt"}, lines, read_ok);
    if (!read_ok) begin
      $error("scoreboard: cannot read %s/expect.txt", case_dir);
      return;
    end
    foreach (lines[n]) begin
      if (is_blank(lines[n])) continue;
      fields = split(lines[n]);
      if (fields[0] == "F" && fields.size() == FRAME_BEATS + 3 && parse_dec(
              fields[1], number
          ) && parse_dec(
              fields[2], lock
          )) begin
        // Take the lock of each frame from the model, which numbers its locks from 0
        if (lock < epoch || lock > longint'(32'h7fff_ffff)) begin
          $error("scoreboard: expect.txt line %0d: lock %0d after lock %0d", n + 1, lock, epoch);
          return;
        end
        epoch       = int'(lock);
        frame.seq   = number;
        frame.line  = n + 1;
        frame.epoch = epoch;
        frame.value = '0;
        frame.care  = '0;
        for (int beat = 0; beat < FRAME_BEATS; beat++) begin
          if (!parse_hex(fields[beat+3], TRIG_W / 4, value, care)) begin
            $error("scoreboard: expect.txt line %0d: bad beat %0d", n + 1, beat);
            return;
          end
          frame.value[beat] = value;
          frame.care[beat]  = care;
        end
        frame.dont_care = frame.care[0] == '0;
        expected_frames.push_back(frame);
        listed.push_back('{epoch: epoch, seq: number});
      end else if (fields[0] == "Z" && fields.size() == FRAME_BEATS + 4 && parse_dec(
              fields[1], number
          ) && parse_dec(
              fields[2], lock
          ) && parse_dec(
              fields[3], sent
          )) begin
        // A frame that a reset cuts after its first sent beats, listed after the whole frames
        if (lock < 0 || lock > longint'(32'h7fff_ffff) || sent < 1 || sent > FRAME_BEATS) begin
          $error("scoreboard: expect.txt line %0d: lock %0d or beats sent %0d out of range", n + 1,
                 lock, sent);
          return;
        end
        cut.seq   = number;
        cut.sent  = int'(sent);
        cut.line  = n + 1;
        cut.epoch = int'(lock);
        cut.value = '0;
        cut.care  = '0;
        for (int beat = 0; beat < FRAME_BEATS; beat++) begin
          if (!parse_hex(fields[beat+4], TRIG_W / 4, value, care)) begin
            $error("scoreboard: expect.txt line %0d: bad beat %0d", n + 1, beat);
            return;
          end
          cut.value[beat] = value;
          cut.care[beat]  = care;
        end
        cut.dont_care = cut.care[0] == '0;
        expected_cuts.push_back(cut);
        cut_order.push_back('{epoch: cut.epoch, seq: number});
      end else if (fields[0] == "E" && fields.size() == EVENT_WORDS + 1) begin
        item.line = n + 1;
        for (int word = 0; word < EVENT_WORDS; word++) begin
          if (!parse_hex(fields[word+1], AXIS_W / 4, value, care)) begin
            $error("scoreboard: expect.txt line %0d: bad word %0d", n + 1, word);
            return;
          end
          item.value[word] = value[AXIS_W-1:0];
          item.care[word]  = care[AXIS_W-1:0];
        end
        expected_events.push_back(item);
      end else if (fields[0] == "C" && fields.size() == 3 && parse_dec(fields[2], number)) begin
        figures[fields[1]] = number;
      end else begin
        $error("scoreboard: expect.txt line %0d cannot be parsed", n + 1);
        return;
      end
    end
    frames_listed = expected_frames.size();
    cuts_listed = expected_cuts.size();

    // Merge the cut frames into the frame order, which is that of lock and sequence number, as a
    // reset ends its lock
    whole = listed;
    listed = {};
    while (whole.size() != 0 || cut_order.size() != 0) begin
      if (cut_order.size() == 0 || (whole.size() != 0 && (whole[0].epoch < cut_order[0].epoch
          || (whole[0].epoch == cut_order[0].epoch && whole[0].seq < cut_order[0].seq))))
        listed.push_back(whole.pop_front());
      else listed.push_back(cut_order.pop_front());
    end
    events_listed = expected_events.size();

    // Write to a file of this run and rename it at the end, as runs with other seeds may share
    // the case folder
    actual_path = {case_dir, "/actual.txt"};
    part_path = $sformatf("%s.%08h.part", actual_path, $urandom);
    fd_actual = $fopen(part_path, "w");
    if (fd_actual == 0) begin
      $error("scoreboard: cannot write %s", part_path);
      return;
    end
    ok = 1;
  endtask

  // Frames whose beat 0 comes at or after end_cycle are not compared
  task automatic configure(input longint align, input longint skew_max, input longint end_cycle);
    align_delay = align;
    max_skew = skew_max;
    window_end = end_cycle;
  endtask

  // Move the end of the frame window when the traffic starts later than planned
  task automatic delay_window(input longint cycles);
    window_end += cycles;
  endtask

  // Record a crossing whose strobe the DUT sees. Every lock starts at sequence number 0, so a
  // new lock opens there and after a reset, and a gap in the numbers stays in its lock.
  task automatic add_crossing(input longint seq, input longint start, input bit restart);
    if (restart || seq == 0 || epochs.size() == 0) begin
      if (seq != 0) fail($sformatf("lock opens at cycle %0d with crossing %0d", start, seq));
      epochs.push_back('{base: start - XING * seq});
    end
    crossing_start[(longint'(epochs.size())-1<<32)+seq] = start;
  endtask

  // Cycle of beat 0 of a crossing, UNKNOWN while no crossing of its epoch has been played
  function automatic longint due_cycle(input int epoch, input longint seq);
    if (epoch >= epochs.size()) return UNKNOWN;
    return epochs[epoch].base + XING * seq + align_delay + OFFSET;
  endfunction

  // Frame cycle of the frame at index, whole or cut, in frame order
  function automatic longint listed_frame_cycle(input int index);
    return due_cycle(listed[index].epoch, listed[index].seq);
  endfunction

  function automatic longint head_cycle();
    if (expected_frames.size() == 0) return UNKNOWN;
    return due_cycle(expected_frames[0].epoch, expected_frames[0].seq);
  endfunction

  function automatic longint head_cut_cycle();
    if (expected_cuts.size() == 0) return UNKNOWN;
    return due_cycle(expected_cuts[0].epoch, expected_cuts[0].seq);
  endfunction

  // Latest epoch in which a frame may start at cycle at
  function automatic int epoch_of_cycle(input longint at);
    longint offset;
    for (int epoch = epochs.size() - 1; epoch >= 0; epoch--) begin
      offset = at - epochs[epoch].base - align_delay - OFFSET;
      if (offset >= 0 && offset % XING == 0) return epoch;
    end
    return NONE;
  endfunction

  function automatic longint seq_of_cycle(input longint at, input beats_t beats);
    int epoch;
    epoch = epoch_of_cycle(at);
    if (epoch == NONE) return longint'(beats[BEAT_HEADER][SEQ_FIELD_LSB+:SEQ_W]);
    return (at - epochs[epoch].base - align_delay - OFFSET) / XING;
  endfunction

  function automatic string frame_text(input longint seq, input beats_t beats);
    string text;
    text = $sformatf("F %0d", seq);
    for (int beat = 0; beat < FRAME_BEATS; beat++) text = {text, " ", hex128(beats[beat])};
    return text;
  endfunction

  // Sequence bookkeeping from the header of every frame with defined content
  function automatic void count_sequence(input int epoch, input logic [SEQ_W-1:0] seq);
    int step;
    if (epoch == previous_seq_epoch && previous_seq >= 0) begin
      step = (int'(seq) - int'(previous_seq) + SEQ_MODULO) % SEQ_MODULO;
      if (step == 0) duplicated++;
      else if (step > SEQ_MODULO / 2) reordered++;
      else if (step > 1) lost += longint'(step) - 1;
    end
    previous_seq = longint'(seq);
    previous_seq_epoch = epoch;
  endfunction

  function automatic void measure_latency(input frame_t expected, input longint at);
    longint key;
    longint start;
    longint sample;
    key = (longint'(expected.epoch) << 32) + expected.seq;
    if (!crossing_start.exists(key)) return;
    start = crossing_start[key];
    if (start != epochs[expected.epoch].base + XING * expected.seq) return;
    sample = at - (start + max_skew + LAST_PAYLOAD_WORD);
    if (latency == UNKNOWN) latency = sample;
    else if (sample != latency) begin
      if (!latency_varies) begin
        fail($sformatf(
             "latency of crossing %0d is %0d cycles, earlier %0d", expected.seq, sample, latency));
      end
      latency_varies = 1;
    end
    latency_samples++;
  endfunction

  // Write a cut frame as its beats sent, and the beats it never sent as unknown
  function automatic string cut_text(input longint seq, input int sent, input beats_t beats);
    string text;
    string unsent;
    unsent = "";
    for (int digit = 0; digit < TRIG_W / 4; digit++) unsent = {unsent, "x"};
    text = $sformatf("Z %0d %0d", seq, sent);
    for (int beat = 0; beat < FRAME_BEATS; beat++) begin
      text = {text, " ", beat < sent ? hex128(beats[beat]) : unsent};
    end
    return text;
  endfunction

  // Compare the beats of a frame that the model lists as cut by a reset
  function automatic void finish_cut(input int sent);
    int bad_beat;
    frames_cut++;
    $fdisplay(fd_actual, "%s %0d", cut_text(cut_expected.seq, sent, frame_beats), frame_cycle);
    cuts_checked++;
    if (sent != cut_expected.sent) begin
      cuts_wrong++;
      fail($sformatf(
           "frame of crossing %0d (expect.txt line %0d, cycle %0d) sends %0d beats before the reset, expected %0d",
           cut_expected.seq, cut_expected.line, frame_cycle, sent, cut_expected.sent));
      return;
    end
    if (cut_expected.dont_care) return;
    bad_beat = NONE;
    for (int beat = sent - 1; beat >= 0; beat--) begin
      if (((frame_beats[beat] ^ cut_expected.value[beat]) & cut_expected.care[beat]) !== '0)
        bad_beat = beat;
    end
    if (bad_beat != NONE) begin
      cuts_wrong++;
      fail($sformatf(
           "frame of crossing %0d cut by a reset (expect.txt line %0d, cycle %0d) beat %0d is %s, expected %s",
           cut_expected.seq, cut_expected.line, frame_cycle, bad_beat,
           hex128(frame_beats[bad_beat]), hex128(cut_expected.value[bad_beat])));
    end
  endfunction

  // End the frame in progress at a reset
  function automatic void cut_frame();
    if (cut_matched) begin
      finish_cut(beat_count);
    end else if (frame_matched) begin
      frames_cut++;
      frames_wrong++;
      fail($sformatf("frame of crossing %0d (expect.txt line %0d, cycle %0d) is cut by a reset after %0d beats",
                     frame_expected.seq, frame_expected.line, frame_cycle, beat_count));
    end else begin
      frames_cut++;
    end
    judge_unlisted();
    in_frame = 0;
  endfunction

  // Fail an unlisted frame, whether or not a reset cut it
  function automatic void judge_unlisted();
    if (!frame_unlisted) return;
    frames_extra++;
    fail($sformatf("unexpected frame at cycle %0d, header %s", frame_cycle, hex128(unlisted_header)));
    frame_unlisted = 0;
  endfunction

  // Compare a complete frame
  function automatic void finish_frame();
    longint seq;
    int     bad_beat;
    if (cut_matched) begin
      finish_cut(FRAME_BEATS);
      return;
    end
    frames_seen++;
    seq = frame_matched ? frame_expected.seq : seq_of_cycle(frame_cycle, frame_beats);
    $fdisplay(fd_actual, "%s %0d", frame_text(seq, frame_beats), frame_cycle);
    if (!frame_matched || !frame_expected.dont_care) begin
      count_sequence(epoch_of_cycle(frame_cycle), frame_beats[BEAT_HEADER][SEQ_FIELD_LSB+:SEQ_W]);
    end
    if (!frame_matched) return;
    if (!frame_expected.dont_care) begin
      bad_beat = NONE;
      for (int beat = FRAME_BEATS - 1; beat >= 0; beat--) begin
        if (((frame_beats[beat] ^ frame_expected.value[beat]) & frame_expected.care[beat]) !== '0)
          bad_beat = beat;
      end
      if (bad_beat != NONE) begin
        frames_wrong++;
        fail($sformatf(
             "frame of crossing %0d (expect.txt line %0d, cycle %0d) beat %0d is %s, expected %s",
             frame_expected.seq,
             frame_expected.line,
             frame_cycle,
             bad_beat,
             hex128(
                 frame_beats[bad_beat]
             ),
             hex128(
                 frame_expected.value[bad_beat]
             )
             ));
      end
    end else begin
      frames_dont_care++;
    end
    frames_checked++;
    measure_latency(frame_expected, frame_cycle);
  endfunction

  // Watch the trigger output. The outputs are flops, so in the first cycle of a reset they still
  // carry the beat due there, and the frame in progress stops after it.
  always @(posedge clk) begin
    longint due;
    longint cut_due;
    bit     live;
    live = rst_n === 1'b1 || running;
    running = rst_n === 1'b1;
    if (!live) begin
      in_frame = 0;
      frame_unlisted = 0;
    end else begin
      due = head_cycle();
      while (due != UNKNOWN && due < cycle && due < window_end) begin
        frames_missing++;
        fail($sformatf(
             "frame of crossing %0d (expect.txt line %0d) missing at cycle %0d",
             expected_frames[0].seq,
             expected_frames[0].line,
             due
             ));
        void'(expected_frames.pop_front());
        due = head_cycle();
      end
      cut_due = head_cut_cycle();
      while (cut_due != UNKNOWN && cut_due < cycle) begin
        cuts_missing++;
        fail($sformatf("frame of crossing %0d cut by a reset (expect.txt line %0d) missing at cycle %0d",
                       expected_cuts[0].seq, expected_cuts[0].line, cut_due));
        void'(expected_cuts.pop_front());
        cut_due = head_cut_cycle();
      end

      if (trig_valid === 1'b1 && trig_sof === 1'b1) begin
        if (in_frame) fail($sformatf("frame at cycle %0d has %0d beats", frame_cycle, beat_count));
        in_frame = cycle < window_end;
        beat_count = 0;
        frame_cycle = cycle;
        frame_matched = 0;
        cut_matched = 0;
        if (in_frame && due == cycle) begin
          frame_matched  = 1;
          frame_expected = expected_frames.pop_front();
        end else if (in_frame && cut_due == cycle) begin
          cut_matched  = 1;
          cut_expected = expected_cuts.pop_front();
        end else if (in_frame) begin
          frame_unlisted = 1;
          unlisted_header = trig_data;
        end
      end else begin
        if (due == cycle && due < window_end) begin
          frames_missing++;
          fail($sformatf(
               "frame of crossing %0d (expect.txt line %0d) missing at cycle %0d",
               expected_frames[0].seq,
               expected_frames[0].line,
               due
               ));
          void'(expected_frames.pop_front());
        end
        if (cut_due == cycle) begin
          cuts_missing++;
          fail($sformatf("frame of crossing %0d cut by a reset (expect.txt line %0d) missing at cycle %0d",
                         expected_cuts[0].seq, expected_cuts[0].line, cut_due));
          void'(expected_cuts.pop_front());
        end
      end

      if (in_frame) begin
        if (trig_valid !== 1'b1) begin
          fail($sformatf("frame at cycle %0d has %0d beats", frame_cycle, beat_count));
          in_frame = 0;
        end else begin
          frame_beats[beat_count] = trig_data;
          beat_count++;
          if (beat_count == FRAME_BEATS) begin
            finish_frame();
            in_frame = 0;
          end
        end
        if (!in_frame) judge_unlisted();
      end
    end

    if (rst_n !== 1'b1 && in_frame) cut_frame();
  end

  // Compare a complete event
  function automatic void finish_event();
    string text;
    int    bad_word;
    events_seen++;
    text = "E";
    for (int word = 0; word < EVENT_WORDS; word++) begin
      text = {text, $sformatf(" %016h", event_words[word])};
    end
    $fdisplay(fd_actual, "%s", text);
    if (expected_events.size() == 0) begin
      events_extra++;
      fail($sformatf("unexpected event %0d at cycle %0d", events_seen - 1, cycle));
      return;
    end
    bad_word = NONE;
    for (int word = EVENT_WORDS - 1; word >= 0; word--) begin
      if (((event_words[word] ^ expected_events[0].value[word]) & expected_events[0].care[word])
          !== '0)
        bad_word = word;
    end
    if (bad_word != NONE) begin
      events_wrong++;
      fail($sformatf(
           "event %0d (expect.txt line %0d) word %0d is %016h, expected %016h",
           events_seen - 1,
           expected_events[0].line,
           bad_word,
           event_words[bad_word],
           expected_events[0].value[bad_word]
           ));
    end
    events_checked++;
    void'(expected_events.pop_front());
  endfunction

  // Watch the readout stream
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      if (word_count != 0) events_cut++;
      word_count = 0;
    end else if (axis_tvalid === 1'b1 && axis_tready === 1'b1) begin
      event_words[word_count] = axis_tdata;
      word_count++;
      if (axis_tlast === 1'b1 || word_count == EVENT_WORDS) begin
        if (axis_tlast !== 1'b1 || word_count != EVENT_WORDS) begin
          fail($sformatf(
               "event %0d ends after %0d words (tlast %b) at cycle %0d",
               events_seen,
               word_count,
               axis_tlast,
               cycle
               ));
        end
        if (word_count == EVENT_WORDS) finish_event();
        word_count = 0;
      end
    end
  end

  function automatic int events_pending();
    return expected_events.size();
  endfunction

  // Compare the scenario figures of expect.txt
  function automatic void check_figure(input string name, input longint actual);
    if (!figures.exists(name)) return;
    if (figures[name] != actual) begin
      fail($sformatf("figure %s is %0d, expected %0d", name, actual, figures[name]));
    end
    figures.delete(name);
  endfunction

  // Final checks, after the frame window has closed and the readout has drained
  task automatic finish(input longint crossings, input longint accepts);
    if (in_frame) fail($sformatf("frame at cycle %0d has %0d beats", frame_cycle, beat_count));
    judge_unlisted();
    foreach (expected_frames[n]) begin
      frames_missing++;
      fail($sformatf(
           "frame of crossing %0d (expect.txt line %0d) never arrived",
           expected_frames[n].seq,
           expected_frames[n].line
           ));
    end
    foreach (expected_cuts[n]) begin
      cuts_missing++;
      fail($sformatf("frame of crossing %0d cut by a reset (expect.txt line %0d) never arrived",
                     expected_cuts[n].seq, expected_cuts[n].line));
    end
    foreach (expected_events[n]) begin
      fail($sformatf("event (expect.txt line %0d) never arrived", expected_events[n].line));
    end
    if (word_count != 0)
      fail($sformatf("event %0d stopped after %0d words", events_seen, word_count));
    if (latency == UNKNOWN && frames_checked != 0) begin
      fail("latency could not be measured on any crossing");
    end else if (latency != UNKNOWN) begin
      // Latency is specified with ALIGN_DELAY at its smallest good value for the latest link
      if (latency - (align_delay - (max_skew + SMALLEST_SLACK)) != SPECIFIED) begin
        fail($sformatf("latency %0d cycles with ALIGN_DELAY %0d and latest arrival %0d, specified %0d at ALIGN_DELAY %0d",
                       latency, align_delay, max_skew, LATENCY, max_skew + SMALLEST_SLACK));
      end
      if (latency - (align_delay - (max_skew + SMALLEST_SLACK)) > LIMIT) begin
        fail($sformatf("latency %0d cycles is above %0d", latency, LATENCY_LIMIT));
      end
    end
    if (lost != 0 || duplicated != 0 || reordered != 0) begin
      fail($sformatf(
           "crossings lost %0d, duplicated %0d, reordered %0d", lost, duplicated, reordered));
    end

    check_figure("frames", frames_checked);
    check_figure("locks", epochs.size());
    check_figure("cut", cuts_checked);
    check_figure("events", events_checked);
    check_figure("latency", latency);
    check_figure("crossings", crossings);
    check_figure("accepts", accepts);
    foreach (figures[name]) fail($sformatf("figure %s cannot be measured", name));

    $display(
        "scoreboard: frames listed %0d, checked %0d (%0d without content), missing %0d, extra %0d, wrong %0d, cut by reset %0d",
        frames_listed, frames_checked, frames_dont_care, frames_missing, frames_extra,
        frames_wrong, frames_cut);
    $display("scoreboard: frames cut by a reset listed %0d, checked %0d, missing %0d, wrong %0d",
             cuts_listed, cuts_checked, cuts_missing, cuts_wrong);
    $display("scoreboard: events listed %0d, checked %0d, extra %0d, wrong %0d, cut by reset %0d",
             events_listed, events_checked, events_extra, events_wrong, events_cut);
    $display(
        "scoreboard: latency %0d cycles from the last payload word of the latest link (ALIGN_DELAY %0d, latest arrival %0d, %0d crossings measured)",
        latency, align_delay, max_skew, latency_samples);
    $display("scoreboard: crossings lost %0d, duplicated %0d, reordered %0d", lost, duplicated,
             reordered);
  endtask

  // Close the run's output and move it to actual.txt
  task automatic publish();
    if (fd_actual == 0) return;
    $fclose(fd_actual);
    fd_actual = 0;
    if ($system({"mv -f ", part_path, " ", actual_path}) != 0) begin
      fail($sformatf("cannot move %s to %s", part_path, actual_path));
    end
  endtask

endmodule
