// Preprocessor ADC input and crossing timing

module ery_pre_input
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Crossing timing
    input logic bx_strobe,
    input logic bc0,

    // ADC port
    input logic             adc_valid,
    input logic             adc_sof,
    input logic [ADC_W-1:0] adc_data,
    input logic             adc_error,

    ery_pre_ctrl_if.unit   ctrl,
    ery_pre_beat_if.source beats
);

  localparam int WAIT_W = ADC_DELAY_W + 1;
  localparam int SINCE_W = PHASE_W;
  localparam logic [PRE_BEAT_W-1:0] LAST_BEAT = PRE_BEAT_W'(PRE_BEATS - 1);
  localparam logic [BCID_W-1:0] LOOKAHEAD = BCID_W'(PRE_LOOKAHEAD);
  localparam logic [SINCE_W-1:0] CROSSING_END = SINCE_W'(XING_CYCLES);

  // The wait counter is loaded in S(n) + 1, so it holds E(n) + 10 - now from S(n) + 2 on
  localparam logic [WAIT_W-1:0] WAIT_GAP = WAIT_W'(XING_CYCLES - 1);

  typedef struct packed {
    logic              first;
    logic              send;
    logic              load;
    logic [BCID_W-1:0] bcid;
    logic [BCID_W-1:0] decision_bcid;
  } tag_t;

  // Crossing timer
  logic                   tm_start;
  logic [     BCID_W-1:0] tm_bcid;
  // verilator lint_off UNUSEDSIGNAL
  // The preprocessor carries neither the sequence nor the slot count
  logic [      SEQ_W-1:0] tm_seq;
  logic [     SLOT_W-1:0] tm_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                   tm_bcid_locked;

  // Settings of the cycle before, which is S(n) when tm_start is high
  logic [ADC_DELAY_W-1:0] delay_before_q;
  logic [     BCID_W-1:0] orbit_before_q;
  logic [     BCID_W-1:0] orbit_counted_q;
  logic                   locked_before_q;
  logic [ADC_DELAY_W-1:0] delay_q;
  logic                   new_lock;
  logic [ADC_DELAY_W-1:0] delay;

  // Expected frames
  logic [     WAIT_W-1:0] wait_q;
  logic                   expect_frame;
  logic                   first_due_q;
  tag_t                   push_tag;
  logic [     BCID_W-1:0] decision_bcid;

  // Settings switch
  logic [    SINCE_W-1:0] since_q;
  logic [    SINCE_W-1:0] since;
  logic                   start_now;
  logic [     BCID_W-1:0] held_bcid_q;
  logic                   id_zero_now;
  logic                   switch_q;
  logic [            1:0] switch_starts_q;
  logic                   switch_due;

  // Frame waiting for its beat 0
  logic                   queued_valid_q;
  logic [ADC_DELAY_W-1:0] queued_count_q;
  tag_t                   queued_tag_q;
  logic                   push_now;
  logic                   due_now;
  logic                   begin_frame;
  tag_t                   begin_tag;

  // Input flops
  logic                   adc_valid_q;
  logic                   adc_sof_q;
  logic [      ADC_W-1:0] adc_data_q;
  logic                   adc_error_q;

  // Beat stage, one cycle behind the input flops
  logic                   run_q;
  logic [ PRE_BEAT_W-1:0] beat_q;
  tag_t                   tag_q;
  logic                   in_order_q;
  logic                   stage_valid;
  logic [ PRE_BEAT_W-1:0] stage_beat;
  tag_t                   stage_tag;
  logic                   stage_in_order;

  // Keep the crossing timing
  ery_link_timer u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .bc0(bc0),
      .resync(ctrl.resync),
      .orbit_length(ctrl.orbit_length),
      .phase_locked(ctrl.phase_locked),
      .bcid_locked(ctrl.bcid_locked),
      .tm_start(tm_start),
      .tm_bcid(tm_bcid),
      .tm_seq(tm_seq),
      .tm_count(tm_count),
      .tm_bcid_locked(tm_bcid_locked),
      .strobe_err(ctrl.strobe_err),
      .bc0_err(ctrl.bc0_err)
  );

  // Hold the settings of the cycle before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_before_q <= ADC_DELAY_W'(ADC_DELAY_RESET);
      orbit_before_q <= BCID_W'(ORBIT_LENGTH_RESET);
      orbit_counted_q <= BCID_W'(ORBIT_LENGTH_RESET);
      locked_before_q <= 1'b0;
    end else begin
      delay_before_q <= ctrl.adc_delay;
      orbit_before_q <= ctrl.orbit_length;
      orbit_counted_q <= orbit_before_q;
      locked_before_q <= ctrl.phase_locked;
    end
  end

  // Take ADC_DELAY at the phase lock
  assign new_lock = tm_start && !locked_before_q;
  assign delay = new_lock ? delay_before_q : delay_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_q <= ADC_DELAY_W'(ADC_DELAY_RESET);
    end else if (new_lock) begin
      delay_q <= delay_before_q;
    end
  end

  // Expect a frame when its E is at least 10 cycles after the last expected E
  assign expect_frame = tm_start && WAIT_W'(delay) >= wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (expect_frame) begin
      wait_q <= WAIT_W'(delay) + WAIT_GAP;
    end else if (wait_q != '0) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  // Mark the first expected frame of each lock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_due_q <= 1'b0;
    end else if (tm_start) begin
      first_due_q <= (new_lock || first_due_q) && !expect_frame;
    end
  end

  // Subtract the lookahead modulo the orbit that the ID of n was counted with, held at S(n) - 1
  assign decision_bcid = tm_bcid >= LOOKAHEAD ? tm_bcid - LOOKAHEAD
                                              : tm_bcid + orbit_counted_q - LOOKAHEAD;

  assign push_tag = '{
      first: new_lock || first_due_q,
      send: tm_bcid_locked,
      load: switch_due,
      bcid: tm_bcid,
      decision_bcid: decision_bcid
  };

  // Count the cycles since the last crossing start
  assign since = tm_start ? SINCE_W'(1) : since_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_q <= '0;
    end else if (since != CROSSING_END) begin
      since_q <= since + 1'b1;
    end else begin
      since_q <= since;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_bcid_q <= '0;
    end else if (tm_start) begin
      held_bcid_q <= tm_bcid;
    end
  end

  // Find the start of a locked crossing with ID 0 in its own cycle S(k).
  // The timer shows a start only one cycle later, but the registers must see the boundary in
  // S(k), so repeat its start and ID rules here.
  assign start_now = !ctrl.resync && (ctrl.phase_locked ? since == CROSSING_END : bx_strobe);
  assign id_zero_now = ctrl.bcid_locked ? held_bcid_q >= orbit_before_q - 1'b1 : bx_strobe && bc0;
  assign ctrl.set_started = ctrl.set_armed && start_now && id_zero_now;

  // Count three crossing starts after S(k), then wait for the next expected frame
  assign switch_due = switch_q && switch_starts_q == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_q <= 1'b0;
      switch_starts_q <= '0;
    end else if (ctrl.set_started) begin
      switch_q <= 1'b1;
      switch_starts_q <= '0;
    end else if (tm_start && switch_q) begin
      if (switch_due) begin
        switch_q <= !expect_frame;
      end else begin
        switch_starts_q <= switch_starts_q + 1'b1;
      end
    end
  end

  // Hold the expected frame until its beat 0 reaches the input flops in E(n) + 1
  // With ADC_DELAY at most 9 a frame is due before the next crossing starts, so one entry is
  // enough. A frame due now (ADC_DELAY 0) bypasses it.
  assign push_now = expect_frame && delay != '0;
  assign due_now = queued_valid_q && queued_count_q == ADC_DELAY_W'(1);
  assign begin_frame = due_now || (expect_frame && delay == '0);
  assign begin_tag = due_now ? queued_tag_q : push_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_valid_q <= 1'b0;
    end else if (push_now) begin
      queued_valid_q <= 1'b1;
    end else if (due_now) begin
      queued_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push_now) begin
      queued_count_q <= delay;
      queued_tag_q   <= push_tag;
    end else begin
      queued_count_q <= queued_count_q - 1'b1;
    end
  end

  // Load the new settings in E(n1) + 1, as beat 0 of their first frame reaches the input flops
  assign ctrl.set_load = begin_frame && begin_tag.load;

  // Sample the ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adc_valid_q <= 1'b0;
      adc_sof_q   <= 1'b0;
      adc_error_q <= 1'b0;
    end else begin
      adc_valid_q <= adc_valid;
      adc_sof_q   <= adc_sof;
      adc_error_q <= adc_error;
    end
  end

  // Keep the data flops free of reset, since adc_valid_q qualifies them
  always_ff @(posedge clk) begin
    adc_data_q <= adc_data;
  end

  // Follow the frame through its eight beats
  assign stage_valid = begin_frame || run_q;
  assign stage_beat = begin_frame ? '0 : beat_q;
  assign stage_tag = begin_frame ? begin_tag : tag_q;
  assign stage_in_order = adc_valid_q && (stage_beat == '0 ? adc_sof_q : !adc_sof_q && in_order_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      beat_q <= '0;
      tag_q <= '0;
      in_order_q <= 1'b0;
    end else begin
      run_q <= stage_valid && stage_beat != LAST_BEAT;
      beat_q <= stage_valid ? stage_beat + 1'b1 : '0;
      tag_q <= stage_tag;
      in_order_q <= stage_in_order;
    end
  end

  // Drive the beat interface, zero between frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats.valid <= 1'b0;
      beats.beat <= '0;
      beats.samples <= '0;
      beats.error <= 1'b0;
      beats.in_order <= 1'b0;
      beats.first <= 1'b0;
      beats.send <= 1'b0;
      beats.bcid <= '0;
      beats.decision_bcid <= '0;
    end else begin
      beats.valid <= stage_valid;
      beats.beat <= stage_beat;
      beats.samples <= stage_valid && adc_valid_q ? adc_data_q : '0;
      beats.error <= stage_valid && adc_valid_q && adc_error_q;
      beats.in_order <= stage_valid && stage_in_order;
      beats.first <= stage_valid && stage_tag.first;
      beats.send <= stage_valid && stage_tag.send;
      beats.bcid <= stage_valid ? stage_tag.bcid : '0;
      beats.decision_bcid <= stage_valid ? stage_tag.decision_bcid : '0;
    end
  end

  // Report a frame not taken and each beat error with the beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.missing <= 1'b0;
      ctrl.beat_error <= 1'b0;
    end else begin
      ctrl.missing <= stage_valid && stage_beat == LAST_BEAT && !stage_in_order;
      ctrl.beat_error <= stage_valid && adc_valid_q && adc_error_q;
    end
  end

endmodule
