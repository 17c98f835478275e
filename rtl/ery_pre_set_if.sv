// Preprocessor active settings

interface ery_pre_set_if;
  import ery_pre_pkg::*;

  pre_channel_t channel[PRE_CHANNELS];
  pre_block_t   block;

  // A switch has loaded the active settings since reset
  logic configured;

  modport regs(output channel, output block, output configured);
  modport unit(input channel, input block, input configured);
endinterface
