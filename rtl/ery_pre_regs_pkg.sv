// Tower preprocessor register map

package ery_pre_regs_pkg;

  // Identification
  localparam logic [31:0] PRE_IDENT_VALUE = 32'h4552_5950;
  localparam logic [31:0] PRE_VERSION_VALUE = 32'h0001_0000;

  // Control and status
  localparam logic [15:0] PRE_REG_IDENT = 16'h0000;
  localparam logic [15:0] PRE_REG_VERSION = 16'h0004;
  localparam logic [15:0] PRE_REG_CTRL = 16'h0008;
  localparam logic [15:0] PRE_REG_STATUS = 16'h000C;
  localparam logic [15:0] PRE_REG_ORBIT_LENGTH = 16'h0014;
  localparam logic [15:0] PRE_REG_ADC_DELAY = 16'h0018;
  localparam logic [15:0] PRE_REG_SPY_BCID = 16'h001C;

  localparam int PRE_CTRL_RESYNC = 0;
  localparam int PRE_CTRL_SET_ARM = 2;
  localparam int PRE_CTRL_COUNTER_CLEAR = 3;
  localparam int PRE_CTRL_SPY_ARM = 4;

  localparam int PRE_STATUS_PHASE_LOCKED = 0;
  localparam int PRE_STATUS_BCID_LOCKED = 1;
  localparam int PRE_STATUS_SET_ARMED = 2;
  localparam int PRE_STATUS_SET_IN_FLIGHT = 3;
  localparam int PRE_STATUS_CONFIGURED = 4;
  localparam int PRE_STATUS_SPY_ARMED = 5;
  localparam int PRE_STATUS_SPY_DONE = 6;

  // Block counters
  localparam logic [15:0] PRE_REG_MISSING_FRAMES = 16'h0040;
  localparam logic [15:0] PRE_REG_BEAT_ERRORS = 16'h0044;
  localparam logic [15:0] PRE_REG_SAT_PULSES = 16'h0048;
  localparam logic [15:0] PRE_REG_ERROR_FRAMES = 16'h004C;
  localparam logic [15:0] PRE_REG_STROBE_ERRORS = 16'h0050;
  localparam logic [15:0] PRE_REG_BC0_ERRORS = 16'h0054;

  // Shadow block settings
  localparam logic [15:0] PRE_REG_SAT_HIGH = 16'h0800;
  localparam logic [15:0] PRE_REG_TIMING_LIMIT = 16'h0804;
  localparam logic [15:0] PRE_REG_TIMING_MIN_ET = 16'h0808;
  localparam logic [15:0] PRE_REG_LINK_CFG = 16'h080C;

  localparam int PRE_LINK_CORE_ID_LSB = 0;
  localparam int PRE_LINK_HALO_ID_LSB = 8;
  localparam int PRE_LINK_HALO_ENABLE_BIT = 16;

  // Shadow channel settings, one block of words per channel
  localparam logic [15:0] PRE_REG_CHANNEL_BASE = 16'h1000;
  localparam logic [15:0] PRE_REG_CHANNEL_STRIDE = 16'h0010;
  localparam logic [15:0] PRE_REG_CHANNEL_COEF = 16'h0000;
  localparam logic [15:0] PRE_REG_CHANNEL_PEDESTAL = 16'h0004;
  localparam logic [15:0] PRE_REG_CHANNEL_CFG = 16'h0008;

  localparam int PRE_CHANNEL_GAIN_LSB = 0;
  localparam int PRE_CHANNEL_NOISE_CUT_LSB = 16;
  localparam int PRE_CHANNEL_MASK_BIT = 31;

  // Rate counters, one word per channel
  localparam logic [15:0] PRE_REG_RATE_BASE = 16'h2000;

  // Spy words, three APB words per RAM word
  localparam logic [15:0] PRE_REG_SPY_BASE = 16'h4000;
  localparam logic [15:0] PRE_REG_SPY_STRIDE = 16'h0010;

endpackage
