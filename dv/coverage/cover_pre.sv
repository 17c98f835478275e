// Preprocessor cover points

module ery_pre_lane_cov
  import ery_pre_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic [$clog2(PRE_LANES)-1:0]  lane,
    input logic                          beat_valid,
    input logic [PRE_BEAT_W-1:0]         beat,
    input logic                          window_valid,
    input logic                          window_mask,
    input logic [PRE_WINDOW-1:0]         saturated,
    input logic [ADC_SAMPLE_W-1:0]       before_first,
    input logic [ADC_SAMPLE_W-1:0]       before_second,
    input logic [ADC_SAMPLE_W-1:0]       sat_high,
    input logic                          peak_valid,
    input logic                          peak,
    input logic signed [PRE_FILTER_W:0]  filter_centre,
    input logic signed [PRE_FILTER_W:0]  filter_later,
    input logic                          peak_mask,
    input logic                          peak_saturated,
    input logic                          final_valid,
    input logic                          final_mask,
    input logic                          final_bad,
    input logic                          result_valid,
    input logic [PRE_ET_W-1:0]           et,
    input logic                          result_bad,
    input logic                          result_sat
);

  localparam int SPAN = 4;
  localparam int HISTORY = 2 * SPAN + 1;

  // Follow the beat of each decision to the result
  logic [PRE_LANE_DEPTH-1:0][PRE_BEAT_W-1:0] beat_pipe;

  always_ff @(posedge clk) begin
    beat_pipe <= {beat_pipe[PRE_LANE_DEPTH-2:0], beat};
  end

  // Keep the last nine decisions of each channel: a pulse, and a clean decision
  logic [PRE_BEATS-1:0][HISTORY-1:0] pulse_seen;
  logic [PRE_BEATS-1:0][HISTORY-1:0] clean_seen;
  logic [PRE_BEAT_W-1:0] result_beat;

  assign result_beat = beat_pipe[PRE_LANE_DEPTH-1];

  logic [PRE_BEATS-1:0] updated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_seen <= '0;
      clean_seen <= '0;
      updated <= '0;
    end else begin
      updated <= '0;
      if (result_valid) begin
        pulse_seen[result_beat] <= {pulse_seen[result_beat][HISTORY-2:0], et != '0};
        clean_seen[result_beat] <= {clean_seen[result_beat][HISTORY-2:0], !result_bad && !result_sat};
        updated[result_beat] <= 1'b1;
      end
    end
  end

  // An isolated pulse: a decision with ET on the normal path, four quiet decisions either side
  for (genvar b = 0; b < PRE_BEATS; b++) begin : g_beat
    int isolated_pulse_hits = 0;

    pre_isolated_pulse :
    cover property (@(posedge clk) disable iff (!rst_n)
        updated[b] && pulse_seen[b] == HISTORY'(1) << SPAN && &clean_seen[b]) isolated_pulse_hits++;

    final $display("cover: channel %0d isolated pulses %0d", PRE_LANES * b + int'(lane),
                   isolated_pulse_hits);
  end

  // A peak at the first crossing of a plateau of equal filter outputs
  int plateau_hits = 0;

  pre_plateau_peak :
  cover property (@(posedge clk) disable iff (!rst_n)
      peak_valid && peak && filter_centre == filter_later && !peak_mask && !peak_saturated)
      plateau_hits++;

  // Saturated pulses assigned by each arm of the rule, and the sample before on either side of
  // SAT_HIGH
  int sat_first_hits = 0;
  int sat_second_hits = 0;
  int sat_at_high_hits = 0;
  int sat_below_high_hits = 0;
  logic first_at_three;

  assign first_at_three = window_valid && !window_mask && saturated[3] && !saturated[2];

  pre_sat_assigned_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_at_three && before_first >= sat_high) sat_first_hits++;
  pre_sat_assigned_second :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_valid && !window_mask && saturated[2] && !saturated[1] && before_second < sat_high)
      sat_second_hits++;
  pre_sat_before_at_high :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_at_three && before_first == sat_high) sat_at_high_hits++;
  pre_sat_before_below_high :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_at_three && sat_high != '0 && before_first == sat_high - 1'b1) sat_below_high_hits++;

  // Masked and bad decisions
  int masked_hits = 0;
  int bad_hits = 0;

  pre_masked_decision :
  cover property (@(posedge clk) disable iff (!rst_n) final_valid && final_mask) masked_hits++;
  pre_bad_decision :
  cover property (@(posedge clk) disable iff (!rst_n) final_valid && final_bad) bad_hits++;

  final begin
    $display("cover: lane %0d plateau peaks %0d, saturated first %0d, second %0d, before at SAT_HIGH %0d, one below %0d, masked %0d, bad %0d",
             lane, plateau_hits, sat_first_hits, sat_second_hits, sat_at_high_hits,
             sat_below_high_hits, masked_hits, bad_hits);
  end

endmodule

