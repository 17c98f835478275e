// Preprocessor lane

module ery_pre_lane
  import ery_pkg::*;
  import ery_pre_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic clk,
    input logic rst_n,

    ery_pre_set_if.unit    settings,
    ery_pre_beat_if.sink   beats,
    ery_pre_result_if.lane result
);

  localparam int FILTER_W = PRE_FILTER_W + 1;
  localparam int DIFFERENCE_W = PRE_FILTER_W + 1;
  localparam int ROUNDED_W = PRE_PRODUCT_W - PRE_GAIN_FRAC;
  localparam logic [PRE_PRODUCT_W-1:0] ROUND_HALF = PRE_PRODUCT_W'(1) << (PRE_GAIN_FRAC - 1);
  localparam int LANE_W = $clog2(PRE_LANES);
  localparam logic [LANE_W-1:0] LANE_INDEX = LANE_W'(LANE);
  localparam int STAGES = 7;

  // Refuse a depth that the stages below do not give
  if (PRE_LANE_DEPTH != STAGES) begin : g_depth_check
    $error("ery_pre_lane has %0d stages, PRE_LANE_DEPTH is %0d", STAGES, PRE_LANE_DEPTH);
  end

  typedef struct packed {
    logic                    error;
    logic [ADC_SAMPLE_W-1:0] sample;
  } entry_t;

  typedef entry_t [PRE_HISTORY-1:0] history_t;
  typedef entry_t [PRE_WINDOW-1:0] window_t;

  // Flags of a decision, carried to the result
  typedef struct packed {
    logic bad;
    logic mask;
    logic saturated;
    logic sat_pulse;
  } flags_t;

  // Keep the valid beats
  logic [STAGES-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], beats.valid};
    end
  end

  // Read and shift the history of the beat's channel
  // Entry 0 is the oldest sample, so the window is the history followed by the new sample.
  history_t history[PRE_BEATS];
  entry_t arriving;

  assign arriving = '{error: beats.error, sample: beats.samples[LANE]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < PRE_BEATS; channel++) begin
        history[channel] <= '0;
      end
    end else if (beats.valid) begin
      history[beats.beat] <= {arriving, history[beats.beat][PRE_HISTORY-1:1]};
    end
  end

  // Capture the window and the settings of the beat
  window_t window;
  pre_channel_t channel_set;
  logic [ADC_SAMPLE_W-1:0] sat_high;
  logic [PRE_TIMING_LIMIT_W-1:0] timing_limit_window;
  logic [PRE_ET_W-1:0] timing_min_et_window;

  always_ff @(posedge clk) begin
    window <= {arriving, history[beats.beat]};
    channel_set <= settings.channel[{beats.beat, LANE_INDEX}];
    sat_high <= settings.block.sat_high;
    timing_limit_window <= settings.block.timing_limit;
    timing_min_et_window <= settings.block.timing_min_et;
  end

  // Apply the saturated-pulse rule
  // Window entry 3 is crossing m.
  logic [PRE_WINDOW-1:0] saturated_sample;
  flags_t flags_window;

  always_comb begin
    for (int index = 0; index < PRE_WINDOW; index++) begin
      saturated_sample[index] = window[index].sample == ADC_SATURATED;
    end
    flags_window.bad = |{window[6].error, window[5].error, window[4].error, window[3].error,
                         window[2].error, window[1].error, window[0].error};
    flags_window.mask = channel_set.mask;
    flags_window.saturated = |saturated_sample;
    flags_window.sat_pulse =
        saturated_sample[3] && !saturated_sample[2] && window[2].sample >= sat_high
        || saturated_sample[2] && !saturated_sample[1] && window[1].sample < sat_high;
  end

  // Reduce the three filter outputs less the pedestal
  logic [2:0][FILTER_W-1:0] filter_sum_next;
  logic [2:0][FILTER_W-1:0] filter_carry_next;

  for (genvar output_index = 0; output_index < 3; output_index++) begin : g_filter
    logic [PRE_TAPS-1:0][ADC_SAMPLE_W-1:0] taps;

    always_comb begin
      for (int tap = 0; tap < PRE_TAPS; tap++) begin
        taps[tap] = window[output_index+tap].sample;
      end
    end

    ery_pre_taps #(
        .W(FILTER_W)
    ) u_taps (
        .samples(taps),
        .coef(channel_set.coef),
        .pedestal(channel_set.pedestal),
        .sum(filter_sum_next[output_index]),
        .carry(filter_carry_next[output_index])
    );
  end

  logic [2:0][FILTER_W-1:0] filter_sum;
  logic [2:0][FILTER_W-1:0] filter_carry;
  flags_t flags_tree;
  logic [PRE_GAIN_W-1:0] gain_tree;
  logic [PRE_ET_W-1:0] noise_cut_tree;
  logic [PRE_TIMING_LIMIT_W-1:0] timing_limit_tree;
  logic [PRE_ET_W-1:0] timing_min_et_tree;

  always_ff @(posedge clk) begin
    filter_sum <= filter_sum_next;
    filter_carry <= filter_carry_next;
    flags_tree <= flags_window;
    gain_tree <= channel_set.gain;
    noise_cut_tree <= channel_set.noise_cut;
    timing_limit_tree <= timing_limit_window;
    timing_min_et_tree <= timing_min_et_window;
  end

  // Resolve the filter outputs
  logic signed [FILTER_W-1:0] filter_earlier;
  logic signed [FILTER_W-1:0] filter_centre;
  logic signed [FILTER_W-1:0] filter_later;
  flags_t flags_filter;
  logic [PRE_GAIN_W-1:0] gain_filter;
  logic [PRE_ET_W-1:0] noise_cut_filter;
  logic [PRE_TIMING_LIMIT_W-1:0] timing_limit_filter;
  logic [PRE_ET_W-1:0] timing_min_et_filter;

  always_ff @(posedge clk) begin
    filter_earlier <= filter_sum[0] + filter_carry[0];
    filter_centre <= filter_sum[1] + filter_carry[1];
    filter_later <= filter_sum[2] + filter_carry[2];
    flags_filter <= flags_tree;
    gain_filter <= gain_tree;
    noise_cut_filter <= noise_cut_tree;
    timing_limit_filter <= timing_limit_tree;
    timing_min_et_filter <= timing_min_et_tree;
  end

  // Find the peak
  logic peak_next;
  logic [PRE_AMPLITUDE_W-1:0] amplitude_next;
  logic [DIFFERENCE_W-1:0] difference_next;

  ery_pre_peak #(
      .W(FILTER_W)
  ) u_peak (
      .earlier(filter_earlier),
      .centre(filter_centre),
      .later(filter_later),
      .peak(peak_next),
      .amplitude(amplitude_next),
      .difference(difference_next)
  );

  logic peak;
  logic [PRE_AMPLITUDE_W-1:0] amplitude;
  logic [DIFFERENCE_W-1:0] difference_peak;
  flags_t flags_peak;
  logic [PRE_GAIN_W-1:0] gain_peak;
  logic [PRE_ET_W-1:0] noise_cut_peak;
  logic [PRE_TIMING_LIMIT_W-1:0] timing_limit_peak;
  logic [PRE_ET_W-1:0] timing_min_et_peak;

  always_ff @(posedge clk) begin
    peak <= peak_next;
    amplitude <= amplitude_next;
    difference_peak <= difference_next;
    flags_peak <= flags_filter;
    gain_peak <= gain_filter;
    noise_cut_peak <= noise_cut_filter;
    timing_limit_peak <= timing_limit_filter;
    timing_min_et_peak <= timing_min_et_filter;
  end

  // Reduce the gain and limit products
  // The rounding half rides in the gain product's tree, so one add gives the rounded ET.
  logic [PRE_PRODUCT_W-1:0] gain_sum_next;
  logic [PRE_PRODUCT_W-1:0] gain_carry_next;
  logic [PRE_PRODUCT_W-1:0] limit_sum_next;
  logic [PRE_PRODUCT_W-1:0] limit_carry_next;

  ery_pre_product #(
      .A_W(PRE_AMPLITUDE_W),
      .B_W(PRE_GAIN_W),
      .W(PRE_PRODUCT_W)
  ) u_gain_product (
      .a(amplitude),
      .b(gain_peak),
      .addend(ROUND_HALF),
      .sum(gain_sum_next),
      .carry(gain_carry_next)
  );

  ery_pre_product #(
      .A_W(PRE_AMPLITUDE_W),
      .B_W(PRE_TIMING_LIMIT_W),
      .W(PRE_PRODUCT_W)
  ) u_limit_product (
      .a(amplitude),
      .b(timing_limit_peak),
      .addend('0),
      .sum(limit_sum_next),
      .carry(limit_carry_next)
  );

  logic [PRE_PRODUCT_W-1:0] gain_sum;
  logic [PRE_PRODUCT_W-1:0] gain_carry;
  logic [PRE_PRODUCT_W-1:0] limit_sum;
  logic [PRE_PRODUCT_W-1:0] limit_carry;
  logic peak_product;
  logic [DIFFERENCE_W-1:0] difference_product;
  flags_t flags_product;
  logic [PRE_ET_W-1:0] noise_cut_product;
  logic [PRE_ET_W-1:0] timing_min_et_product;

  always_ff @(posedge clk) begin
    gain_sum <= gain_sum_next;
    gain_carry <= gain_carry_next;
    limit_sum <= limit_sum_next;
    limit_carry <= limit_carry_next;
    peak_product <= peak;
    difference_product <= difference_peak;
    flags_product <= flags_peak;
    noise_cut_product <= noise_cut_peak;
    timing_min_et_product <= timing_min_et_peak;
  end

  // Resolve the rounded ET and the limit product
  logic [ROUNDED_W-1:0] rounded_next;
  logic [ROUNDED_W-1:0] rounded;
  logic [PRE_PRODUCT_W-1:0] limit_total;
  logic peak_rounded;
  logic [DIFFERENCE_W-1:0] difference_rounded;
  flags_t flags_rounded;
  logic [PRE_ET_W-1:0] noise_cut_rounded;
  logic [PRE_ET_W-1:0] timing_min_et_rounded;

  assign rounded_next = ROUNDED_W'((gain_sum + gain_carry) >> PRE_GAIN_FRAC);

  always_ff @(posedge clk) begin
    rounded <= rounded_next;
    limit_total <= limit_sum + limit_carry;
    peak_rounded <= peak_product;
    difference_rounded <= difference_product;
    flags_rounded <= flags_product;
    noise_cut_rounded <= noise_cut_product;
    timing_min_et_rounded <= timing_min_et_product;
  end

  // Cut, clip and test the timing
  // ET is nonzero and at least TIMING_MIN_ET exactly when the rounded value passes the cut, is
  // nonzero and reaches TIMING_MIN_ET, since the clip keeps every value up to 255.
  logic [PRE_PRODUCT_W-1:0] scaled_difference;
  logic passed_cut;
  logic late;
  logic [PRE_ET_W-1:0] et_normal;
  logic timing_normal;
  logic [PRE_ET_W-1:0] et_next;
  logic timing_next;

  assign scaled_difference = PRE_PRODUCT_W'(difference_rounded) << PRE_TIMING_SHIFT;
  assign passed_cut = peak_rounded && rounded >= ROUNDED_W'(noise_cut_rounded);
  assign late = scaled_difference > limit_total;

  always_comb begin
    if (!passed_cut) begin
      et_normal = '0;
    end else if (|rounded[ROUNDED_W-1:PRE_ET_W]) begin
      et_normal = PRE_ET_MAX;
    end else begin
      et_normal = rounded[PRE_ET_W-1:0];
    end
    timing_normal = passed_cut && rounded != '0
                 && rounded >= ROUNDED_W'(timing_min_et_rounded) && late;

    if (flags_rounded.mask) begin
      et_next = '0;
      timing_next = 1'b0;
    end else if (flags_rounded.saturated) begin
      et_next = flags_rounded.sat_pulse ? PRE_ET_MAX : '0;
      timing_next = 1'b0;
    end else begin
      et_next = et_normal;
      timing_next = timing_normal;
    end
  end

  // Drive the results of the beat, and zero between beats
  logic [PRE_ET_W-1:0] et_q;
  logic timing_q;
  logic bad_q;
  logic sat_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !valid_pipe[STAGES-2]) begin
      et_q <= '0;
      timing_q <= 1'b0;
      bad_q <= 1'b0;
      sat_q <= 1'b0;
    end else begin
      et_q <= et_next;
      timing_q <= timing_next;
      bad_q <= flags_rounded.bad;
      sat_q <= !flags_rounded.mask && flags_rounded.saturated && flags_rounded.sat_pulse;
    end
  end

  assign result.valid[LANE] = valid_pipe[STAGES-1];
  assign result.et[LANE] = et_q;
  assign result.timing[LANE] = timing_q;
  assign result.bad[LANE] = bad_q;
  assign result.sat[LANE] = sat_q;

endmodule
