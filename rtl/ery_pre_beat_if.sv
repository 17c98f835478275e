// ADC beat stream of the expected frames

interface ery_pre_beat_if;
  import ery_pkg::*;
  import ery_pre_pkg::*;

  // One beat slot of an expected frame
  logic valid;
  logic [PRE_BEAT_W-1:0] beat;
  logic [PRE_LANES-1:0][ADC_SAMPLE_W-1:0] samples;
  logic error;
  logic in_order;

  // Tag of the frame, constant over its eight slots
  logic first;
  logic send;
  logic [BCID_W-1:0] bcid;
  logic [BCID_W-1:0] decision_bcid;

  modport source(
      output valid,
      output beat,
      output samples,
      output error,
      output in_order,
      output first,
      output send,
      output bcid,
      output decision_bcid
  );

  modport sink(
      input valid,
      input beat,
      input samples,
      input error,
      input in_order,
      input first,
      input send,
      input bcid,
      input decision_bcid
  );
endinterface
