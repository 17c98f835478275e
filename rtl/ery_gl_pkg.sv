// Global stage package

package ery_gl_pkg;
  import ery_pkg::*;

  // Inputs and frames
  localparam int GL_INPUTS = 6;
  localparam int GL_BEATS = 10;
  localparam int GL_BEAT_W = 128;
  localparam int GL_BEAT_IDX_W = 4;
  localparam int GL_FRAME_W = GL_BEATS * GL_BEAT_W;
  localparam int GL_LATENCY = 40;

  // Crossing scheduling
  localparam int FRAME_DELAY_W = 8;
  localparam int FRAME_DELAY_MIN = 10;
  localparam int FRAME_DELAY_MAX = 159;
  localparam int FRAME_DELAY_RESET = 109;
  localparam int GL_QUEUE_DEPTH = 16;

  // A crossing holds its tag from xing.start in E(n) + 2 until its last frame beat is read in
  // E(n) + 48, so at most five crossings 10 cycles apart are in flight
  localparam int GL_TAGS = 5;
  localparam int GL_TAG_W = $clog2(GL_TAGS);

  // Input frame fields
  localparam int IN_LOCKED_BIT = 56;
  localparam int IN_ANOMALY_FLAG_BIT = 58;
  localparam int IN_SCORE_LSB = 64;
  localparam int IN_JET_BEAT = 1;
  localparam int IN_EG_BEAT = 4;
  localparam int IN_SUMS_BEAT = 6;
  localparam int IN_TAU_BEAT = 7;
  localparam int IN_LRJ_BEAT = 8;
  localparam int IN_SCORE_BEAT = 9;
  localparam int IN_ET_W = 23;
  localparam int IN_HT_W = 30;
  localparam int IN_EXY_W = 24;

  // Global lists
  localparam int GL_JETS = 12;
  localparam int GL_EGS = 8;
  localparam int GL_TAUS = 4;
  localparam int GL_LRJS = 4;
  localparam int GL_PHI_W = INSTANCE_W + PHI_W;
  localparam int GL_JET_COUNT_W = 4;
  localparam int GL_EG_COUNT_W = 4;
  localparam int GL_TAU_COUNT_W = 3;
  localparam int GL_LRJ_COUNT_W = 3;

  typedef struct packed {
    logic                sat;
    logic [ETA_W-1:0]    eta;
    logic [GL_PHI_W-1:0] phi;
    logic [WSUM_W-1:0]   et;
  } gl_jet_t;

  typedef struct packed {
    logic                sat;
    logic                hoe;
    logic                iso;
    logic [ETA_W-1:0]    eta;
    logic [GL_PHI_W-1:0] phi;
    logic [EG_ET_W-1:0]  et;
  } gl_eg_t;

  typedef struct packed {
    logic                sat;
    logic                iso;
    logic [ETA_W-1:0]    eta;
    logic [GL_PHI_W-1:0] phi;
    logic [TAU_ET_W-1:0] et;
  } gl_tau_t;

  typedef struct packed {
    logic                     sat;
    logic [LRJ_SUBJETS_W-1:0] subjets;
    logic [ETA_W-1:0]         eta;
    logic [GL_PHI_W-1:0]      phi;
    logic [LRJ_ET_W-1:0]      et;
  } gl_lrj_t;

  localparam int GL_JET_SLOT_W = $bits(gl_jet_t);
  localparam int GL_EG_SLOT_W = $bits(gl_eg_t);
  localparam int GL_TAU_SLOT_W = $bits(gl_tau_t);
  localparam int GL_LRJ_SLOT_W = $bits(gl_lrj_t);

  // Ring sums and missing energy
  localparam int GL_ET_W = 26;
  localparam int GL_HT_W = 33;
  localparam int GL_EXY_W = 27;
  localparam int GL_MET_W = GL_EXY_W;
  localparam int GL_MHT_W = 26;
  localparam int GL_ANGLE_W = 12;

  // CORDIC
  localparam int CORDIC_ITERATIONS = 16;
  localparam int CORDIC_GUARD = 8;
  localparam int CORDIC_Z_W = 16;
  localparam int CORDIC_GAIN_W = 16;
  localparam logic [CORDIC_GAIN_W-1:0] CORDIC_GAIN = 16'd39797;

  // Conditions
  localparam int GL_CONDS = 32;
  localparam int GL_THR_W = 32;
  localparam int GL_MASS_W = 32;
  localparam int GL_MASS_SHIFT = 21;
  localparam int PRESCALE_W = 24;
  localparam int COND_COUNT_W = 2;
  localparam int COSH_W = 20;
  localparam int COSH_FRAC = 12;
  localparam int COSH_ROWS = 32;
  localparam int COSD_W = 16;
  localparam int COSD_ENTRIES = 49;
  localparam int DM_W = 20;
  localparam int MASS_JETS = 4;

  typedef enum logic [3:0] {
    COND_JET = 4'd0,
    COND_EG = 4'd1,
    COND_TAU = 4'd2,
    COND_LRJ = 4'd3,
    COND_ET = 4'd4,
    COND_HT = 4'd5,
    COND_MET = 4'd6,
    COND_MHT = 4'd7,
    COND_ANOMALY = 4'd8,
    COND_MASS = 4'd9
  } cond_type_e;

  localparam int COND_TYPES = 10;

  typedef struct packed {
    logic                    enable;
    logic [ETA_W-1:0]        min_deta;
    logic [ETA_W-1:0]        eta_high;
    logic [ETA_W-1:0]        eta_low;
    logic                    score;
    logic                    hoe;
    logic                    iso;
    logic [COND_COUNT_W-1:0] count;
    cond_type_e              kind;
  } gl_cond_cfg_t;

  typedef struct packed {
    gl_cond_cfg_t            cfg;
    logic [GL_THR_W-1:0]     thr;
    logic [GL_MASS_W-1:0]    mass;
    logic [PRESCALE_W-1:0]   prescale;
  } gl_cond_t;

  typedef struct packed {
    logic [15:0]                               menu_id;
    logic [15:0]                               inst_menu_id;
    logic [WSUM_W-1:0]                         mht_jet_thr;
    logic [COSH_ROWS-1:0][COSH_W-1:0]          cosh;
    logic [COSH_ROWS-1:0][COSH_W-1:0]          sinh;
    gl_cond_t [GL_CONDS-1:0]                   cond;
  } gl_menu_t;

endpackage
