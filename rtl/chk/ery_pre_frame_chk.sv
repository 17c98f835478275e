// Preprocessor frame checker

module ery_pre_frame_chk
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Beats and settings
    input logic                    beat_valid,
    input logic [  PRE_BEAT_W-1:0] beat_index,
    input logic                    beat_in_order,
    input logic                    beat_first,
    input logic                    beat_send,
    input logic [      BCID_W-1:0] beat_decision_bcid,
    input logic                    halo_enable,
    input logic [   LINK_ID_W-1:0] core_link_id,
    input logic [   LINK_ID_W-1:0] halo_link_id,
    input logic                    configured,

    // Counter events
    input logic                    header,
    input logic [PRE_CHANNELS-1:0] rate,
    input logic [ PRE_CHANNEL_W:0] sat_pulses,
    input logic                    error_frame,

    // Links
    input logic              core_valid,
    input logic              core_start,
    input logic [LINK_W-1:0] core_data,
    input logic              halo_valid,
    input logic              halo_start,
    input logic [LINK_W-1:0] halo_data
);

  localparam logic [PRE_BEAT_W-1:0] LAST_BEAT = PRE_BEAT_W'(PRE_BEATS - 1);
  localparam int HEADER_LAG = PRE_HEADER_DELAY - PRE_INPUT_DEPTH;
  localparam int CAPTURE_LAG = HEADER_LAG + PRE_BEATS - 1 - PRE_LANE_DEPTH;
  localparam int ROWS = PRE_CHANNELS / 2;

  typedef struct packed {
    logic              event_seen;
    logic              send;
    logic              good;
    logic [BCID_W-1:0] bcid;
  } slot_t;

  slot_t history_q[HEADER_LAG];
  slot_t due;
  logic [PRE_HISTORY-1:0] taken_q;
  logic [PRE_WINDOW-1:0] window;
  logic beat7;

  logic [CAPTURE_LAG-1:0] halo_q;
  logic [CAPTURE_LAG-1:0] configured_q;
  logic [CAPTURE_LAG-1:0][LINK_ID_W-1:0] core_id_q;
  logic [CAPTURE_LAG-1:0][LINK_ID_W-1:0] halo_id_q;

  int core_word;
  int halo_word;
  logic [CRC_W-1:0] core_crc;
  logic [CRC_W-1:0] halo_crc;
  logic [PRE_CHANNELS-1:0] frame_rate;
  logic frame_good;

  function automatic logic [CRC_W-1:0] crc_word(input logic [CRC_W-1:0] crc_in,
                                                input logic [LINK_W-1:0] word);
    logic [CRC_W-1:0] crc;
    crc = crc_in;
    for (int b = LINK_W - 1; b >= 0; b--) begin
      crc = {crc[CRC_W-2:0], 1'b0} ^ ((crc[CRC_W-1] ^ word[b]) ? CRC_POLY : '0);
    end
    return crc;
  endfunction

  // Keep the taken bits of the lock and carry each frame to its header cycle
  assign beat7 = beat_valid && beat_index == LAST_BEAT;
  assign window = {beat_first ? {PRE_HISTORY{1'b0}} : taken_q, beat_in_order};
  assign due = history_q[HEADER_LAG-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
      for (int i = 0; i < HEADER_LAG; i++) begin
        history_q[i] <= '0;
      end
    end else begin
      if (beat7) begin
        taken_q <= window[PRE_HISTORY-1:0];
      end
      history_q[0] <= '{event_seen: beat7, send: beat7 && beat_send, good: &window,
                        bcid: beat_decision_bcid};
      for (int i = 1; i < HEADER_LAG; i++) begin
        history_q[i] <= history_q[i-1];
      end
    end
  end

  // Keep the settings of the cycles before, to find those of the cycle of beat 0's results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halo_q <= '0;
      configured_q <= '0;
      core_id_q <= '0;
      halo_id_q <= '0;
    end else begin
      halo_q <= {halo_q[CAPTURE_LAG-2:0], halo_enable};
      configured_q <= {configured_q[CAPTURE_LAG-2:0], configured};
      core_id_q <= {core_id_q[CAPTURE_LAG-2:0], core_link_id};
      halo_id_q <= {halo_id_q[CAPTURE_LAG-2:0], halo_link_id};
    end
  end

  // One header per expected frame with send, HEADER_DELAY after beat 7 at the port
  a_header_time :
  assert property (@(posedge clk) disable iff (!rst_n) core_start == due.send)
  else $error("core header %0b, expected %0b", $sampled(core_start), $sampled(due.send));

  a_count_time :
  assert property (@(posedge clk) disable iff (!rst_n) header == due.event_seen)
  else $error("counter header event %0b, expected %0b", $sampled(header), $sampled(due.event_seen));

  a_halo_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    halo_start == (due.send && halo_q[CAPTURE_LAG-1]))
  else $error("halo header %0b against its frame's halo enable", $sampled(halo_start));

  a_link_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_start |-> core_data[HDR_LINK_ID_LSB+:LINK_ID_W] == core_id_q[CAPTURE_LAG-1]
        && (!halo_start || halo_data[HDR_LINK_ID_LSB+:LINK_ID_W] == halo_id_q[CAPTURE_LAG-1]))
  else $error("link ID differs from the frame's settings");

  a_unconfigured :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_start && !configured_q[CAPTURE_LAG-1] |-> core_data[HDR_FLAGS_LSB+HDR_FLAG_SOURCE_ERROR])
  else $error("frame of the reset settings without the error flag");

  a_header_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_start |-> core_data[HDR_BCID_LSB+:BCID_W] == due.bcid && core_data[31:25] == '0
        && core_data[23:21] == '0 && core_data[15:12] == '0)
  else $error("header of crossing %0d carries %0d", $sampled(due.bcid), $sampled(core_data[11:0]));

  a_header_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_start && !due.good |-> core_data[HDR_FLAGS_LSB+HDR_FLAG_SOURCE_ERROR]
        && core_data[HDR_TIMING_LSB+:ROWS] == '0)
  else $error("frame with a frame not taken in its window not flagged");

  a_bad_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    header && !due.good |-> rate == '0 && sat_pulses == '0)
  else $error("rate or saturated pulses counted for a bad frame");

  a_error_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    error_frame == (core_start && core_data[HDR_FLAGS_LSB+HDR_FLAG_SOURCE_ERROR]))
  else $error("error frame event %0b against the header flag", $sampled(error_frame));

  a_count_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !header |-> rate == '0 && sat_pulses == '0 && !error_frame)
  else $error("counter events outside a header cycle");

  // Ten consecutive words, start on the header only, zero when idle
  a_core_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && core_start |=> (core_valid && !core_start) [* 9])
  else $error("core frame shorter than ten words or restarted");

  a_halo_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && halo_start |=> (halo_valid && !halo_start) [* 9])
  else $error("halo frame shorter than ten words or restarted");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_word <= FRAME_WORDS;
      halo_word <= FRAME_WORDS;
      core_crc <= CRC_INIT;
      halo_crc <= CRC_INIT;
      frame_rate <= '0;
      frame_good <= 1'b0;
    end else begin
      core_word <= core_start ? 1 : core_word < FRAME_WORDS ? core_word + 1 : core_word;
      halo_word <= halo_start ? 1 : halo_word < FRAME_WORDS ? halo_word + 1 : halo_word;
      if (core_valid) begin
        core_crc <= crc_word(core_start ? CRC_INIT : core_crc, core_data);
      end
      if (halo_valid) begin
        halo_crc <= crc_word(halo_start ? CRC_INIT : halo_crc, halo_data);
      end
      if (header) begin
        frame_rate <= rate;
        frame_good <= due.good;
      end
    end
  end

  a_core_extent :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_valid |-> core_start || core_word < FRAME_WORDS)
  else $error("core word outside a frame");

  a_halo_extent :
  assert property (@(posedge clk) disable iff (!rst_n)
    halo_valid |-> halo_start || halo_word < FRAME_WORDS)
  else $error("halo word outside a frame");

  a_core_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !core_valid |-> core_data == '0)
  else $error("core data not zero between frames");

  a_halo_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !halo_valid |-> halo_data == '0)
  else $error("halo data not zero between frames");

  a_core_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_valid && !core_start && core_word == FRAME_WORDS - 1 |->
        core_data == LINK_W'(core_crc))
  else $error("core trailer %h, CRC of the words %h", $sampled(core_data[15:0]), $sampled(core_crc));

  a_halo_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
    halo_valid && !halo_start && halo_word == FRAME_WORDS - 1 |->
        halo_data == LINK_W'(halo_crc))
  else $error("halo trailer %h, CRC of the words %h", $sampled(halo_data[15:0]), $sampled(halo_crc));

  // Each payload ET is nonzero exactly where the rate event counted it
  for (genvar lane = 0; lane < PRE_LANES; lane++) begin : g_rate
    a_payload_rate :
    assert property (@(posedge clk) disable iff (!rst_n)
      core_valid && !core_start && core_word < FRAME_WORDS - 1 |->
          (core_data[PRE_ET_W*lane+:PRE_ET_W] != '0)
          == frame_rate[PRE_LANES*(core_word-1)+lane])
    else $error("payload word %0d lane %0d disagrees with the rate event", $sampled(core_word),
                lane);
  end

  a_payload_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_valid && !core_start && core_word < FRAME_WORDS - 1 && !frame_good |-> core_data == '0)
  else $error("payload of a bad frame not zero");

  a_halo_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    halo_valid && !halo_start && halo_word < FRAME_WORDS - 1 |-> halo_data == core_data)
  else $error("halo payload differs from the core payload");

  // Cover a good frame, a halo frame and an unconfigured frame
  c_good :
  cover property (@(posedge clk) disable iff (!rst_n) core_start && due.good);

  c_halo :
  cover property (@(posedge clk) disable iff (!rst_n) halo_start);

  c_unconfigured :
  cover property (@(posedge clk) disable iff (!rst_n) beat7 && !configured);

endmodule

bind ery_pre_frame ery_pre_frame_chk u_pre_frame_chk (
    .clk(clk),
    .rst_n(rst_n),
    .beat_valid(beats.valid),
    .beat_index(beats.beat),
    .beat_in_order(beats.in_order),
    .beat_first(beats.first),
    .beat_send(beats.send),
    .beat_decision_bcid(beats.decision_bcid),
    .halo_enable(settings.block.halo_enable),
    .core_link_id(settings.block.core_link_id),
    .halo_link_id(settings.block.halo_link_id),
    .configured(settings.configured),
    .header(counts.header),
    .rate(counts.rate),
    .sat_pulses(counts.sat_pulses),
    .error_frame(counts.error_frame),
    .core_valid(core_valid),
    .core_start(core_start),
    .core_data(core_data),
    .halo_valid(halo_valid),
    .halo_start(halo_start),
    .halo_data(halo_data)
);
