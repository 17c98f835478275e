// Link frame proof of the preprocessor's input and frame units

module fv_pre_frames
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic                   clk,
    input logic                   bx_strobe,
    input logic                   bc0,
    input logic                   resync,
    input logic                   set_armed,
    input logic [     BCID_W-1:0] orbit_length,
    input logic [ADC_DELAY_W-1:0] adc_delay,
    input logic                   adc_valid,
    input logic                   adc_sof,
    input logic [      ADC_W-1:0] adc_data,
    input logic                   adc_error,

    // Lane results and settings, left free
    input logic       [PRE_LANES-1:0]               result_valid,
    input logic       [PRE_LANES-1:0][PRE_ET_W-1:0] result_et,
    input logic       [PRE_LANES-1:0]               result_timing,
    input logic       [PRE_LANES-1:0]               result_bad,
    input logic       [PRE_LANES-1:0]               result_sat,
    input pre_block_t                               block,
    input logic                                     configured
);

  localparam int HEADER_AFTER_START = PRE_BEATS - 1 + PRE_HEADER_DELAY;
  localparam int AHEAD = ADC_DELAY_MAX + HEADER_AFTER_START;
  localparam int TIME_W = 8;

  logic rst_n = 1'b0;

  ery_pre_ctrl_if ctrl ();
  ery_pre_set_if settings ();
  ery_pre_beat_if beats ();
  ery_pre_result_if results ();
  ery_pre_count_if counts ();

  logic core_valid;
  logic core_start;
  logic [LINK_W-1:0] core_data;
  logic halo_valid;
  logic halo_start;
  logic [LINK_W-1:0] halo_data;

  assign ctrl.orbit_length = orbit_length;
  assign ctrl.adc_delay = adc_delay;
  assign ctrl.resync = resync;
  assign ctrl.set_armed = set_armed;
  assign settings.block = block;
  assign settings.configured = configured;
  for (genvar c = 0; c < PRE_CHANNELS; c++) begin : g_channel
    assign settings.channel[c] = PRE_CHANNEL_RESET;
  end
  for (genvar lane = 0; lane < PRE_LANES; lane++) begin : g_lane
    assign results.valid[lane] = result_valid[lane];
    assign results.et[lane] = result_et[lane];
    assign results.timing[lane] = result_timing[lane];
    assign results.bad[lane] = result_bad[lane];
    assign results.sat[lane] = result_sat[lane];
  end

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (rst_n) begin
      assume (adc_delay <= ADC_DELAY_MAX);
      assume (orbit_length >= ORBIT_LENGTH_MIN);
    end
  end

  ery_pre_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .bc0(bc0),
      .adc_valid(adc_valid),
      .adc_sof(adc_sof),
      .adc_data(adc_data),
      .adc_error(adc_error),
      .ctrl(ctrl),
      .beats(beats)
  );

  ery_pre_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .settings(settings),
      .beats(beats),
      .results(results),
      .counts(counts),
      .core_valid(core_valid),
      .core_start(core_start),
      .core_data(core_data),
      .halo_valid(halo_valid),
      .halo_start(halo_start),
      .halo_data(halo_data)
  );

  // Reference: the crossings of the timer, each expecting a frame whose E is 10 or more cycles
  // after the last expected E, with ADC_DELAY taken at the phase lock
  logic [TIME_W-1:0] now_q;
  logic [ADC_DELAY_W-1:0] delay_before_q;
  logic [BCID_W-1:0] orbit_before_q;
  logic locked_before_q;
  logic [ADC_DELAY_W-1:0] lock_delay_q;
  logic any_q;
  logic [TIME_W-1:0] last_e_q;
  logic [ADC_DELAY_W-1:0] start_delay;
  logic [TIME_W-1:0] start_e;
  logic expected;
  logic [BCID_W-1:0] decision_bcid;

  // Headers due, bit i for i cycles from now, with their crossing IDs
  logic [AHEAD-1:0] due_q;
  logic [AHEAD-1:0] header_due_q;
  logic [BCID_W-1:0] due_bcid_q[AHEAD];
  logic [FRAME_WORDS-1:0] start_history_q;

  assign start_delay = !locked_before_q ? delay_before_q : lock_delay_q;
  assign start_e = now_q - 1'b1 + TIME_W'(start_delay);
  assign expected = u_input.tm_start
      && (!any_q || {1'b0, start_e} >= {1'b0, last_e_q} + (TIME_W + 1)'(XING_CYCLES));
  assign decision_bcid = u_input.tm_bcid >= BCID_W'(PRE_LOOKAHEAD)
      ? u_input.tm_bcid - BCID_W'(PRE_LOOKAHEAD)
      : u_input.tm_bcid + orbit_before_q - BCID_W'(PRE_LOOKAHEAD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
      delay_before_q <= '0;
      orbit_before_q <= BCID_W'(ORBIT_LENGTH_RESET);
      locked_before_q <= 1'b0;
      lock_delay_q <= '0;
      any_q <= 1'b0;
      last_e_q <= '0;
      due_q <= '0;
      header_due_q <= '0;
      start_history_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      delay_before_q <= adc_delay;
      orbit_before_q <= orbit_length;
      locked_before_q <= ctrl.phase_locked;
      if (u_input.tm_start && !locked_before_q) begin
        lock_delay_q <= delay_before_q;
      end
      if (expected) begin
        any_q <= 1'b1;
        last_e_q <= start_e;
      end
      for (int i = 0; i < AHEAD - 1; i++) begin
        due_q[i] <= due_q[i+1];
      end
      due_q[AHEAD-1] <= 1'b0;
      header_due_q <= header_due_q >> 1;
      if (expected && u_input.tm_bcid_locked) begin
        due_q[HEADER_AFTER_START-2+int'(start_delay)] <= 1'b1;
      end
      if (expected) begin
        header_due_q[HEADER_AFTER_START-2+int'(start_delay)] <= 1'b1;
      end
      start_history_q <= {start_history_q[FRAME_WORDS-2:0], core_start};
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < AHEAD - 1; i++) begin
      due_bcid_q[i] <= due_bcid_q[i+1];
    end
    if (expected && u_input.tm_bcid_locked) begin
      due_bcid_q[HEADER_AFTER_START-2+int'(start_delay)] <= decision_bcid;
    end
  end

  // Check that every due header comes in its cycle with its crossing ID, and nothing else,
  // followed by nine more words
  always_comb begin
    if (rst_n) begin
      assert (core_start == due_q[0]);
      if (core_start) begin
        assert (core_data[BCID_W-1:0] == due_bcid_q[0]);
      end
      assert (core_valid == (core_start || start_history_q[FRAME_WORDS-2:0] != '0));
      assert (!halo_start || core_start);
      assert (counts.header == header_due_q[0]);
    end
  end

  // Cover a crossing that expects no frame, and a header
  logic skipped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skipped_q <= 1'b0;
    end else if (u_input.tm_start && !expected && any_q) begin
      skipped_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (skipped_q);
      cover (core_start);
    end
  end

endmodule
