// Tower link source

module tb_link
  import ery_pkg::*;
  import tb_vector_pkg::*;
#(
    parameter int INDEX = 0
) (
    input  logic                clk,
    input  longint              cycle,
    output logic                valid,
    output logic                start,
    output logic   [LINK_W-1:0] data
);

  localparam longint FRAME_CYCLES = longint'(FRAME_WORDS);
  localparam int WORD_HEADER = 0;
  localparam int WORD_TRAILER = FRAME_WORDS - 1;
  localparam int WORD_EXTRA_START = 4;
  localparam int WORD_GAP = 5;
  localparam int WORD_STRAY_FIRST = 3;
  localparam int WORD_STRAY_SECOND = 6;
  localparam int HEADER_BCID_FLIP = 1;
  localparam int BCID_SHIFT = 2;

  typedef logic [FRAME_WORDS-1:0][LINK_W-1:0] words_t;

  typedef struct {
    longint                 first;
    words_t                 words;
    logic [FRAME_WORDS-1:0] valid;
    logic [FRAME_WORDS-1:0] start;
  } frame_t;

  frame_t frames             [$];
  longint last_end = -1;
  longint frames_sent = 0;
  longint frames_faulted = 0;
  int     errors = 0;

  initial begin
    valid = 1'b0;
    start = 1'b0;
    data  = '0;
  end

  // CRC-16-CCITT over header and payload, each word from bit 63 down
  function automatic logic [CRC_W-1:0] crc16(input words_t words);
    logic [CRC_W-1:0] crc;
    logic             feedback;
    crc = CRC_INIT;
    for (int word = WORD_HEADER; word < WORD_TRAILER; word++) begin
      for (int b = LINK_W - 1; b >= 0; b--) begin
        feedback = crc[CRC_W-1] ^ words[word][b];
        crc = {crc[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
      end
    end
    return crc;
  endfunction

  function automatic logic [LINK_W-1:0] header(
      input logic [BCID_W-1:0] bcid, input logic [LINK_ID_W-1:0] link_id, input bit source_error,
      input logic [NUM_ROWS-1:0] timing);
    logic [LINK_W-1:0] word;
    word = '0;
    word[HDR_BCID_LSB+:BCID_W] = bcid;
    word[HDR_LINK_ID_LSB+:LINK_ID_W] = link_id;
    word[HDR_FLAGS_LSB+HDR_FLAG_SOURCE_ERROR] = source_error;
    word[HDR_TIMING_LSB+:NUM_ROWS] = timing;
    return word;
  endfunction

  // Queue the frame of one crossing, header at cycle first
  task automatic send(input longint first, input logic [BCID_W-1:0] bcid, input int fault,
                      input logic [NUM_ROWS-1:0][RAW_W-1:0] towers, input logic [NUM_ROWS-1:0] timing);
    frame_t                 frame;
    logic   [   BCID_W-1:0] header_bcid;
    logic   [LINK_ID_W-1:0] link_id;

    if (fault < FAULT_NONE || fault > FAULT_LAST) begin
      $error("link %0d: unknown fault code %0d", INDEX, fault);
      errors++;
      return;
    end
    if (fault != FAULT_NONE) frames_faulted++;
    if (fault == FAULT_NOT_SENT) return;
    if (first <= cycle + 1 || first < last_end) begin
      $error("link %0d: frame at cycle %0d overlaps or is late (cycle %0d)", INDEX, first, cycle);
      errors++;
      return;
    end

    // Build header and payload
    header_bcid = (fault == FAULT_BCID) ? bcid + BCID_W'(BCID_SHIFT) : bcid;
    link_id = (fault == FAULT_LINK_ID) ? LINK_ID_W'(INDEX ^ 1) : LINK_ID_W'(INDEX);
    frame.first = first;
    frame.words = '0;
    frame.words[WORD_HEADER] = header(header_bcid, link_id, fault == FAULT_SOURCE, timing);
    for (int word = 1; word <= PAYLOAD_WORDS; word++) begin
      for (int lane = 0; lane < ROWS_PER_GROUP; lane++) begin
        frame.words[word][RAW_W*lane+:RAW_W] = towers[ROWS_PER_GROUP*(word-1)+lane];
      end
    end
    frame.words[WORD_TRAILER][CRC_W-1:0] = crc16(frame.words);

    // Corrupt after the CRC
    if (fault == FAULT_PAYLOAD_CRC) frame.words[1][0] = ~frame.words[1][0];
    if (fault == FAULT_HEADER_CRC) begin
      frame.words[WORD_HEADER][HDR_BCID_LSB+HEADER_BCID_FLIP] =
          ~frame.words[WORD_HEADER][HDR_BCID_LSB+HEADER_BCID_FLIP];
    end

    // Framing flags
    frame.valid = '1;
    frame.start = '0;
    frame.start[WORD_HEADER] = 1'b1;
    if (fault == FAULT_EXTRA_START) frame.start[WORD_EXTRA_START] = 1'b1;
    if (fault == FAULT_GAP) begin
      frame.valid[WORD_GAP] = 1'b0;
      frame.words[WORD_GAP] = '0;
    end

    // Drop the header's valid under its start flag and add two stray starts
    if (fault == FAULT_STRAY_STARTS) begin
      frame.valid[WORD_HEADER] = 1'b0;
      frame.start[WORD_STRAY_FIRST] = 1'b1;
      frame.start[WORD_STRAY_SECOND] = 1'b1;
    end

    frames.push_back(frame);
    last_end = first + FRAME_CYCLES;
  endtask

  // Drive the word of the next cycle
  always @(posedge clk) begin
    longint next;
    int     word;
    next = cycle + 1;
    while (frames.size() != 0 && frames[0].first + FRAME_CYCLES <= next) begin
      void'(frames.pop_front());
      frames_sent++;
    end
    if (frames.size() != 0 && frames[0].first <= next) begin
      word = int'(next - frames[0].first);
      valid <= frames[0].valid[word];
      start <= frames[0].start[word];
      data  <= frames[0].valid[word] ? frames[0].words[word] : '0;
    end else begin
      valid <= 1'b0;
      start <= 1'b0;
      data  <= '0;
    end
  end

endmodule
