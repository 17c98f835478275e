// Preprocessor lane unit testbench

module tb_pre_lane;
  import ery_pkg::*;
  import ery_pre_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int SATURATED = 1023;
  localparam real PULSE_SHAPE[7] = '{0.0, 0.22, 1.0, 0.72, 0.38, 0.16, 0.05};
  localparam int STANDARD_COEF[PRE_TAPS] = '{0, 7, 31, 22, 12};

  typedef struct {
    int sample[PRE_WINDOW];
    bit error[PRE_WINDOW];
  } window_t;

  typedef struct {
    longint due;
    int channel;
    int et;
    bit timing;
    bit bad;
    bit sat;
  } expect_t;

  // Decision details that the stimulus and the tallies read
  typedef struct {
    bit saturated;
    bit peak;
    longint filter[3];
    longint amplitude;
    longint rounded;
    longint difference;
    int et;
    bit timing;
    bit bad;
    bit sat;
  } decision_t;

  typedef struct {
    longint start;
    real amplitude;
    real phase;
  } pulse_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  string test_name;
  int frames;

  // Model state: the last six samples of each channel, oldest first
  int history_sample[PRE_CHANNELS][PRE_HISTORY];
  bit history_error[PRE_CHANNELS][PRE_HISTORY];
  expect_t expected[PRE_LANES][$];
  pulse_t pulses[PRE_CHANNELS][$];
  int level[PRE_CHANNELS];
  longint crossing = 0;

  // Tallies of the decision kinds
  int tally_peak = 0;
  int tally_et = 0;
  int tally_clipped = 0;
  int tally_cut_edge = 0;
  int tally_cut_below = 0;
  int tally_timing = 0;
  int tally_limit_edge = 0;
  int tally_min_edge = 0;
  int tally_sat = 0;
  int tally_sat_zero = 0;
  int tally_sat_high_edge = 0;
  int tally_masked = 0;
  int tally_bad = 0;
  int tally_plateau = 0;

  ery_pre_set_if settings ();
  ery_pre_beat_if beats ();
  ery_pre_result_if results ();

  for (genvar lane = 0; lane < PRE_LANES; lane++) begin : g_lane
    ery_pre_lane #(
        .LANE(lane)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .settings(settings.unit),
        .beats(beats.sink),
        .result(results.lane)
    );
  end

  always #1 clk = !clk;

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  always @(posedge clk) cycle++;

  // Decide one crossing of one channel as the algorithm specification states it
  function automatic decision_t decide(window_t window, pre_channel_t channel, pre_block_t block);
    decision_t decision = '{default: 0};
    int coef[PRE_TAPS];
    longint pedestal;
    bit masked;
    for (int index = 0; index < PRE_WINDOW; index++) begin
      decision.bad |= window.error[index];
      decision.saturated |= window.sample[index] == SATURATED;
    end
    for (int tap = 0; tap < PRE_TAPS; tap++) begin
      coef[tap] = int'(signed'(channel.coef[tap]));
    end
    pedestal = longint'(signed'(channel.pedestal));
    masked = channel.mask;

    // Window index 3 is crossing m
    for (int output_index = 0; output_index < 3; output_index++) begin
      decision.filter[output_index] = 0;
      for (int tap = 0; tap < PRE_TAPS; tap++) begin
        decision.filter[output_index] += longint'(coef[tap]) * window.sample[output_index+tap];
      end
    end
    decision.peak = decision.filter[1] > decision.filter[0]
                 && decision.filter[1] >= decision.filter[2];
    decision.amplitude = decision.filter[1] - pedestal;
    if (decision.amplitude < 0) begin
      decision.amplitude = 0;
    end
    decision.rounded = (decision.amplitude * longint'(channel.gain) + 32768) / 65536;
    decision.difference = decision.filter[2] - decision.filter[0];
    if (decision.difference < 0) begin
      decision.difference = -decision.difference;
    end

    if (masked) begin
      decision.et = 0;
    end else if (decision.saturated) begin
      bit at_m;
      bit at_next;
      at_m = window.sample[3] == SATURATED && window.sample[2] != SATURATED
          && window.sample[2] >= int'(block.sat_high);
      at_next = window.sample[2] == SATURATED && window.sample[1] != SATURATED
             && window.sample[1] < int'(block.sat_high);
      decision.sat = at_m || at_next;
      decision.et = decision.sat ? 255 : 0;
    end else if (decision.peak) begin
      decision.et = decision.rounded < longint'(channel.noise_cut) ? 0
                  : decision.rounded > 255 ? 255 : int'(decision.rounded);
      decision.timing = decision.et != 0 && decision.et >= int'(block.timing_min_et)
                     && decision.difference * 256 > longint'(block.timing_limit) * decision.amplitude;
    end
    return decision;
  endfunction

  function automatic window_t window_of(int channel, int sample, bit error);
    window_t window;
    for (int index = 0; index < PRE_HISTORY; index++) begin
      window.sample[index] = history_sample[channel][index];
      window.error[index] = history_error[channel][index];
    end
    window.sample[PRE_HISTORY] = sample;
    window.error[PRE_HISTORY] = error;
    return window;
  endfunction

  function automatic int clamp(longint value, longint low, longint high);
    return int'(value < low ? low : value > high ? high : value);
  endfunction

  // Draw a standard normal value from twelve uniform ones
  function automatic real normal();
    real total = 0.0;
    for (int index = 0; index < 12; index++) begin
      total += real'($urandom_range(1000000)) / 1000000.0;
    end
    return total - 6.0;
  endfunction

  function automatic real shape(real x);
    int left;
    real fraction;
    if (x <= -2.0 || x > 4.0) begin
      return 0.0;
    end
    left = int'($floor(x)) + 2;
    fraction = x - $floor(x);
    if (left >= 6) begin
      return PULSE_SHAPE[6];
    end
    return PULSE_SHAPE[left] + fraction * (PULSE_SHAPE[left+1] - PULSE_SHAPE[left]);
  endfunction

  // Set the standard settings of one channel
  function automatic pre_channel_t standard_channel();
    pre_channel_t channel;
    for (int tap = 0; tap < PRE_TAPS; tap++) begin
      channel.coef[tap] = PRE_COEF_W'(STANDARD_COEF[tap]);
    end
    channel.pedestal = PRE_PEDESTAL_W'(3600);
    channel.gain = PRE_GAIN_W'(248);
    channel.noise_cut = PRE_ET_W'(3);
    channel.mask = 1'b0;
    return channel;
  endfunction

  function automatic pre_block_t standard_block();
    pre_block_t block = '0;
    block.sat_high = ADC_SAMPLE_W'(200);
    block.timing_limit = PRE_TIMING_LIMIT_W'(64);
    block.timing_min_et = PRE_ET_W'(4);
    return block;
  endfunction

  // Draw random settings of one channel, the pedestal near the coefficients' sum times a level
  function automatic pre_channel_t random_channel(int mask_percent);
    pre_channel_t channel;
    longint coef_sum = 0;
    for (int tap = 0; tap < PRE_TAPS; tap++) begin
      channel.coef[tap] = PRE_COEF_W'($urandom);
      coef_sum += longint'(signed'(channel.coef[tap]));
    end
    case ($urandom_range(3))
      0: channel.pedestal = PRE_PEDESTAL_W'($urandom);
      1: channel.pedestal = '0;
      default: channel.pedestal = PRE_PEDESTAL_W'(coef_sum * $urandom_range(100));
    endcase
    case ($urandom_range(3))
      0: channel.gain = PRE_GAIN_W'($urandom);
      1: channel.gain = PRE_GAIN_W'($urandom_range(4095, 4000));
      default: channel.gain = PRE_GAIN_W'($urandom_range(400));
    endcase
    channel.noise_cut = $urandom_range(3) == 0 ? PRE_ET_W'($urandom) : PRE_ET_W'($urandom_range(8));
    channel.mask = $urandom_range(99) < mask_percent;
    return channel;
  endfunction

  function automatic pre_block_t random_block();
    pre_block_t block;
    block = pre_block_t'($bits(pre_block_t)'({$urandom, $urandom}));
    if ($urandom_range(1)) begin
      block.timing_min_et = PRE_ET_W'($urandom_range(8));
    end
    if ($urandom_range(1)) begin
      block.timing_limit = PRE_TIMING_LIMIT_W'($urandom_range(256));
    end
    return block;
  endfunction

  // Draw the next sample of a channel in a mode
  function automatic int next_sample(string mode, int channel, int sat_high);
    case (mode)
      "pulse": begin
        real value = 50.0 + normal();
        if ($urandom_range(99) < 8) begin
          pulse_t pulse;
          pulse.start = crossing + 2;
          pulse.phase = real'($urandom_range(100)) / 100.0 - 0.5;
          pulse.amplitude = $urandom_range(3) == 0 ? real'($urandom_range(9730, 600))
                          : real'($urandom_range(1200));
          if ($urandom_range(3) == 0) begin
            pulse.phase = 0.0;
          end
          pulses[channel].push_back(pulse);
        end
        while (pulses[channel].size() != 0 && crossing - pulses[channel][0].start > 6) begin
          void'(pulses[channel].pop_front());
        end
        for (int index = 0; index < pulses[channel].size(); index++) begin
          value += pulses[channel][index].amplitude
                 * shape(real'(crossing - pulses[channel][index].start) - pulses[channel][index].phase);
        end
        return clamp(longint'($floor(value + 0.5)), 0, SATURATED);
      end
      "plateau": begin
        if ($urandom_range(3) == 0) begin
          level[channel] = $urandom_range(3) == 0 ? $urandom_range(SATURATED)
                         : clamp(level[channel] + $urandom_range(60) - 20, 0, SATURATED - 1);
        end
        return level[channel];
      end
      "saturation": begin
        case ($urandom_range(9))
          0, 1, 2: return SATURATED;
          3: return clamp(sat_high - 1, 0, SATURATED);
          4: return clamp(sat_high, 0, SATURATED);
          5: return clamp(sat_high + 1, 0, SATURATED);
          6: return SATURATED - 1;
          default: return $urandom_range(SATURATED);
        endcase
      end
      default: begin
        case ($urandom_range(15))
          0: return SATURATED;
          1: return 0;
          2: return SATURATED - 1;
          3, 4, 5: return level[channel];
          default: begin
            level[channel] = $urandom_range(SATURATED);
            return level[channel];
          end
        endcase
      end
    endcase
  endfunction

  // Move the noise cut, the timing limits and SAT_HIGH onto a decision's edges
  task automatic aim_at_edges(int channel, window_t window, bit aim_block);
    decision_t decision;
    decision = decide(window, settings.channel[channel], settings.block);
    if (decision.saturated && aim_block) begin
      int edge_sample = window.sample[$urandom_range(1) ? 2 : 1];
      if (edge_sample != SATURATED) begin
        settings.block.sat_high = ADC_SAMPLE_W'(clamp(edge_sample + $urandom_range(2) - 1, 0, 1023));
      end
    end
    // Give an amplitude equal to the outer difference, so that a limit of 256 is the edge
    if (!decision.saturated && decision.peak && aim_block && decision.difference > 0
        && $urandom_range(1)) begin
      longint pedestal = decision.filter[1] - decision.difference;
      if (pedestal >= -(longint'(1) << (PRE_PEDESTAL_W - 1))
          && pedestal < (longint'(1) << (PRE_PEDESTAL_W - 1))) begin
        settings.channel[channel].pedestal = PRE_PEDESTAL_W'(pedestal);
        decision = decide(window, settings.channel[channel], settings.block);
      end
    end
    if (!decision.saturated && decision.peak) begin
      settings.channel[channel].noise_cut =
          PRE_ET_W'(clamp(decision.rounded + $urandom_range(2) - 1, 0, 255));
      if (aim_block) begin
        settings.block.timing_min_et =
            PRE_ET_W'(clamp(decision.rounded + $urandom_range(2) - 1, 0, 255));
        if (decision.amplitude > 0) begin
          settings.block.timing_limit = PRE_TIMING_LIMIT_W'(clamp(
              decision.difference * 256 / decision.amplitude + $urandom_range(2) - 1, 0, 4095));
        end
      end
    end
  endtask

  // Count what a decision exercised
  function automatic void tally(decision_t decision, pre_channel_t channel, pre_block_t block,
                                window_t window);
    if (decision.bad) tally_bad++;
    if (channel.mask) begin
      tally_masked++;
      return;
    end
    if (decision.saturated) begin
      if (decision.sat) tally_sat++;
      else tally_sat_zero++;
      if (window.sample[2] == int'(block.sat_high) || window.sample[1] == int'(block.sat_high)) begin
        tally_sat_high_edge++;
      end
      return;
    end
    if (!decision.peak) return;
    tally_peak++;
    if (decision.filter[1] == decision.filter[2]) tally_plateau++;
    if (decision.rounded == longint'(channel.noise_cut)) tally_cut_edge++;
    if (decision.rounded < longint'(channel.noise_cut)) tally_cut_below++;
    if (decision.et != 0) tally_et++;
    if (decision.rounded > 255 && decision.et == 255) tally_clipped++;
    if (decision.timing) tally_timing++;
    if (decision.et != 0 && decision.difference * 256 == longint'(block.timing_limit) * decision.amplitude) begin
      tally_limit_edge++;
    end
    if (decision.et != 0 && decision.et == int'(block.timing_min_et)) tally_min_edge++;
  endfunction

  task automatic idle_beat();
    beats.valid = 1'b0;
    beats.beat = '0;
    beats.samples = '0;
    beats.error = 1'b0;
    beats.in_order = 1'b0;
    beats.first = 1'b0;
    beats.send = 1'b0;
    beats.bcid = '0;
    beats.decision_bcid = '0;
  endtask

  // Drive one expected frame and queue the decisions of its eight beats
  task automatic drive_frame(string mode, int gap, int error_percent);
    for (int beat = 0; beat < PRE_BEATS; beat++) begin
      bit error;
      int samples[PRE_LANES];
      window_t windows[PRE_LANES];
      @(negedge clk);
      idle_beat();
      error = $urandom_range(99) < error_percent;

      // Change the block settings between beats of edge runs
      if (mode == "edges" && $urandom_range(1)) begin
        settings.block = random_block();
      end
      beats.valid = 1'b1;
      beats.beat = PRE_BEAT_W'(beat);
      beats.error = error;
      beats.in_order = 1'b1;
      beats.bcid = BCID_W'(crossing);
      beats.decision_bcid = BCID_W'(crossing - 3);
      // Draw the samples, then aim the settings, then decide with the settings of the beat
      for (int lane = 0; lane < PRE_LANES; lane++) begin
        int channel = PRE_LANES * beat + lane;
        samples[lane] = next_sample(mode, channel, int'(settings.block.sat_high));
        windows[lane] = window_of(channel, samples[lane], error);
        beats.samples[lane] = ADC_SAMPLE_W'(samples[lane]);
      end
      if (mode == "edges") begin
        for (int lane = 0; lane < PRE_LANES; lane++) begin
          aim_at_edges(PRE_LANES * beat + lane, windows[lane], lane == int'(crossing % PRE_LANES));
        end
      end
      for (int lane = 0; lane < PRE_LANES; lane++) begin
        int channel = PRE_LANES * beat + lane;
        decision_t decision;
        expect_t result;
        decision = decide(windows[lane], settings.channel[channel], settings.block);
        tally(decision, settings.channel[channel], settings.block, windows[lane]);
        result.due = cycle + PRE_LANE_DEPTH;
        result.channel = channel;
        result.et = decision.et;
        result.timing = decision.timing;
        result.bad = decision.bad;
        result.sat = decision.sat;
        expected[lane].push_back(result);
        for (int index = 0; index < PRE_HISTORY - 1; index++) begin
          history_sample[channel][index] = history_sample[channel][index+1];
          history_error[channel][index] = history_error[channel][index+1];
        end
        history_sample[channel][PRE_HISTORY-1] = samples[lane];
        history_error[channel][PRE_HISTORY-1] = error;
      end
    end
    for (int step = PRE_BEATS; step < gap; step++) begin
      @(negedge clk);
      idle_beat();
    end
    crossing++;
  endtask

  // Compare every lane's results with the model in the cycle they are due
  always @(negedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < PRE_LANES; lane++) begin
        bit due;
        due = expected[lane].size() != 0 && expected[lane][0].due == cycle;
        if (results.valid[lane] !== due) begin
          $error("cycle %0d: lane %0d valid %b, expected %b", cycle, lane, results.valid[lane], due);
          errors++;
        end
        if (due) begin
          automatic expect_t result = expected[lane].pop_front();
          if (results.et[lane] !== PRE_ET_W'(result.et) || results.timing[lane] !== result.timing
              || results.bad[lane] !== result.bad || results.sat[lane] !== result.sat) begin
            $error("cycle %0d: channel %0d gives ET %0d timing %b bad %b sat %b, expected %0d %b %b %b",
                   cycle, result.channel, results.et[lane], results.timing[lane], results.bad[lane],
                   results.sat[lane], result.et, result.timing, result.bad, result.sat);
            errors++;
          end
          checked++;
        end
      end
    end
  end

  // Load the settings of a mode
  task automatic load_settings(string mode);
    for (int channel = 0; channel < PRE_CHANNELS; channel++) begin
      case (mode)
        "pulse": settings.channel[channel] = standard_channel();
        "plateau", "saturation", "edges": begin
          pre_channel_t standard = standard_channel();
          settings.channel[channel] = random_channel(5);
          if (mode == "edges" || $urandom_range(1)) begin
            settings.channel[channel].coef = standard.coef;
            settings.channel[channel].pedestal = PRE_PEDESTAL_W'(50 * 72 - 200 + $urandom_range(400));
          end
        end
        default: settings.channel[channel] = random_channel(10);
      endcase
    end
    settings.block = mode == "pulse" ? standard_block() : random_block();
    if (mode == "saturation") begin
      settings.block.sat_high = ADC_SAMPLE_W'($urandom_range(1022, 1));
    end
    if (mode == "pulse" && $urandom_range(1)) begin
      settings.block.timing_limit = PRE_TIMING_LIMIT_W'($urandom_range(256));
    end
  endtask

  task automatic reset_all(int cycles);
    rst_n = 1'b0;
    idle_beat();
    for (int lane = 0; lane < PRE_LANES; lane++) begin
      expected[lane].delete();
    end
    for (int channel = 0; channel < PRE_CHANNELS; channel++) begin
      for (int index = 0; index < PRE_HISTORY; index++) begin
        history_sample[channel][index] = 0;
        history_error[channel][index] = 1'b0;
      end
    end
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_frames(string mode, int count, int error_percent);
    for (int frame = 0; frame < count; frame++) begin
      int gap;
      gap = $urandom_range(3) == 0 ? $urandom_range(20, 11) : 10;
      if (mode == "random" && $urandom_range(9) == 0) begin
        load_settings(mode);
      end
      drive_frame(mode, gap, error_percent);
      if (frame % 100 == 99) begin
        $display("[%0d] %s: %0d frames driven, %0d decisions checked", cycle, mode, frame + 1,
                 checked);
      end
    end
  endtask

  // Reset at random points, inside frames too
  task automatic run_resets(int count);
    for (int round = 0; round < count; round++) begin
      run_frames("random", $urandom_range(12, 2), 3);
      fork
        drive_frame("random", 10, 3);
        repeat ($urandom_range(PRE_BEATS + PRE_LANE_DEPTH, 1)) @(negedge clk);
      join_any
      disable fork;
      reset_all($urandom_range(3, 1));
      if (round % 10 == 9) begin
        $display("[%0d] reset %0d of %0d done, %0d decisions checked", cycle, round + 1, count,
                 checked);
      end
    end
    run_frames("random", 10, 3);
  endtask

  // Require the kinds of decision that a mode is for
  task automatic require(string what, int count);
    if (count == 0) begin
      $error("no decision of the kind '%s' was driven", what);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("frames=%d", frames)) begin
      frames = 200;
    end
    $display("preprocessor lane test %s, %0d frames", test_name, frames);
    for (int channel = 0; channel < PRE_CHANNELS; channel++) begin
      level[channel] = 50;
    end
    reset_all(4);
    load_settings(test_name == "reset" ? "random" : test_name);

    case (test_name)
      "random": run_frames("random", frames, 3);
      "pulse", "plateau", "saturation", "edges": run_frames(test_name, frames, 1);
      "reset": run_resets(frames);
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    @(negedge clk);
    idle_beat();
    repeat (PRE_LANE_DEPTH + 5) @(negedge clk);
    for (int lane = 0; lane < PRE_LANES; lane++) begin
      if (expected[lane].size() != 0) begin
        $error("lane %0d: %0d results never came out", lane, expected[lane].size());
        errors++;
      end
    end
    $display("peaks %0d, nonzero ET %0d, clipped %0d, at the noise cut %0d, below it %0d",
             tally_peak, tally_et, tally_clipped, tally_cut_edge, tally_cut_below);
    $display("timing set %0d, at TIMING_LIMIT %0d, at TIMING_MIN_ET %0d, plateau peaks %0d",
             tally_timing, tally_limit_edge, tally_min_edge, tally_plateau);
    $display("saturated 255 %0d, saturated 0 %0d, at SAT_HIGH %0d, masked %0d, bad %0d", tally_sat,
             tally_sat_zero, tally_sat_high_edge, tally_masked, tally_bad);
    require("checked", checked);
    case (test_name)
      "pulse": begin
        require("peak", tally_peak);
        require("nonzero ET", tally_et);
        require("timing set", tally_timing);
        require("saturated 255", tally_sat);
      end
      "plateau": require("plateau peak", tally_plateau);
      "saturation": begin
        require("saturated 255", tally_sat);
        require("saturated 0", tally_sat_zero);
        require("at SAT_HIGH", tally_sat_high_edge);
      end
      "edges": begin
        require("at the noise cut", tally_cut_edge);
        require("below the noise cut", tally_cut_below);
        require("at TIMING_LIMIT", tally_limit_edge);
        require("at TIMING_MIN_ET", tally_min_edge);
        require("at SAT_HIGH", tally_sat_high_edge);
        require("timing set", tally_timing);
      end
      "random": begin
        require("masked", tally_masked);
        require("bad", tally_bad);
        require("clipped", tally_clipped);
      end
      default: ;
    endcase
    $display("%0d decisions checked, %0d errors", checked, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
