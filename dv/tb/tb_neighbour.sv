// Neighbour port model

module tb_neighbour
  import ery_pkg::*;
  import tb_vector_pkg::*;
#(
    parameter int REPORT_LIMIT = 20
) (
    input  logic              clk,
    input  longint            cycle,
    input  logic              rst_n,
    input  longint            window_end,
    input  logic   [NB_W-1:0] low_out,
    input  logic   [NB_W-1:0] high_out,
    input  logic   [NB_W-1:0] dut_low_in,
    input  logic   [NB_W-1:0] dut_high_in,
    output logic   [NB_W-1:0] low_in,
    output logic   [NB_W-1:0] high_in
);

  localparam int WORD_DIGITS = NB_W / 4;
  localparam int CHUNK_DIGITS = WORD_DIGITS / 4;
  localparam int CHUNK_W = 4 * CHUNK_DIGITS;
  localparam int WORDS = 8;
  localparam int IN_LOW_JETS = 0;
  localparam int IN_LOW_PIECES = 1;
  localparam int IN_HIGH_JETS = 2;
  localparam int IN_HIGH_PIECES = 3;
  localparam int OUT_LOW_JETS = 4;
  localparam int OUT_HIGH_JETS = 6;
  localparam longint JETS_LEAD = longint'(XING_CYCLES);
  localparam longint PIECES_LEAD = 4;
  localparam longint UNKNOWN = -1;

  typedef logic [NB_W-1:0] word_t;

  typedef struct {
    longint seq;
    int     line;
    word_t  words[WORDS];
    bit     checked[WORDS];
    longint frame_cycle;
    word_t  seen[WORDS];
  } line_t;

  // Word cycle of a listed crossing
  typedef struct {
    int index;
    bit pieces;
  } slot_t;

  typedef struct {
    int     side;
    longint at;
    longint frame_end;
  } doubt_t;

  line_t  lines           [$];
  slot_t  slots           [longint];
  doubt_t doubts          [$];
  int     next_line = 0;
  bit     drive = 1;
  bit     armed = 0;
  bit     held_in_reset = 0;
  longint last_reset = UNKNOWN;
  string  label = "neighbour";
  string  actual_path;
  string  part_path;
  int     fd_actual = 0;

  longint words_checked = 0;
  longint words_wrong = 0;
  longint words_unchecked = 0;
  longint words_spurious = 0;
  longint lines_missed = 0;
  longint words_met = 0;
  longint inputs_checked = 0;
  longint inputs_wrong = 0;
  longint inputs_unchecked = 0;
  longint reset_words = 0;
  int     errors = 0;
  int     reported = 0;

  function automatic void fail(input string message);
    errors++;
    if (reported < REPORT_LIMIT) $error("%s: %s", label, message);
    else if (reported == REPORT_LIMIT) $error("%s: further mismatches not shown", label);
    reported++;
  endfunction

  function automatic bit parse_word(input string text, output word_t word);
    logic [127:0] value;
    logic [127:0] care;
    word = '0;
    if (text.len() != WORD_DIGITS) return 0;
    for (int chunk = 0; chunk < 4; chunk++) begin
      if (!parse_hex(text.substr(chunk * CHUNK_DIGITS, (chunk + 1) * CHUNK_DIGITS - 1),
                     CHUNK_DIGITS, value, care))
        return 0;
      if (care[CHUNK_W-1:0] != '1) return 0;
      word = (word << CHUNK_W) | word_t'(value[CHUNK_W-1:0]);
    end
    return 1;
  endfunction

  // Read neighbour.txt and open the record of the words seen
  task automatic load(input string case_dir, input string name, input bit drive_inputs,
                      output bit ok);
    string_q lines_read;
    string_q fields;
    bit      read_ok;
    line_t   entry;
    longint  number;

    ok = 0;
    label = name;
    drive = drive_inputs;
    read_lines({case_dir, "/neighbour.txt"}, lines_read, read_ok);
    if (!read_ok) begin
      fail($sformatf("cannot read %s/neighbour.txt", case_dir));
      return;
    end
    foreach (lines_read[n]) begin
      if (is_blank(lines_read[n])) continue;
      fields = split(lines_read[n]);
      if (fields.size() != WORDS + 1 || !parse_dec(fields[0], number)) begin
        fail($sformatf("neighbour.txt line %0d cannot be parsed", n + 1));
        return;
      end
      entry.seq = number;
      entry.line = n + 1;
      entry.frame_cycle = UNKNOWN;
      for (int word = 0; word < WORDS; word++) begin
        entry.seen[word] = '0;
        // An input of undefined content is one that the DUT ignores, so it is driven as zero
        entry.checked[word] = fields[word+1] != "-";
        entry.words[word] = '0;
        if (entry.checked[word] && !parse_word(fields[word+1], entry.words[word])) begin
          fail($sformatf("neighbour.txt line %0d: bad word %0d", n + 1, word));
          return;
        end
      end
      lines.push_back(entry);
    end

    actual_path = {case_dir, "/neighbour_actual.txt"};
    part_path = $sformatf("%s.%08h.part", actual_path, $urandom);
    fd_actual = $fopen(part_path, "w");
    if (fd_actual == 0) begin
      fail($sformatf("cannot write %s", part_path));
      return;
    end
    ok = 1;
  endtask

  function automatic int lines_listed();
    return lines.size();
  endfunction

  function automatic longint line_seq(input int index);
    return lines[index].seq;
  endfunction

  // Index of the next listed crossing without word cycles, or -1 when every one has them
  function automatic int next_unplaced();
    return next_line < lines.size() ? next_line : -1;
  endfunction

  // Place the word cycles of that crossing from the cycle of its frame
  function automatic void place_next(input longint frame_cycle);
    place(next_line, frame_cycle);
    next_line++;
  endfunction

  function automatic bit defined(input int index, input bit pieces);
    return lines[index].checked[OUT_LOW_JETS+int'(pieces)]
        || lines[index].checked[OUT_HIGH_JETS+int'(pieces)];
  endfunction

  function automatic void place(input int index, input longint frame_cycle);
    lines[index].frame_cycle = frame_cycle;
    for (int pieces = 0; pieces < 2; pieces++) begin
      longint at;
      at = frame_cycle - (pieces ? PIECES_LEAD : JETS_LEAD);
      if (at <= cycle) fail($sformatf("crossing %0d placed late, at cycle %0d", lines[index].seq, cycle));
      if (!slots.exists(at)) begin
        slots[at] = '{index: index, pieces: pieces};
      end else if (defined(slots[at].index, slots[at].pieces) || defined(index, pieces)) begin
        fail($sformatf("crossings %0d and %0d share the word cycle %0d", lines[slots[at].index].seq,
                       lines[index].seq, at));
      end else begin
        // Words of frames without content can meet after an ALIGN_DELAY change, and neither
        // is compared
        words_met++;
      end
    end
  endfunction

  function automatic string side_name(input int side);
    return side == SIDE_LOW ? "nb_low_out" : "nb_high_out";
  endfunction

  // Name the first field of a word that differs
  function automatic string word_difference(input word_t actual, input word_t expected);
    nb_word_t a;
    nb_word_t e;
    a = actual;
    e = expected;
    if (a.valid !== e.valid) return $sformatf("valid %0b, expected %0b", a.valid, e.valid);
    if (a.kind !== e.kind) return $sformatf("kind %0b, expected %0b", a.kind, e.kind);
    if (a.bcid !== e.bcid) return $sformatf("crossing ID %03h, expected %03h", a.bcid, e.bcid);
    if (a.check !== e.check) return $sformatf("check word %04h, expected %04h", a.check, e.check);
    if (a.zero !== e.zero) return $sformatf("bits 31:30 %b, expected %b", a.zero, e.zero);
    for (int slot = 0; slot < OUT_JETS; slot++) begin
      if (a.slots[slot] !== e.slots[slot]) begin
        return $sformatf("slot %0d %08h, expected %08h", slot, a.slots[slot], e.slots[slot]);
      end
    end
    return "equal";
  endfunction

  // Judge one output in one cycle
  function automatic void check_side(input int side, input word_t actual);
    slot_t slot;
    int    word;
    if (!slots.exists(cycle)) begin
      // A word whose frame would fall past the frame window is not listed
      if (actual !== '0 && cycle < window_end - JETS_LEAD) begin
        doubts.push_back('{side: side, at: cycle,
                           frame_end: cycle + (actual[1] ? PIECES_LEAD : JETS_LEAD) + FRAME_BEATS - 1});
      end
      return;
    end
    slot = slots[cycle];
    word = OUT_LOW_JETS + 2 * side + int'(slot.pieces);
    lines[slot.index].seen[word] = actual;
    if (!lines[slot.index].checked[word]) begin
      words_unchecked++;
      return;
    end
    words_checked++;
    if (actual !== lines[slot.index].words[word]) begin
      words_wrong++;
      fail($sformatf(
           "crossing %0d (neighbour.txt line %0d, cycle %0d) %s %s word: %s",
           lines[slot.index].seq,
           lines[slot.index].line,
           cycle,
           side_name(side),
           slot.pieces ? "piece" : "jet",
           word_difference(
               actual, lines[slot.index].words[word]
           )
           ));
    end
  endfunction

  // Judge the word that the DUT samples from a neighbour of the ring in a word cycle of its own
  function automatic void check_input(input int side, input word_t actual);
    slot_t slot;
    int    word;
    slot = slots[cycle];
    if (!defined(slot.index, slot.pieces)) return;
    word = (side == SIDE_LOW ? IN_LOW_JETS : IN_HIGH_JETS) + int'(slot.pieces);
    if (!lines[slot.index].checked[word]) begin
      inputs_unchecked++;
      return;
    end
    inputs_checked++;
    if (actual !== lines[slot.index].words[word]) begin
      inputs_wrong++;
      fail($sformatf(
           "crossing %0d (neighbour.txt line %0d, cycle %0d) %s %s word: %s",
           lines[slot.index].seq,
           lines[slot.index].line,
           cycle,
           side == SIDE_LOW ? "nb_low_in" : "nb_high_in",
           slot.pieces ? "piece" : "jet",
           word_difference(
               actual, lines[slot.index].words[word]
           )
           ));
    end
  endfunction

  // Judge a word outside the listed cycles once the last beat of its frame has passed. A reset
  // whose first cycle is that of the word or later, by that beat, cuts the crossing, so the word
  // is not listed. A reset of one cycle leaves its only cycle as the last one seen.
  function automatic void settle_doubts(input bit all);
    while (doubts.size() != 0 && (all || doubts[0].frame_end < cycle)) begin
      if (last_reset >= doubts[0].at) begin
        words_unchecked++;
      end else begin
        words_spurious++;
        fail($sformatf("%s carries a word at cycle %0d, outside the word cycles of the listed crossings",
                       side_name(doubts[0].side), doubts[0].at));
      end
      void'(doubts.pop_front());
    end
  endfunction

  // Drive the inputs of the next cycle and check the outputs of this one
  always @(posedge clk) begin
    longint next;
    slot_t  slot;
    next = cycle + 1;
    low_in  <= '0;
    high_in <= '0;
    if (drive && slots.exists(next)) begin
      slot = slots[next];
      low_in  <= lines[slot.index].words[slot.pieces ? IN_LOW_PIECES : IN_LOW_JETS];
      high_in <= lines[slot.index].words[slot.pieces ? IN_HIGH_PIECES : IN_HIGH_JETS];
    end

    if (armed) begin
      check_side(SIDE_LOW, low_out);
      check_side(SIDE_HIGH, high_out);
    end
    if (!drive && slots.exists(cycle)) begin
      check_input(SIDE_LOW, dut_low_in);
      check_input(SIDE_HIGH, dut_high_in);
    end

    // Check both outputs at zero from the second cycle of a reset, as the first still shows the
    // flops of before it
    if (rst_n !== 1'b1 && held_in_reset && (low_out !== '0 || high_out !== '0)) begin
      reset_words++;
      fail($sformatf("a word is sent at cycle %0d, inside a reset", cycle));
    end
    held_in_reset = rst_n !== 1'b1;
    if (rst_n !== 1'b1) begin
      armed = 1;
      last_reset = cycle;
    end
    settle_doubts(0);
    if (slots.exists(cycle)) slots.delete(cycle);
  end

  function automatic string word_text(input word_t word);
    return $sformatf("%h", word);
  endfunction

  // Final checks and the record of every listed crossing
  task automatic finish();
    settle_doubts(1);
    for (int index = next_line; index < lines.size(); index++) begin
      lines_missed++;
      fail($sformatf("crossing %0d (neighbour.txt line %0d) was never played", lines[index].seq,
                     lines[index].line));
    end
    foreach (lines[index]) begin
      if (lines[index].frame_cycle == UNKNOWN) continue;
      $fdisplay(fd_actual, "%0d %s %s %s %s %0d", lines[index].seq,
                word_text(lines[index].seen[OUT_LOW_JETS]),
                word_text(lines[index].seen[OUT_LOW_JETS+1]),
                word_text(lines[index].seen[OUT_HIGH_JETS]),
                word_text(lines[index].seen[OUT_HIGH_JETS+1]), lines[index].frame_cycle);
    end
    $display(
        "%s: lines %0d, words checked %0d, wrong %0d, not compared %0d, spurious %0d, crossings never played %0d, word cycles shared by frames without content %0d",
        label, lines.size(), words_checked, words_wrong, words_unchecked, words_spurious,
        lines_missed, words_met);
    if (!drive) begin
      $display("%s: ring inputs checked %0d, wrong %0d, of undefined content %0d, words inside a reset %0d",
               label, inputs_checked, inputs_wrong, inputs_unchecked, reset_words);
    end else begin
      $display("%s: words inside a reset %0d", label, reset_words);
    end
  endtask

  task automatic publish();
    if (fd_actual == 0) return;
    $fclose(fd_actual);
    fd_actual = 0;
    if ($system({"mv -f ", part_path, " ", actual_path}) != 0) begin
      fail($sformatf("cannot move %s to %s", part_path, actual_path));
    end
  endtask

endmodule
