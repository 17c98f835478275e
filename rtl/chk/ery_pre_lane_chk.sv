// Preprocessor lane checker

module ery_pre_lane_chk
  import ery_pre_pkg::*;
#(
    parameter int W = PRE_FILTER_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Beats
    input logic                  beat_valid,
    input logic [PRE_BEAT_W-1:0] beat_index,
    input logic                  beat_error,

    // Peak stage
    input logic                peak_valid,
    input logic signed [W-1:0] filter_earlier,
    input logic signed [W-1:0] filter_centre,
    input logic signed [W-1:0] filter_later,
    input logic                peak,

    // Last stage before the results
    input logic                final_valid,
    input logic                final_mask,
    input logic                final_saturated,
    input logic [PRE_ET_W-1:0] final_timing_min_et,

    // Results
    input logic                result_valid,
    input logic [PRE_ET_W-1:0] et,
    input logic                timing,
    input logic                bad,
    input logic                sat
);

  localparam int PEAK_STAGE = 3;

  // Count cycles since reset
  int unsigned settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled <= PRE_LANE_DEPTH) begin
      settled <= settled + 1;
    end
  end

  // Keep the beat errors of each channel and the channel of the peak stage
  logic [PRE_HISTORY-1:0] error_history[PRE_BEATS];
  logic bad_expected;
  logic [PEAK_STAGE-1:0][PRE_BEAT_W-1:0] beat_delay;

  assign bad_expected = beat_error || |error_history[beat_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < PRE_BEATS; channel++) begin
        error_history[channel] <= '0;
      end
    end else if (beat_valid) begin
      error_history[beat_index] <= {beat_error, error_history[beat_index][PRE_HISTORY-1:1]};
    end
    beat_delay <= {beat_delay[PEAK_STAGE-2:0], beat_index};
  end

  // Check the timing and the idle results
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= PRE_LANE_DEPTH |-> result_valid == $past(beat_valid, PRE_LANE_DEPTH))
  else $error("lane result valid is not the beat valid %0d cycles earlier", PRE_LANE_DEPTH);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> !$isunknown({et, timing, bad, sat}))
  else $error("lane result with an unknown bit");

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !result_valid |-> et == '0 && !timing && !bad && !sat)
  else $error("lane result not zero between beats");

  // Check the rules of a decision
  a_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= PRE_LANE_DEPTH && result_valid |-> bad == $past(bad_expected, PRE_LANE_DEPTH))
  else $error("lane bad flag differs from the beat errors of the channel's window");

  a_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
    final_valid && final_mask |=> et == '0 && !timing && !sat)
  else $error("masked decision with a nonzero result");

  a_saturated_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    final_valid && !final_mask && final_saturated |=>
      (et == '0 || et == PRE_ET_MAX) && !timing && sat == (et == PRE_ET_MAX))
  else $error("saturated decision gives ET %0d timing %0d sat %0d", et, timing, sat);

  a_sat_full :
  assert property (@(posedge clk) disable iff (!rst_n) sat |-> et == PRE_ET_MAX && !timing)
  else $error("saturated pulse without ET 255");

  a_timing_et :
  assert property (@(posedge clk) disable iff (!rst_n)
    final_valid |=> !timing || et != '0 && et >= $past(final_timing_min_et))
  else $error("timing bit with ET %0d below TIMING_MIN_ET", et);

  // Follow the plateau of each channel's filter outputs
  // Two decisions of a channel are neighbours when the older one's last two outputs are the
  // newer one's first two, which fails only across a reset or a settings switch.
  logic signed [W-1:0] last_centre[PRE_BEATS];
  logic signed [W-1:0] last_later[PRE_BEATS];
  logic [PRE_BEATS-1:0] last_known;
  logic [PRE_BEATS-1:0] last_peak;
  logic [PRE_BEATS-1:0] plateau_peak;
  logic [PRE_BEAT_W-1:0] peak_channel;
  logic neighbour;
  logic flat;

  assign peak_channel = beat_delay[PEAK_STAGE-1];
  assign neighbour = last_known[peak_channel] && filter_earlier == last_centre[peak_channel]
                  && filter_centre == last_later[peak_channel];
  assign flat = filter_centre == filter_earlier;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_known <= '0;
      last_peak <= '0;
      plateau_peak <= '0;
    end else if (peak_valid) begin
      last_known[peak_channel] <= 1'b1;
      last_centre[peak_channel] <= filter_centre;
      last_later[peak_channel] <= filter_later;
      last_peak[peak_channel] <= peak;
      plateau_peak[peak_channel] <= peak || neighbour && flat && plateau_peak[peak_channel];
    end
  end

  a_one_peak_per_plateau :
  assert property (@(posedge clk) disable iff (!rst_n)
    peak_valid && neighbour && flat && plateau_peak[peak_channel] |-> !peak)
  else $error("second peak on one plateau of channel %0d", peak_channel);

  a_no_neighbour_peaks :
  assert property (@(posedge clk) disable iff (!rst_n)
    peak_valid && neighbour && last_peak[peak_channel] |-> !peak)
  else $error("peaks at two neighbouring crossings of channel %0d", peak_channel);

  // Cover the decisions of interest
  c_plateau_peak :
  cover property (@(posedge clk) disable iff (!rst_n)
    peak_valid && peak && filter_centre == filter_later);

  c_plateau_after_peak :
  cover property (@(posedge clk) disable iff (!rst_n)
    peak_valid && neighbour && flat && plateau_peak[peak_channel]);

  c_saturated_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && sat);

  c_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
    result_valid && et == PRE_ET_MAX && !sat);

  c_timing :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && timing);

endmodule

bind ery_pre_lane ery_pre_lane_chk u_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .beat_valid(beats.valid),
    .beat_index(beats.beat),
    .beat_error(beats.error),
    .peak_valid(valid_pipe[2]),
    .filter_earlier(filter_earlier),
    .filter_centre(filter_centre),
    .filter_later(filter_later),
    .peak(peak_next),
    .final_valid(valid_pipe[STAGES-2]),
    .final_mask(flags_rounded.mask),
    .final_saturated(flags_rounded.saturated),
    .final_timing_min_et(timing_min_et_rounded),
    .result_valid(result.valid[LANE]),
    .et(result.et[LANE]),
    .timing(result.timing[LANE]),
    .bad(result.bad[LANE]),
    .sat(result.sat[LANE])
);
