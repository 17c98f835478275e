// Preprocessor spy checker

module ery_pre_spy_chk
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Beat interface
    input logic                  valid,
    input logic [PRE_BEAT_W-1:0] beat,

    // Control and reads
    input logic        arm,
    input logic        armed,
    input logic        done,
    input logic        captured,
    input logic        read,
    input logic        read_done,
    input logic [31:0] read_data,
    input logic        read_pending,

    // RAM port
    input logic write,
    input logic read_now,
    input logic ram_en,
    input logic ram_we,
    input logic last_write
);

  // Cycles from a read request to its answer while beats keep the RAM busy
  localparam int READ_BOUND = PRE_BEATS + 2;
  localparam logic [PRE_BEAT_W-1:0] LAST_BEAT = PRE_BEAT_W'(PRE_BEATS - 1);

  // Beats of a frame follow each other, with two free cycles at least between frames
  // The antecedent samples rst_n too, because disable iff reads the reset after the edge and
  // misses a reset of one cycle, whose edge clears the beat stream.
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rst_n && valid && beat != LAST_BEAT |=> valid && beat == $past(beat) + 1'b1)
  else $error("beat %0d not followed by the next", $past(beat));

  a_beat_gap :
  assert property (@(posedge clk) disable iff (!rst_n) valid && beat == LAST_BEAT |=> !valid ##1 !valid)
  else $error("frames closer than 10 cycles");

  // One side of the RAM port per cycle
  a_one_side :
  assert property (@(posedge clk) disable iff (!rst_n) !(write && read_now))
  else $error("capture write and read in one cycle");

  a_port_driven :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en == (write || read_now) && ram_we == write);

  a_no_write_in_arm :
  assert property (@(posedge clk) disable iff (!rst_n) arm |-> !write)
  else $error("capture wrote while the arm was held");

  a_write_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> valid);

  a_no_read_before_capture :
  assert property (@(posedge clk) disable iff (!rst_n) read_now |-> captured)
  else $error("RAM read before the first capture");

  // Every read is answered within its bound, once
  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) read |=> ##[0:READ_BOUND-1] read_done)
  else $error("spy read not answered within %0d cycles", READ_BOUND);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> !read_pending && !read_done)
  else $error("spy read while another is open");

  a_done_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_done |-> $past(read_pending));

  a_zero_before_capture :
  assert property (@(posedge clk) disable iff (!rst_n) read_done && !$past(captured) |-> read_data == '0)
  else $error("spy read before the first capture returned %h", $sampled(read_data));

  a_quiet_data :
  assert property (@(posedge clk) disable iff (!rst_n) !read_done |-> read_data == '0);

  // Status
  a_armed_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(armed && done))
  else $error("spy armed and done at once");

  a_arm_clears_done :
  assert property (@(posedge clk) rst_n && arm |=> armed && !done);

  a_done_at_last_beat :
  assert property (@(posedge clk) rst_n && !done && !arm |=> done == $past(last_write))
  else $error("SPY_DONE set away from the last beat of a capture");

  a_done_held :
  assert property (@(posedge clk) rst_n && done && !arm |=> done);

  a_captured_held :
  assert property (@(posedge clk) rst_n && captured |=> captured);

  a_reset :
  assert property (@(posedge clk) !rst_n |=> !armed && !done && !captured && !read_done);

  // Cases worth reaching
  c_read_behind_beats :
  cover property (@(posedge clk) rst_n && read_pending && write [* PRE_BEATS]);

  c_capture_done :
  cover property (@(posedge clk) rst_n && last_write);

  c_rearm_in_capture :
  cover property (@(posedge clk) rst_n && arm && armed && $past(write));

endmodule

bind ery_pre_spy ery_pre_spy_chk u_pre_spy_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(beats.valid),
    .beat(beats.beat),
    .arm(spy.arm),
    .armed(spy.armed),
    .done(spy.done),
    .captured(captured),
    .read(spy.read),
    .read_done(spy.read_done),
    .read_data(spy.read_data),
    .read_pending(read_pending),
    .write(write),
    .read_now(read_now),
    .ram_en(ram_en),
    .ram_we(write),
    .last_write(last_write)
);
