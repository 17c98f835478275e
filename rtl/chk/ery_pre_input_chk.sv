// Preprocessor input checker

module ery_pre_input_chk
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports and settings
    input logic                   adc_valid,
    input logic                   adc_sof,
    input logic [      ADC_W-1:0] adc_data,
    input logic                   adc_error,
    input logic [     BCID_W-1:0] orbit_length,
    input logic [ADC_DELAY_W-1:0] adc_delay,
    input logic                   phase_locked,
    input logic                   set_armed,

    // Timer
    input logic              tm_start,
    input logic [BCID_W-1:0] tm_bcid,
    input logic              tm_bcid_locked,

    // Events
    input logic set_started,
    input logic set_load,
    input logic missing,
    input logic beat_error,

    // Beats
    input logic                                         beat_valid,
    input logic [    PRE_BEAT_W-1:0]                    beat_index,
    input logic [     PRE_LANES-1:0][ADC_SAMPLE_W-1:0] beat_samples,
    input logic                                         beat_error_bit,
    input logic                                         beat_in_order,
    input logic                                         beat_first,
    input logic                                         beat_send,
    input logic [        BCID_W-1:0]                    beat_bcid,
    input logic [        BCID_W-1:0]                    beat_decision_bcid,

    // Frame waiting for its beat 0
    input logic queued_valid,
    input logic push_now,
    input logic due_now
);

  localparam logic [PRE_BEAT_W-1:0] LAST_BEAT = PRE_BEAT_W'(PRE_BEATS - 1);
  localparam longint LAST_OFFSET = longint'(PRE_BEATS) - 1;

  typedef struct {
    longint            e;
    logic [BCID_W-1:0] bcid;
    logic [BCID_W-1:0] decision_bcid;
    logic              send;
    logic              first;
  } frame_t;

  longint cycle;
  logic [ADC_DELAY_W-1:0] delay_before;
  logic [BCID_W-1:0] orbit_before;
  logic [BCID_W-1:0] orbit_counted;
  logic locked_before;
  int lock_delay;
  int start_delay;
  longint start_e;
  logic expect_frame;
  logic any_expected;
  longint last_e;
  logic first_due;
  frame_t frames_q[$];
  frame_t head;
  longint offset;
  logic [BCID_W-1:0] decision_bcid;

  logic valid_1, valid_2;
  logic sof_1, sof_2;
  logic error_1, error_2;
  logic [ADC_W-1:0] data_1, data_2;
  logic in_order_before;

  logic switch_open;
  int switch_starts;
  longint load_due;
  logic load_now;

  // Count cycles and hold the settings and ports of the cycles before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      delay_before <= ADC_DELAY_W'(ADC_DELAY_RESET);
      orbit_before <= BCID_W'(ORBIT_LENGTH_RESET);
      orbit_counted <= BCID_W'(ORBIT_LENGTH_RESET);
      locked_before <= 1'b0;
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      sof_1 <= 1'b0;
      sof_2 <= 1'b0;
      error_1 <= 1'b0;
      error_2 <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      delay_before <= adc_delay;
      orbit_before <= orbit_length;
      orbit_counted <= orbit_before;
      locked_before <= phase_locked;
      valid_1 <= adc_valid;
      valid_2 <= valid_1;
      sof_1 <= adc_sof;
      sof_2 <= sof_1;
      error_1 <= adc_error;
      error_2 <= error_1;
    end
  end

  always_ff @(posedge clk) begin
    data_1 <= adc_data;
    data_2 <= data_1;
  end

  // Expect a frame for every crossing whose E is 10 or more cycles after the last expected E
  assign start_delay = tm_start && !locked_before ? int'(delay_before) : lock_delay;
  assign start_e = cycle - 1 + longint'(start_delay);
  assign expect_frame = tm_start && (!any_expected || start_e >= last_e + longint'(XING_CYCLES));
  assign decision_bcid = tm_bcid >= BCID_W'(PRE_LOOKAHEAD) ? tm_bcid - BCID_W'(PRE_LOOKAHEAD)
      : tm_bcid + orbit_counted - BCID_W'(PRE_LOOKAHEAD);

  always_comb begin
    head = '{e: -100, bcid: '0, decision_bcid: '0, send: 1'b0, first: 1'b0};
    if (frames_q.size() != 0) begin
      head = frames_q[0];
    end
  end
  assign offset = cycle - head.e - longint'(PRE_INPUT_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_delay <= ADC_DELAY_RESET;
      any_expected <= 1'b0;
      last_e <= 0;
      first_due <= 1'b0;
      frames_q.delete();
    end else begin
      if (tm_start && !locked_before) begin
        lock_delay <= int'(delay_before);
      end
      if (tm_start) begin
        first_due <= (first_due || !locked_before) && !expect_frame;
      end
      if (expect_frame) begin
        any_expected <= 1'b1;
        last_e <= start_e;
        frames_q.push_back('{
            e: start_e,
            bcid: tm_bcid,
            decision_bcid: decision_bcid,
            send: tm_bcid_locked,
            first: first_due || !locked_before
        });
      end
      if (frames_q.size() != 0 && offset == LAST_OFFSET) begin
        void'(frames_q.pop_front());
      end
    end
  end

  // Check the slots of each expected frame
  a_beat_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid == (frames_q.size() != 0 && offset >= 0 && offset < longint'(PRE_BEATS)))
  else $error("beat valid %0b outside the slots of the expected frames", $sampled(beat_valid));

  a_beat_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid |-> longint'(beat_index) == offset)
  else $error("beat %0d in slot %0d", $sampled(beat_index), $sampled(offset));

  a_beat_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid |-> beat_bcid == head.bcid && beat_decision_bcid == head.decision_bcid
        && beat_send == head.send && beat_first == head.first)
  else $error("tag of crossing %0d differs from its crossing", $sampled(beat_bcid));

  a_tag_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && beat_valid && beat_index != LAST_BEAT |=> beat_valid && beat_index == $past(
      beat_index
  ) + 1'b1 && $stable(
      beat_bcid
  ) && $stable(
      beat_decision_bcid
  ) && $stable(
      beat_send
  ) && $stable(
      beat_first
  ))
  else $error("tag changed within a frame or beats not consecutive");

  a_decision_bcid :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid |-> (beat_bcid >= BCID_W'(PRE_LOOKAHEAD)
        ? beat_decision_bcid == beat_bcid - BCID_W'(PRE_LOOKAHEAD)
        : beat_decision_bcid > beat_bcid))
  else $error("decision ID %0d for crossing %0d", $sampled(beat_decision_bcid),
              $sampled(beat_bcid));

  a_frame_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && beat_valid && beat_index == '0 |=> (!(beat_valid && beat_index == '0)) [* 9])
  else $error("expected frames under 10 cycles apart");

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && beat_valid && beat_index == LAST_BEAT |=> !beat_valid)
  else $error("beat valid after beat 7");

  // Check the beat contents against the ports two cycles before
  assign in_order_before = valid_2 && (beat_index == '0 ? sof_2 : !sof_2);

  a_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid |-> beat_samples == (valid_2 ? data_2 : '0) && beat_error_bit == (valid_2 && error_2))
  else $error("beat %0d samples differ from the port", $sampled(beat_index));

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && beat_valid && beat_index != LAST_BEAT |=>
        beat_in_order == ($past(beat_in_order) && in_order_before))
  else $error("in-order bit of beat %0d wrong", $sampled(beat_index));

  a_in_order_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat_index == '0 |-> beat_in_order == in_order_before)
  else $error("in-order bit of beat 0 wrong");

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !beat_valid |-> beat_samples == '0 && !beat_error_bit && !beat_in_order && !beat_send
        && !beat_first && beat_bcid == '0 && beat_decision_bcid == '0)
  else $error("beat interface not zero between frames");

  // Check the counter events
  a_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
    missing == (beat_valid && beat_index == LAST_BEAT && !beat_in_order))
  else $error("missing pulse %0b in the wrong cycle", $sampled(missing));

  a_beat_error :
  assert property (@(posedge clk) disable iff (!rst_n) beat_error == (beat_valid && beat_error_bit))
  else $error("beat error pulse %0b in the wrong cycle", $sampled(beat_error));

  // Check the switch: started at a locked crossing with ID 0, loaded at E(n1) + 1
  a_started_armed :
  assert property (@(posedge clk) disable iff (!rst_n) set_started |-> set_armed)
  else $error("switch started while not armed");

  a_started_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && set_started |=> tm_start && tm_bcid == '0 && tm_bcid_locked)
  else $error("switch started off a locked crossing with ID 0");

  a_boundary_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && set_armed && !set_started |=> !(tm_start && tm_bcid == '0 && tm_bcid_locked))
  else $error("armed switch passed a locked crossing with ID 0");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_open <= 1'b0;
      switch_starts <= 0;
      load_due <= -1;
    end else begin
      if (set_started) begin
        switch_open <= 1'b1;
        switch_starts <= 0;
      end else if (tm_start && switch_open) begin
        if (switch_starts == PRE_LOOKAHEAD && expect_frame) begin
          switch_open <= 1'b0;
          load_due <= start_e + 1;
        end else if (switch_starts < PRE_LOOKAHEAD) begin
          switch_starts <= switch_starts + 1;
        end
      end
    end
  end

  // A frame of ADC_DELAY 0 loads in its own S(n) + 1, the cycle of tm_start
  assign load_now = cycle == load_due || (tm_start && switch_open && !set_started
      && switch_starts == PRE_LOOKAHEAD && expect_frame && start_e + 1 == cycle);

  a_load_time :
  assert property (@(posedge clk) disable iff (!rst_n) set_load == load_now)
  else $error("set_load %0b at cycle %0d, due at %0d", $sampled(set_load), $sampled(cycle),
              $sampled(load_due));

  // Cover a crossing that expects no frame, a frame not taken and a switch
  c_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) tm_start && !expect_frame);

  c_missing :
  cover property (@(posedge clk) disable iff (!rst_n) missing);

  c_load :
  cover property (@(posedge clk) disable iff (!rst_n) set_load);

  // One waiting frame is enough, because a frame is due before the next crossing starts
  a_one_queued :
  assert property (@(posedge clk) disable iff (!rst_n) push_now |-> !queued_valid || due_now)
  else $error("expected frame pushed while another waits for its beat 0");

  c_first_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_send
      && beat_bcid < BCID_W'(PRE_LOOKAHEAD));

endmodule

bind ery_pre_input ery_pre_input_chk u_pre_input_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adc_valid(adc_valid),
    .adc_sof(adc_sof),
    .adc_data(adc_data),
    .adc_error(adc_error),
    .orbit_length(ctrl.orbit_length),
    .adc_delay(ctrl.adc_delay),
    .phase_locked(ctrl.phase_locked),
    .set_armed(ctrl.set_armed),
    .tm_start(tm_start),
    .tm_bcid(tm_bcid),
    .tm_bcid_locked(tm_bcid_locked),
    .set_started(ctrl.set_started),
    .set_load(ctrl.set_load),
    .missing(ctrl.missing),
    .beat_error(ctrl.beat_error),
    .beat_valid(beats.valid),
    .beat_index(beats.beat),
    .beat_samples(beats.samples),
    .beat_error_bit(beats.error),
    .beat_in_order(beats.in_order),
    .beat_first(beats.first),
    .beat_send(beats.send),
    .beat_bcid(beats.bcid),
    .beat_decision_bcid(beats.decision_bcid),
    .queued_valid(queued_valid_q),
    .push_now(push_now),
    .due_now(due_now)
);
