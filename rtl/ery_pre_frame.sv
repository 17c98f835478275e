// Preprocessor link frames

module ery_pre_frame
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ery_pre_set_if.unit     settings,
    ery_pre_beat_if.sink    beats,
    ery_pre_result_if.frame results,
    ery_pre_count_if.source counts,

    // Core tower link
    output logic              core_valid,
    output logic              core_start,
    output logic [LINK_W-1:0] core_data,

    // Halo tower link
    output logic              halo_valid,
    output logic              halo_start,
    output logic [LINK_W-1:0] halo_data
);

  localparam logic [PRE_BEAT_W-1:0] LAST_BEAT = PRE_BEAT_W'(PRE_BEATS - 1);
  localparam int WORD_W = $clog2(FRAME_WORDS);
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(FRAME_WORDS - 1);
  localparam int ROWS = PRE_CHANNELS / 2;

  // The header leaves in H(n) = E(n) + 7 + PRE_HEADER_DELAY from a register loaded in H(n) - 1,
  // and beat 7 is on the beat interface in E(n) + 7 + PRE_INPUT_DEPTH
  localparam int LAUNCH_DELAY = PRE_HEADER_DELAY - PRE_INPUT_DEPTH - 1;

  // One store serves when the next frame's beat b arrives no earlier than the cycle in which
  // this frame's beat b is read for payload word b + 1; otherwise two alternate
  localparam int BANKS =
      XING_CYCLES + PRE_INPUT_DEPTH + PRE_LANE_DEPTH >= PRE_BEATS - 1 + PRE_HEADER_DELAY ? 1 : 2;

  if (PRE_LANE_DEPTH < 1 || PRE_LANE_DEPTH >= LAUNCH_DELAY) begin : g_depth_check
    $error("lane results of beat 7 arrive after the header is built");
  end

  // Frame settings, taken with the results of beat 0
  typedef struct packed {
    logic [LINK_ID_W-1:0] core_link_id;
    logic [LINK_ID_W-1:0] halo_link_id;
    logic                 halo_enable;
    logic                 configured;
  } frame_set_t;

  // Frame context, taken from the beat interface at beat 7
  typedef struct packed {
    logic              send;
    logic              good;
    logic              bank;
    logic [BCID_W-1:0] bcid;
  } context_t;

  // Beat slots on their way to the lane results
  logic       [PRE_LANE_DEPTH-1:0]                     slot_valid_q;
  logic       [PRE_LANE_DEPTH-1:0][    PRE_BEAT_W-1:0] slot_beat_q;
  logic       [PRE_LANE_DEPTH-1:0]                     slot_bank_q;
  logic                                                bank_next_q;
  logic                                                bank_q;
  logic                                                beat_bank;
  logic                                                result_valid;
  logic       [    PRE_BEAT_W-1:0]                     result_beat;
  logic                                                result_bank;
  logic                                                result_first;

  // Store of lane results, bad decisions already zeroed
  logic       [      PRE_ET_W-1:0]                     et_q               [2][PRE_CHANNELS];
  logic       [  PRE_CHANNELS-1:0]                     timing_q           [2];
  logic       [  PRE_CHANNELS-1:0]                     sat_q              [2];
  logic                                                lane_bad_q         [2];
  frame_set_t                                          set_q              [2];
  logic                                                lane_bad;

  // Taken bits of the frames before this one in its lock
  logic       [  PRE_HISTORY-1:0]                      taken_q;
  logic       [   PRE_WINDOW-1:0]                      window;
  context_t                                            pending_q;
  logic       [  LAUNCH_DELAY-1:0]                     launch_q;
  logic                                                launch;

  // Frame being built for the header
  context_t                                            frame;
  frame_set_t                                          frame_set;
  logic       [          ROWS-1:0]                     timing_rows;
  logic                                                error_flag;
  logic       [  PRE_CHANNELS-1:0]                     rate;
  logic       [   PRE_CHANNEL_W:0]                     sat_pulses;
  logic       [        LINK_W-1:0]                     core_header;
  logic       [        LINK_W-1:0]                     halo_header;

  // Words on their way out
  logic                                                sending_q;
  logic       [        WORD_W-1:0]                     word_q;
  logic                                                send_q;
  logic                                                halo_send_q;
  logic                                                good_q;
  logic                                                out_bank_q;
  logic       [    PRE_BEAT_W-1:0]                     payload_beat;
  logic       [        LINK_W-1:0]                     payload;
  logic                                                word_valid;
  logic                                                trailer;
  logic       [        LINK_W-1:0]                     core_word;
  logic       [        LINK_W-1:0]                     halo_word;
  logic       [         CRC_W-1:0]                     core_crc_q;
  logic       [         CRC_W-1:0]                     halo_crc_q;
  logic       [         CRC_W-1:0]                     core_crc_next;
  logic       [         CRC_W-1:0]                     halo_crc_next;

  // Pick a store for each frame at its beat 0
  assign beat_bank = beats.beat == '0 ? bank_next_q : bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_next_q <= 1'b0;
      bank_q <= 1'b0;
    end else if (beats.valid && beats.beat == '0) begin
      bank_q <= bank_next_q;
      bank_next_q <= BANKS > 1 ? !bank_next_q : 1'b0;
    end
  end

  // Delay each beat slot to the cycle of its lane results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q[0] <= beats.valid;
      for (int stage = 1; stage < PRE_LANE_DEPTH; stage++) begin
        slot_valid_q[stage] <= slot_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    slot_beat_q[0] <= beats.beat;
    slot_bank_q[0] <= beat_bank;
    for (int stage = 1; stage < PRE_LANE_DEPTH; stage++) begin
      slot_beat_q[stage] <= slot_beat_q[stage-1];
      slot_bank_q[stage] <= slot_bank_q[stage-1];
    end
  end

  assign result_valid = slot_valid_q[PRE_LANE_DEPTH-1];
  assign result_beat = slot_beat_q[PRE_LANE_DEPTH-1];
  assign result_bank = slot_bank_q[PRE_LANE_DEPTH-1];
  assign result_first = result_valid && result_beat == '0;

  // Store the lane results, zero where the lane says bad
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < PRE_CHANNELS; channel++) begin
      if (result_valid && results.valid[channel%PRE_LANES]
          && result_beat == PRE_BEAT_W'(channel / PRE_LANES)) begin
        et_q[result_bank][channel] <= results.bad[channel%PRE_LANES]
                                      ? '0 : results.et[channel%PRE_LANES];
        timing_q[result_bank][channel] <= results.timing[channel%PRE_LANES]
                                          && !results.bad[channel%PRE_LANES];
        sat_q[result_bank][channel] <= results.sat[channel%PRE_LANES]
                                       && !results.bad[channel%PRE_LANES];
      end
    end
  end

  always_comb begin
    lane_bad = 1'b0;
    for (int lane = 0; lane < PRE_LANES; lane++) begin
      lane_bad |= results.valid[lane] && results.bad[lane];
    end
  end

  // Gather the lane bad flags and take the frame settings with beat 0
  always_ff @(posedge clk) begin
    if (result_first) begin
      lane_bad_q[result_bank] <= lane_bad;
      set_q[result_bank] <= '{
          core_link_id: settings.block.core_link_id,
          halo_link_id: settings.block.halo_link_id,
          halo_enable: settings.block.halo_enable,
          configured: settings.configured
      };
    end else if (result_valid) begin
      lane_bad_q[result_bank] <= lane_bad_q[result_bank] || lane_bad;
    end
  end

  // Shift in the taken bit at beat 7, with no frame taken before the first of a lock
  assign window = {beats.first ? {PRE_HISTORY{1'b0}} : taken_q, beats.in_order};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (beats.valid && beats.beat == LAST_BEAT) begin
      taken_q <= window[PRE_HISTORY-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (beats.valid && beats.beat == LAST_BEAT) begin
      pending_q <= '{send: beats.send, good: &window, bank: bank_q, bcid: beats.decision_bcid};
    end
  end

  // Launch the header LAUNCH_DELAY cycles after beat 7
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_q <= '0;
    end else begin
      launch_q <= {launch_q[LAUNCH_DELAY-2:0], beats.valid && beats.beat == LAST_BEAT};
    end
  end

  assign launch = launch_q[LAUNCH_DELAY-1];

  // Build the header and the counter events of the launched frame
  assign frame = pending_q;
  assign frame_set = set_q[frame.bank];

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      timing_rows[row] = frame.good
          && (timing_q[frame.bank][2*row] || timing_q[frame.bank][2*row+1]);
    end
    sat_pulses = '0;
    for (int channel = 0; channel < PRE_CHANNELS; channel++) begin
      rate[channel] = frame.good && et_q[frame.bank][channel] != '0;
      sat_pulses += (PRE_CHANNEL_W + 1)'(frame.good && sat_q[frame.bank][channel]);
    end
  end

  assign error_flag = !frame.good || lane_bad_q[frame.bank] || !frame_set.configured;

  always_comb begin
    core_header = '0;
    core_header[HDR_BCID_LSB+:BCID_W] = frame.bcid;
    core_header[HDR_FLAGS_LSB+HDR_FLAG_SOURCE_ERROR] = error_flag;
    core_header[HDR_TIMING_LSB+:ROWS] = timing_rows;
    halo_header = core_header;
    core_header[HDR_LINK_ID_LSB+:LINK_ID_W] = frame_set.core_link_id;
    halo_header[HDR_LINK_ID_LSB+:LINK_ID_W] = frame_set.halo_link_id;
  end

  // Step through the payload and the trailer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sending_q <= 1'b0;
      word_q <= '0;
      send_q <= 1'b0;
      halo_send_q <= 1'b0;
      good_q <= 1'b0;
      out_bank_q <= 1'b0;
    end else if (launch) begin
      sending_q <= 1'b1;
      word_q <= WORD_W'(1);
      send_q <= frame.send;
      halo_send_q <= frame.send && frame_set.halo_enable;
      good_q <= frame.good;
      out_bank_q <= frame.bank;
    end else if (sending_q) begin
      sending_q <= word_q != LAST_WORD;
      word_q <= word_q + 1'b1;
    end
  end

  // Pack the lane ETs of one beat, lane l in bits 8l+7:8l
  assign payload_beat = PRE_BEAT_W'(word_q - 1'b1);

  always_comb begin
    for (int lane = 0; lane < PRE_LANES; lane++) begin
      payload[PRE_ET_W*lane+:PRE_ET_W] =
          good_q ? et_q[out_bank_q][PRE_LANES*int'(payload_beat)+lane] : '0;
    end
  end

  assign word_valid = launch || sending_q;
  assign trailer = sending_q && word_q == LAST_WORD;
  assign core_word = launch ? core_header : trailer ? LINK_W'(core_crc_q) : payload;
  assign halo_word = launch ? halo_header : trailer ? LINK_W'(halo_crc_q) : payload;

  // Run the CRC over the header and payload as they leave
  ery_link_crc u_core_crc (
      .crc_in (launch ? CRC_INIT : core_crc_q),
      .data   (core_word),
      .crc_out(core_crc_next)
  );

  ery_link_crc u_halo_crc (
      .crc_in (launch ? CRC_INIT : halo_crc_q),
      .data   (halo_word),
      .crc_out(halo_crc_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_crc_q <= CRC_INIT;
      halo_crc_q <= CRC_INIT;
    end else if (word_valid && !trailer) begin
      core_crc_q <= core_crc_next;
      halo_crc_q <= halo_crc_next;
    end
  end

  // Drive both links, zero between frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_valid <= 1'b0;
      core_start <= 1'b0;
      core_data <= '0;
      halo_valid <= 1'b0;
      halo_start <= 1'b0;
      halo_data <= '0;
    end else begin
      core_valid <= launch ? frame.send : sending_q && send_q;
      core_start <= launch && frame.send;
      core_data <= (launch ? frame.send : sending_q && send_q) ? core_word : '0;
      halo_valid <= launch ? frame.send && frame_set.halo_enable : sending_q && halo_send_q;
      halo_start <= launch && frame.send && frame_set.halo_enable;
      halo_data <= (launch ? frame.send && frame_set.halo_enable : sending_q && halo_send_q)
                   ? halo_word : '0;
    end
  end

  // Report every frame in its header cycle, sent or not
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counts.header <= 1'b0;
      counts.rate <= '0;
      counts.sat_pulses <= '0;
      counts.error_frame <= 1'b0;
    end else begin
      counts.header <= launch;
      counts.rate <= launch ? rate : '0;
      counts.sat_pulses <= launch ? sat_pulses : '0;
      counts.error_frame <= launch && frame.send && error_flag;
    end
  end

endmodule
