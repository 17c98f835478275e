// Preprocessor frame unit with plain ports

module ery_pre_frame_ports
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  pre_channel_t [PRE_CHANNELS-1:0]         channel,
    input  pre_block_t                              block,
    input  logic                                    configured,
    input  logic                                    beats_valid,
    input  logic [PRE_BEAT_W-1:0]                   beats_beat,
    input  logic [PRE_LANES-1:0][ADC_SAMPLE_W-1:0]  beats_samples,
    input  logic                                    beats_error,
    input  logic                                    beats_in_order,
    input  logic                                    beats_first,
    input  logic                                    beats_send,
    input  logic [BCID_W-1:0]                       beats_bcid,
    input  logic [BCID_W-1:0]                       beats_decision_bcid,
    input  logic [PRE_LANES-1:0]                    result_valid,
    input  logic [PRE_LANES-1:0][PRE_ET_W-1:0]      result_et,
    input  logic [PRE_LANES-1:0]                    result_timing,
    input  logic [PRE_LANES-1:0]                    result_bad,
    input  logic [PRE_LANES-1:0]                    result_sat,
    output logic                                    counts_header,
    output logic [PRE_CHANNELS-1:0]                 counts_rate,
    output logic [PRE_CHANNEL_W:0]                  counts_sat_pulses,
    output logic                                    counts_error_frame,
    output logic                                    core_valid,
    output logic                                    core_start,
    output logic [LINK_W-1:0]                       core_data,
    output logic                                    halo_valid,
    output logic                                    halo_start,
    output logic [LINK_W-1:0]                       halo_data
);

  ery_pre_set_if settings ();
  ery_pre_beat_if beats ();
  ery_pre_result_if results ();
  ery_pre_count_if counts ();

  // Drive every field that the frame unit reads, and bring out its counts
  for (genvar index = 0; index < PRE_CHANNELS; index++) begin : g_channel
    assign settings.channel[index] = channel[index];
  end

  for (genvar lane = 0; lane < PRE_LANES; lane++) begin : g_lane
    assign results.valid[lane] = result_valid[lane];
    assign results.et[lane] = result_et[lane];
    assign results.timing[lane] = result_timing[lane];
    assign results.bad[lane] = result_bad[lane];
    assign results.sat[lane] = result_sat[lane];
  end

  assign settings.block = block;
  assign settings.configured = configured;
  assign beats.valid = beats_valid;
  assign beats.beat = beats_beat;
  assign beats.samples = beats_samples;
  assign beats.error = beats_error;
  assign beats.in_order = beats_in_order;
  assign beats.first = beats_first;
  assign beats.send = beats_send;
  assign beats.bcid = beats_bcid;
  assign beats.decision_bcid = beats_decision_bcid;
  assign counts_header = counts.header;
  assign counts_rate = counts.rate;
  assign counts_sat_pulses = counts.sat_pulses;
  assign counts_error_frame = counts.error_frame;

  ery_pre_frame u_frame (
      .clk       (clk),
      .rst_n     (rst_n),
      .settings  (settings),
      .beats     (beats),
      .results   (results),
      .counts    (counts),
      .core_valid(core_valid),
      .core_start(core_start),
      .core_data (core_data),
      .halo_valid(halo_valid),
      .halo_start(halo_start),
      .halo_data (halo_data)
  );

endmodule
