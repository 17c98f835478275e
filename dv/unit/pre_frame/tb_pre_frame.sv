// Preprocessor input and frame testbench

module tb_pre_frame;
  import ery_pkg::*;
  import ery_pre_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RING = 32;
  localparam int HEADER_OFFSET = PRE_BEATS - 1 + PRE_HEADER_DELAY;

  typedef struct {
    longint            e;
    int                bcid;
    int                decision_bcid;
    bit                send;
    bit                first;
    int                generation;
    bit                taken;
    bit                lane_bad;
    logic [ADC_W-1:0]  samples[PRE_BEATS];
    bit                error[PRE_BEATS];
  } frame_t;

  typedef struct {
    logic [LINK_ID_W-1:0] core_id;
    logic [LINK_ID_W-1:0] halo_id;
    bit                   halo_enable;
  } link_set_t;

  typedef struct {
    logic [PRE_CHANNELS-1:0] rate;
    int                      sat_pulses;
    bit                      error_frame;
  } count_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  string test_name;
  int crossings;
  int orbit;
  int error_percent;
  int fault_percent;
  int resync_percent;
  int reset_percent;
  int orbit_percent;
  int errors = 0;

  // Ports
  logic bx_strobe = 1'b0;
  logic bc0 = 1'b0;
  logic adc_valid = 1'b0;
  logic adc_sof = 1'b0;
  logic [ADC_W-1:0] adc_data = '0;
  logic adc_error = 1'b0;
  logic core_valid;
  logic core_start;
  logic [LINK_W-1:0] core_data;
  logic halo_valid;
  logic halo_start;
  logic [LINK_W-1:0] halo_data;

  ery_pre_ctrl_if ctrl ();
  ery_pre_set_if settings ();
  ery_pre_beat_if beats ();
  ery_pre_result_if results ();
  ery_pre_count_if counts ();

  ery_pre_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .bc0(bc0),
      .adc_valid(adc_valid),
      .adc_sof(adc_sof),
      .adc_data(adc_data),
      .adc_error(adc_error),
      .ctrl(ctrl.unit),
      .beats(beats.source)
  );

  ery_pre_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .settings(settings.unit),
      .beats(beats.sink),
      .results(results.frame),
      .counts(counts.source),
      .core_valid(core_valid),
      .core_start(core_start),
      .core_data(core_data),
      .halo_valid(halo_valid),
      .halo_start(halo_start),
      .halo_data(halo_data)
  );

  always #1 clk = !clk;

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  // Register side: orbit, delay, resync, switch and active settings
  logic [BCID_W-1:0] orbit_length = BCID_W'(ORBIT_LENGTH_RESET);
  logic [ADC_DELAY_W-1:0] adc_delay = '0;
  logic resync = 1'b0;
  logic set_armed = 1'b0;
  logic set_in_flight = 1'b0;
  link_set_t shadow = '{default: '0};
  link_set_t active = '{default: '0};
  logic configured = 1'b0;

  assign ctrl.orbit_length = orbit_length;
  assign ctrl.adc_delay = adc_delay;
  assign ctrl.resync = resync;
  assign ctrl.set_armed = set_armed;
  assign settings.block = '{
          sat_high: '0,
          timing_limit: '0,
          timing_min_et: '0,
          core_link_id: active.core_id,
          halo_link_id: active.halo_id,
          halo_enable: active.halo_enable
      };
  assign settings.configured = configured;
  for (genvar c = 0; c < PRE_CHANNELS; c++) begin : g_channel
    assign settings.channel[c] = PRE_CHANNEL_RESET;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      set_armed <= 1'b0;
      set_in_flight <= 1'b0;
      active <= '{default: '0};
      configured <= 1'b0;
    end else begin
      if (ctrl.set_started) begin
        set_armed <= 1'b0;
        set_in_flight <= 1'b1;
      end
      if (ctrl.set_load) begin
        set_in_flight <= 1'b0;
        active <= shadow;
        configured <= 1'b1;
      end
    end
  end

  // Stand-in lanes: fixed functions of each beat's samples, PRE_LANE_DEPTH cycles later
  logic ring_valid[RING];
  logic [ADC_W-1:0] ring_samples[RING];
  logic ring_error[RING];

  initial begin
    for (int i = 0; i < RING; i++) begin
      ring_valid[i] = 1'b0;
    end
  end

  always @(posedge clk) begin
    ring_valid[(cycle+PRE_LANE_DEPTH)%RING] <= beats.valid;
    ring_samples[(cycle+PRE_LANE_DEPTH)%RING] <= beats.samples;
    ring_error[(cycle+PRE_LANE_DEPTH)%RING] <= beats.error;
  end

  always_comb begin
    for (int lane = 0; lane < PRE_LANES; lane++) begin
      logic [ADC_SAMPLE_W-1:0] sample;
      sample = ring_samples[cycle%RING][ADC_SAMPLE_W*lane+:ADC_SAMPLE_W];
      results.valid[lane] = ring_valid[cycle%RING];
      results.et[lane] = ring_valid[cycle%RING] ? fake_et(sample) : '0;
      results.timing[lane] = ring_valid[cycle%RING] && sample[8];
      results.sat[lane] = ring_valid[cycle%RING] && sample[9];
      results.bad[lane] = ring_valid[cycle%RING] && ring_error[cycle%RING];
    end
  end

  function automatic logic [PRE_ET_W-1:0] fake_et(input logic [ADC_SAMPLE_W-1:0] sample);
    return sample[7:0] ^ {sample[9:8], 6'b0};
  endfunction

  // CRC-16-CCITT, one bit at a time, header first
  function automatic logic [15:0] crc_frame(input logic [LINK_W-1:0] words[FRAME_WORDS-1]);
    logic [15:0] crc;
    logic feedback;
    crc = 16'hFFFF;
    for (int w = 0; w < FRAME_WORDS - 1; w++) begin
      for (int b = 63; b >= 0; b--) begin
        feedback = crc[15] ^ words[w][b];
        crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
      end
    end
    return crc;
  endfunction

  // Model of the crossing timing and the expected frames
  bit m_locked = 0;
  bit m_id_locked = 0;
  longint m_last_start = 0;
  int m_id = 0;
  int m_delay = 0;
  bit m_any_expected = 0;
  longint m_last_e = 0;
  bit m_first_due = 0;
  int m_history[$];
  int m_generation = 0;
  bit m_boundary_open = 0;
  int m_starts_after = 0;
  link_set_t m_sets[$];
  frame_t m_frames[$];
  int m_armed = 0;
  int m_orbit_before = ORBIT_LENGTH_RESET;
  int m_next_generation_first = 0;

  // Expected events by cycle
  logic [LINK_W-1:0] exp_core[longint];
  logic [LINK_W-1:0] exp_halo[longint];
  bit exp_core_start[longint];
  bit exp_halo_start[longint];
  count_t exp_count[longint];
  bit exp_missing[longint];
  bit exp_beat_error[longint];
  bit exp_set_started[longint];
  bit exp_set_load[longint];

  int frames_expected = 0;
  int frames_sent = 0;
  int halo_frames = 0;
  int frames_taken = 0;
  int skipped_crossings = 0;
  int switches = 0;
  int good_frames = 0;

  function automatic void clear_after(input longint now);
    longint keys[$];
    keys.delete();
    foreach (exp_core[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_core.delete(keys[i]);
    keys.delete();
    foreach (exp_halo[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_halo.delete(keys[i]);
    keys.delete();
    foreach (exp_core_start[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_core_start.delete(keys[i]);
    keys.delete();
    foreach (exp_halo_start[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_halo_start.delete(keys[i]);
    keys.delete();
    foreach (exp_count[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_count.delete(keys[i]);
    keys.delete();
    foreach (exp_missing[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_missing.delete(keys[i]);
    keys.delete();
    foreach (exp_beat_error[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_beat_error.delete(keys[i]);
    keys.delete();
    foreach (exp_set_load[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_set_load.delete(keys[i]);
  endfunction

  // Finish a frame after its beat 7: taken window, decisions, link words and events
  function automatic void finish_frame(input frame_t f);
    logic [LINK_W-1:0] words[FRAME_WORDS-1];
    logic [LINK_W-1:0] header;
    logic [PRE_ET_W-1:0] et[PRE_CHANNELS];
    bit timing[PRE_CHANNELS];
    bit window_good;
    bit error_flag;
    count_t count;
    link_set_t set;
    longint h;
    int taken_count;

    if (f.first) begin
      m_history.delete();
    end
    m_history.push_back(f.taken);
    if (m_history.size() > PRE_WINDOW) begin
      void'(m_history.pop_front());
    end
    taken_count = 0;
    foreach (m_history[i]) taken_count += m_history[i];
    window_good = m_history.size() == PRE_WINDOW && taken_count == PRE_WINDOW;
    if (window_good) good_frames++;

    count.rate = '0;
    count.sat_pulses = 0;
    for (int c = 0; c < PRE_CHANNELS; c++) begin
      logic [ADC_SAMPLE_W-1:0] sample;
      bit bad;
      sample = f.samples[c/PRE_LANES][ADC_SAMPLE_W*(c%PRE_LANES)+:ADC_SAMPLE_W];
      bad = !window_good || f.error[c/PRE_LANES];
      et[c] = bad ? '0 : fake_et(sample);
      timing[c] = !bad && sample[8];
      count.rate[c] = et[c] != 0;
      count.sat_pulses += !bad && sample[9];
    end
    set = m_sets[f.generation];
    error_flag = !window_good || f.lane_bad || f.generation == 0;
    count.error_frame = f.send && error_flag;

    header = '0;
    header[11:0] = 12'(f.decision_bcid);
    header[24] = error_flag;
    for (int r = 0; r < PRE_CHANNELS / 2; r++) begin
      header[32+r] = timing[2*r] || timing[2*r+1];
    end
    words[0] = header;
    for (int k = 1; k <= PAYLOAD_WORDS; k++) begin
      words[k] = '0;
      for (int j = 0; j < 4; j++) begin
        int row;
        row = 4 * (k - 1) + j;
        words[k][16*j+:8] = et[2*row];
        words[k][16*j+8+:8] = et[2*row+1];
      end
    end

    h = f.e + HEADER_OFFSET;
    exp_count[h] = count;
    if (!f.taken) begin
      exp_missing[f.e+9] = 1;
    end else begin
      frames_taken++;
    end
    if (f.send) begin
      frames_sent++;
      words[0][20:16] = set.core_id;
      for (int k = 0; k < FRAME_WORDS - 1; k++) exp_core[h+k] = words[k];
      exp_core[h+FRAME_WORDS-1] = 64'(crc_frame(words));
      exp_core_start[h] = 1;
      if (set.halo_enable) begin
        halo_frames++;
        words[0][20:16] = set.halo_id;
        for (int k = 0; k < FRAME_WORDS - 1; k++) exp_halo[h+k] = words[k];
        exp_halo[h+FRAME_WORDS-1] = 64'(crc_frame(words));
        exp_halo_start[h] = 1;
      end
    end
  endfunction

  // Step the model over the port values of this cycle
  task automatic model_step();
    bit start;
    bit new_lock;
    frame_t f;
    longint e;
    bit expected;

    start = 0;
    new_lock = 0;
    if (resync) begin
      m_locked = 0;
      m_id_locked = 0;
    end else if (!m_locked) begin
      if (bx_strobe) begin
        start = 1;
        new_lock = 1;
        m_locked = 1;
        m_delay = int'(adc_delay);
        m_id = 0;
        if (bc0) m_id_locked = 1;
      end
    end else if (cycle == m_last_start + XING_CYCLES) begin
      start = 1;
      if (bx_strobe && bc0 && !m_id_locked) begin
        m_id = 0;
        m_id_locked = 1;
      end else begin
        m_id = m_id >= m_orbit_before - 1 ? 0 : m_id + 1;
      end
    end

    if (start) begin
      m_last_start = cycle;
      if (new_lock) m_first_due = 1;

      // Switch boundary and the count of starts after it
      if (m_boundary_open) begin
        m_starts_after++;
      end
      if (m_armed != 0 && set_armed && m_id == 0 && m_id_locked) begin
        exp_set_started[cycle] = 1;
        m_boundary_open = 1;
        m_starts_after = 0;
        m_armed = 0;
      end

      e = cycle + m_delay;
      expected = !m_any_expected || e >= m_last_e + XING_CYCLES;
      if (!expected) begin
        skipped_crossings++;
      end else begin
        m_any_expected = 1;
        m_last_e = e;
        frames_expected++;
        if (m_boundary_open && m_starts_after >= 3) begin
          m_boundary_open = 0;
          m_generation++;
          exp_set_load[e+1] = 1;
          switches++;
        end
        f.e = e;
        f.bcid = m_id;
        f.decision_bcid = m_id >= 3 ? m_id - 3 : m_id + int'(orbit_length) - 3;
        f.send = m_id_locked;
        f.first = m_first_due;
        f.generation = m_generation;
        f.taken = 1;
        f.lane_bad = 0;
        m_first_due = 0;
        m_frames.push_back(f);
      end
    end

    // Take the beats of the frames under way
    for (int i = 0; i < m_frames.size(); i++) begin
      longint b;
      b = cycle - m_frames[i].e;
      if (b >= 0 && b < PRE_BEATS) begin
        m_frames[i].samples[b] = adc_valid ? adc_data : '0;
        m_frames[i].error[b] = adc_valid && adc_error;
        if (adc_valid && adc_error) begin
          m_frames[i].lane_bad = 1;
          exp_beat_error[cycle+2] = 1;
        end
        if (!(adc_valid && (b == 0 ? adc_sof : !adc_sof))) begin
          m_frames[i].taken = 0;
        end
      end
    end
    while (m_frames.size() != 0 && cycle >= m_frames[0].e + PRE_BEATS - 1) begin
      finish_frame(m_frames.pop_front());
    end
  endtask

  // Compare every output of this cycle with the model
  task automatic compare();
    logic [LINK_W-1:0] want_core;
    logic [LINK_W-1:0] want_halo;
    count_t want_count;
    bit want_header;

    want_core = '0;
    want_halo = '0;
    if (exp_core.exists(cycle)) want_core = exp_core[cycle];
    if (exp_halo.exists(cycle)) want_halo = exp_halo[cycle];
    if (core_valid !== exp_core.exists(cycle) || core_data !== want_core
        || core_start !== exp_core_start.exists(cycle)) begin
      $error("cycle %0d: core valid %b start %b data %h, expected %b %b %h", cycle, core_valid,
             core_start, core_data, exp_core.exists(cycle), exp_core_start.exists(cycle),
             want_core);
      errors++;
    end
    if (halo_valid !== exp_halo.exists(cycle) || halo_data !== want_halo
        || halo_start !== exp_halo_start.exists(cycle)) begin
      $error("cycle %0d: halo valid %b start %b data %h, expected %b %b %h", cycle, halo_valid,
             halo_start, halo_data, exp_halo.exists(cycle), exp_halo_start.exists(cycle),
             want_halo);
      errors++;
    end
    want_header = exp_count.exists(cycle);
    want_count = '{rate: '0, sat_pulses: 0, error_frame: 0};
    if (want_header) want_count = exp_count[cycle];
    if (counts.header !== want_header || counts.rate !== want_count.rate
        || int'(counts.sat_pulses) != want_count.sat_pulses
        || counts.error_frame !== want_count.error_frame) begin
      $error("cycle %0d: counts header %b rate %h sat %0d error %b, expected %b %h %0d %b", cycle,
             counts.header, counts.rate, counts.sat_pulses, counts.error_frame, want_header,
             want_count.rate, want_count.sat_pulses, want_count.error_frame);
      errors++;
    end
    if (ctrl.missing !== exp_missing.exists(cycle)) begin
      $error("cycle %0d: missing %b, expected %b", cycle, ctrl.missing, exp_missing.exists(cycle));
      errors++;
    end
    if (ctrl.beat_error !== exp_beat_error.exists(cycle)) begin
      $error("cycle %0d: beat_error %b, expected %b", cycle, ctrl.beat_error,
             exp_beat_error.exists(cycle));
      errors++;
    end
    if (ctrl.set_started !== exp_set_started.exists(cycle)) begin
      $error("cycle %0d: set_started %b, expected %b", cycle, ctrl.set_started,
             exp_set_started.exists(cycle));
      errors++;
    end
    if (ctrl.set_load !== exp_set_load.exists(cycle)) begin
      $error("cycle %0d: set_load %b, expected %b", cycle, ctrl.set_load,
             exp_set_load.exists(cycle));
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      m_locked = 0;
      m_id_locked = 0;
      m_any_expected = 0;
      m_first_due = 0;
      m_history.delete();
      m_frames.delete();
      m_generation = 0;
      m_boundary_open = 0;
      m_armed = 0;
      m_sets.delete();
      m_sets.push_back('{default: '0});
      clear_after(cycle);
    end else begin
      model_step();
      if (cycle > 2) compare();
    end
    m_orbit_before = rst_n ? int'(orbit_length) : ORBIT_LENGTH_RESET;
    cycle <= cycle + 1;
  end

  // Source of strobes, bc0 and ADC frames, with its own phase and delay
  longint src_next_start = -1;
  int src_id = 0;
  logic [ADC_W-1:0] src_data[longint];
  bit src_sof[longint];
  longint resync_at = -1;
  longint reset_until = -1;

  function automatic logic [ADC_W-1:0] random_data();
    logic [ADC_W-1:0] data;
    for (int w = 0; w < ADC_W; w += 32) data[w+:32] = $urandom;
    // Keep most samples in a small range, with some saturated
    for (int l = 0; l < PRE_LANES; l++) begin
      if ($urandom_range(3, 0) != 0) data[ADC_SAMPLE_W*l+:ADC_SAMPLE_W] &= 10'h0FF;
    end
    return data;
  endfunction

  task automatic drive_cycle();
    longint c;
    c = cycle;
    bx_strobe <= 1'b0;
    bc0 <= 1'b0;
    resync <= 1'b0;
    if (c == src_next_start) begin
      bx_strobe <= 1'b1;
      bc0 <= src_id == 0;
      for (int b = 0; b < PRE_BEATS; b++) begin
        src_data[c+longint'(adc_delay)+b] = random_data();
        src_sof[c+longint'(adc_delay)+b] = b == 0;
      end
      src_id = src_id >= orbit - 1 ? 0 : src_id + 1;
      src_next_start = c + XING_CYCLES;
    end
    if (src_data.exists(c)) begin
      adc_valid <= $urandom_range(99, 0) >= fault_percent;
      adc_sof <= $urandom_range(99, 0) < fault_percent ? !src_sof[c] : src_sof[c];
      adc_data <= src_data[c];
      adc_error <= $urandom_range(99, 0) < error_percent;
      src_data.delete(c);
      src_sof.delete(c);
    end else begin
      adc_valid <= $urandom_range(99, 0) < 10;
      adc_sof <= $urandom_range(1, 0);
      adc_data <= random_data();
      adc_error <= $urandom_range(99, 0) < 10;
    end
    if (c == resync_at) begin
      resync <= 1'b1;
      adc_delay <= ADC_DELAY_W'($urandom_range(ADC_DELAY_MAX, 0));
      src_next_start = c + 1 + $urandom_range(12, 0);
      src_id = $urandom_range(orbit - 1, 0);
      resync_at = -1;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 2000;
    if (!$value$plusargs("orbit=%d", orbit)) orbit = 20;
    if (!$value$plusargs("error_percent=%d", error_percent)) error_percent = 1;
    if (!$value$plusargs("fault_percent=%d", fault_percent)) fault_percent = 1;
    if (!$value$plusargs("resync_percent=%d", resync_percent)) resync_percent = 0;
    if (!$value$plusargs("reset_percent=%d", reset_percent)) reset_percent = 0;
    if (!$value$plusargs("orbit_percent=%d", orbit_percent)) orbit_percent = 0;
    $display("tb_pre_frame: test %s, %0d crossings, orbit %0d", test_name, crossings, orbit);

    orbit_length = BCID_W'(orbit);
    adc_delay = ADC_DELAY_W'($urandom_range(ADC_DELAY_MAX, 0));
    src_next_start = 6 + $urandom_range(9, 0);
    src_id = $urandom_range(orbit - 1, 0);
    m_sets.push_back('{default: '0});

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int x = 0; x < crossings * XING_CYCLES; x++) begin
      @(negedge clk);
      drive_cycle();

      // Arm a switch with new link settings when none is under way
      if (!set_armed && !set_in_flight && m_armed == 0 && !m_boundary_open && rst_n
          && $urandom_range(199, 0) == 0) begin
        shadow.core_id = LINK_ID_W'($urandom);
        shadow.halo_id = LINK_ID_W'($urandom);
        shadow.halo_enable = $urandom_range(3, 0) != 0;
        m_sets.push_back(shadow);
        set_armed <= 1'b1;
        m_armed = 1;
      end

      // Write the orbit length under traffic now and then
      if ($urandom_range(9999, 0) < orbit_percent) begin
        orbit_length <= BCID_W'($urandom_range(orbit + 4, ORBIT_LENGTH_MIN));
      end

      // Resync or reset now and then
      if (resync_at < 0 && $urandom_range(9999, 0) < resync_percent * 10) begin
        resync_at = cycle + 1;
      end
      if (rst_n && $urandom_range(9999, 0) < reset_percent) begin
        rst_n <= 1'b0;
        reset_until = cycle + 1 + $urandom_range(3, 0);
        shadow = '{default: '0};
      end else if (!rst_n && cycle >= reset_until) begin
        rst_n <= 1'b1;
      end
    end
    repeat (40) @(negedge clk);

    $display("tb_pre_frame: %0d frames expected, %0d taken, %0d sent, %0d on the halo link",
             frames_expected, frames_taken, frames_sent, halo_frames);
    $display("tb_pre_frame: %0d crossings expected no frame, %0d switches, %0d good windows",
             skipped_crossings, switches, good_frames);
    if (frames_sent == 0 || good_frames == 0) begin
      $error("no frame sent or no good window");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
