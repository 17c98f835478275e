// Tower preprocessor definitions

package ery_pre_pkg;
  import ery_pkg::*;

  // ADC port
  localparam int ADC_SAMPLE_W = 10;
  localparam int PRE_LANES = 8;
  localparam int PRE_BEATS = 8;
  localparam int PRE_BEAT_W = $clog2(PRE_BEATS);
  localparam int PRE_CHANNELS = PRE_LANES * PRE_BEATS;
  localparam int PRE_CHANNEL_W = $clog2(PRE_CHANNELS);
  localparam int ADC_W = PRE_LANES * ADC_SAMPLE_W;
  localparam logic [ADC_SAMPLE_W-1:0] ADC_SATURATED = '1;

  // Crossing delay of the ADC frames, taken at the phase lock
  localparam int ADC_DELAY_W = 4;
  localparam int ADC_DELAY_MAX = 9;
  localparam int ADC_DELAY_RESET = 0;

  // Decision window: frame n decides crossing n - 3 from the samples of crossings n - 6 to n
  localparam int PRE_LOOKAHEAD = 3;
  localparam int PRE_WINDOW = 2 * PRE_LOOKAHEAD + 1;
  localparam int PRE_HISTORY = PRE_WINDOW - 1;

  // Filter
  localparam int PRE_TAPS = 5;
  localparam int PRE_COEF_W = 6;
  localparam int PRE_FILTER_W = 19;
  localparam int PRE_PEDESTAL_W = 19;
  localparam int PRE_AMPLITUDE_W = 19;

  // ET conversion
  localparam int PRE_GAIN_W = 12;
  localparam int PRE_GAIN_FRAC = 16;
  localparam int PRE_PRODUCT_W = PRE_AMPLITUDE_W + PRE_GAIN_W;
  localparam int PRE_ET_W = 8;
  localparam logic [PRE_ET_W-1:0] PRE_ET_MAX = '1;

  // Timing test
  localparam int PRE_TIMING_LIMIT_W = 12;
  localparam int PRE_TIMING_SHIFT = 8;

  // Cycles from beat 7 at the ADC port to the header at the link ports
  localparam int PRE_HEADER_DELAY = 12;

  // Cycles from a beat at the ADC port to the beat interface, and from there to its results
  localparam int PRE_INPUT_DEPTH = 2;
  localparam int PRE_LANE_DEPTH = 7;

  // Spy
  localparam int PRE_SPY_XINGS = 16;
  localparam int PRE_SPY_WORDS = PRE_SPY_XINGS * PRE_BEATS;
  localparam int PRE_SPY_ADDR_W = $clog2(PRE_SPY_WORDS);
  localparam int PRE_SPY_W = ADC_W + 2;
  localparam int PRE_SPY_ERROR_BIT = ADC_W;
  localparam int PRE_SPY_IN_ORDER_BIT = ADC_W + 1;
  localparam int PRE_SPY_PARTS = 3;
  localparam int PRE_SPY_PART_W = 2;

  // Settings of one channel
  typedef struct packed {
    logic                                           mask;
    logic [PRE_ET_W-1:0]                            noise_cut;
    logic [PRE_GAIN_W-1:0]                          gain;
    logic signed [PRE_PEDESTAL_W-1:0]               pedestal;
    logic [PRE_TAPS-1:0][PRE_COEF_W-1:0]            coef;
  } pre_channel_t;

  // Settings of the block
  typedef struct packed {
    logic [ADC_SAMPLE_W-1:0]       sat_high;
    logic [PRE_TIMING_LIMIT_W-1:0] timing_limit;
    logic [PRE_ET_W-1:0]           timing_min_et;
    logic [LINK_ID_W-1:0]          core_link_id;
    logic [LINK_ID_W-1:0]          halo_link_id;
    logic                          halo_enable;
  } pre_block_t;

  // Reset values mask every channel and disable the halo output
  localparam pre_channel_t PRE_CHANNEL_RESET = '{mask: 1'b1, default: '0};
  localparam pre_block_t PRE_BLOCK_RESET = '0;

endpackage
