// Preprocessor spy with plain ports

module ery_pre_spy_ports
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    beats_valid,
    input  logic [PRE_BEAT_W-1:0]                   beats_beat,
    input  logic [PRE_LANES-1:0][ADC_SAMPLE_W-1:0]  beats_samples,
    input  logic                                    beats_error,
    input  logic                                    beats_in_order,
    input  logic                                    beats_first,
    input  logic                                    beats_send,
    input  logic [BCID_W-1:0]                       beats_bcid,
    input  logic [BCID_W-1:0]                       beats_decision_bcid,
    input  logic                                    arm,
    input  logic [BCID_W-1:0]                       bcid,
    output logic                                    armed,
    output logic                                    done,
    input  logic                                    read,
    input  logic [PRE_SPY_ADDR_W-1:0]               read_word,
    input  logic [PRE_SPY_PART_W-1:0]               read_part,
    output logic                                    read_done,
    output logic [31:0]                             read_data
);

  ery_pre_beat_if beats ();
  ery_pre_spy_if spy ();

  // Drive every field of both interfaces from the ports
  assign beats.valid = beats_valid;
  assign beats.beat = beats_beat;
  assign beats.samples = beats_samples;
  assign beats.error = beats_error;
  assign beats.in_order = beats_in_order;
  assign beats.first = beats_first;
  assign beats.send = beats_send;
  assign beats.bcid = beats_bcid;
  assign beats.decision_bcid = beats_decision_bcid;
  assign spy.arm = arm;
  assign spy.bcid = bcid;
  assign spy.read = read;
  assign spy.read_word = read_word;
  assign spy.read_part = read_part;
  assign armed = spy.armed;
  assign done = spy.done;
  assign read_done = spy.read_done;
  assign read_data = spy.read_data;

  ery_pre_spy u_spy (
      .clk  (clk),
      .rst_n(rst_n),
      .beats(beats),
      .spy  (spy)
  );

endmodule