module ery_pre_input_cov
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   stage_valid,
    input logic [PRE_BEAT_W-1:0]  stage_beat,
    input logic                   adc_valid_q,
    input logic                   new_lock,
    input logic [ADC_DELAY_W-1:0] delay_before,
    input logic                   set_started,
    input logic                   set_load,
    input logic                   resync,
    input logic                   phase_locked
);

  localparam logic [PRE_BEAT_W-1:0] LAST_BEAT = PRE_BEAT_W'(PRE_BEATS - 1);

  // Collect the valid beats of each expected frame
  logic [PRE_BEATS-1:0] valid_beats;
  logic [PRE_BEATS-1:0] frame_valid;

  always_comb begin
    frame_valid = valid_beats;
    frame_valid[stage_beat] = adc_valid_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_beats <= '0;
    end else if (stage_valid) begin
      valid_beats <= stage_beat == LAST_BEAT ? '0 : frame_valid;
    end
  end

  // A frame cut at each beat: valid up to the beat before, and never again
  for (genvar k = 0; k < PRE_BEATS; k++) begin : g_cut
    int frame_cut_hits = 0;

    pre_frame_cut :
    cover property (@(posedge clk) disable iff (!rst_n)
        stage_valid && stage_beat == LAST_BEAT && frame_valid == PRE_BEATS'((1 << k) - 1))
        frame_cut_hits++;

    final $display("cover: cut at beat %0d frames %0d", k, frame_cut_hits);
  end

  // ADC_DELAY taken at a lock, switch, resync
  int delay_zero_hits = 0;
  int delay_max_hits = 0;
  int switch_start_hits = 0;
  int switch_load_hits = 0;
  int resync_hits = 0;

  pre_lock_delay_zero :
  cover property (@(posedge clk) disable iff (!rst_n) new_lock && delay_before == '0)
      delay_zero_hits++;
  pre_lock_delay_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      new_lock && delay_before == ADC_DELAY_W'(ADC_DELAY_MAX)) delay_max_hits++;
  pre_switch_start :
  cover property (@(posedge clk) disable iff (!rst_n) set_started) switch_start_hits++;
  pre_switch_load :
  cover property (@(posedge clk) disable iff (!rst_n) set_load) switch_load_hits++;
  pre_resync_locked :
  cover property (@(posedge clk) disable iff (!rst_n) resync && phase_locked) resync_hits++;

  final begin
    $display("cover: locks at ADC_DELAY 0 %0d, at %0d %0d, switch starts %0d, loads %0d, resyncs %0d",
             delay_zero_hits, ADC_DELAY_MAX, delay_max_hits, switch_start_hits, switch_load_hits,
             resync_hits);
  end

endmodule

module ery_pre_spy_cov (
    input logic clk,
    input logic rst_n,
    input logic last_write,
    input logic capturing,
    input logic read,
    input logic read_pending,
    input logic write
);

  int capture_done_hits = 0;
  int read_in_capture_hits = 0;
  int read_held_hits = 0;

  pre_spy_capture_done :
  cover property (@(posedge clk) disable iff (!rst_n) last_write) capture_done_hits++;
  pre_spy_read_in_capture :
  cover property (@(posedge clk) disable iff (!rst_n) read && capturing) read_in_capture_hits++;
  pre_spy_read_held :
  cover property (@(posedge clk) disable iff (!rst_n) read_pending && write) read_held_hits++;

  final begin
    $display("cover: spy captures %0d, reads during a capture %0d, reads held by a write %0d",
             capture_done_hits, read_in_capture_hits, read_held_hits);
  end

endmodule

bind ery_pre_lane ery_pre_lane_cov u_pre_lane_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane          (LANE_INDEX),
    .beat_valid    (beats.valid),
    .beat          (beats.beat),
    .window_valid  (valid_pipe[0]),
    .window_mask   (channel_set.mask),
    .saturated     (saturated_sample),
    .before_first  (window[2].sample),
    .before_second (window[1].sample),
    .sat_high      (sat_high),
    .peak_valid    (valid_pipe[2]),
    .peak          (peak_next),
    .filter_centre (filter_centre),
    .filter_later  (filter_later),
    .peak_mask     (flags_filter.mask),
    .peak_saturated(flags_filter.saturated),
    .final_valid   (valid_pipe[STAGES-2]),
    .final_mask    (flags_rounded.mask),
    .final_bad     (flags_rounded.bad),
    .result_valid  (result.valid[LANE]),
    .et            (result.et[LANE]),
    .result_bad    (result.bad[LANE]),
    .result_sat    (result.sat[LANE])
);

bind ery_pre_input ery_pre_input_cov u_pre_input_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .stage_valid (stage_valid),
    .stage_beat  (stage_beat),
    .adc_valid_q (adc_valid_q),
    .new_lock    (new_lock),
    .delay_before(delay_before_q),
    .set_started (ctrl.set_started),
    .set_load    (ctrl.set_load),
    .resync      (ctrl.resync),
    .phase_locked(ctrl.phase_locked)
);

bind ery_pre_spy ery_pre_spy_cov u_pre_spy_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .last_write  (last_write),
    .capturing   (capturing),
    .read        (spy.read),
    .read_pending(read_pending),
    .write       (write)
);
