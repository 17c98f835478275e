// Frame events for the preprocessor counters

interface ery_pre_count_if;
  import ery_pre_pkg::*;

  // Cycle of a frame's header, sent or not
  logic header;
  logic [PRE_CHANNELS-1:0] rate;
  logic [PRE_CHANNEL_W:0] sat_pulses;
  logic error_frame;

  modport source(output header, output rate, output sat_pulses, output error_frame);
  modport regs(input header, input rate, input sat_pulses, input error_frame);
endinterface
