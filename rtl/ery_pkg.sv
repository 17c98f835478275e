// Erinys-JET shared definitions

package ery_pkg;

  // Region geometry
  localparam int NUM_LINKS = 24;
  localparam int NUM_COLS = 24;
  localparam int NUM_ROWS = 32;
  localparam int HALO_COLS = 4;
  localparam int CORE_COLS = 16;
  localparam int CORE_COL_FIRST = HALO_COLS;
  localparam int ROWS_PER_GROUP = 4;
  localparam int NUM_GROUPS = NUM_ROWS / ROWS_PER_GROUP;
  localparam int HOOD_ROWS = 3 * ROWS_PER_GROUP;
  localparam int HOOD_ROW_CENTRE = ROWS_PER_GROUP;
  localparam int POSITIONS = ROWS_PER_GROUP * CORE_COLS;
  localparam int NUM_INSTANCES = 6;
  localparam int RING_PHI = NUM_INSTANCES * CORE_COLS;

  // Crossing timing
  localparam int XING_CYCLES = 10;
  localparam int PHASE_W = 4;
  localparam int GROUP_W = 3;
  localparam int BCID_W = 12;
  localparam int SEQ_W = 8;
  localparam int ORBIT_LENGTH_RESET = 3564;
  localparam int ORBIT_LENGTH_MIN = 16;
  localparam int INSTANCE_W = 3;

  // Link format
  localparam int LINK_W = 64;
  localparam int LINK_ID_W = 5;
  localparam int PAYLOAD_WORDS = 8;
  localparam int FRAME_WORDS = PAYLOAD_WORDS + 2;
  localparam int CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;
  localparam int HDR_BCID_LSB = 0;
  localparam int HDR_LINK_ID_LSB = 16;
  localparam int HDR_FLAGS_LSB = 24;
  localparam int HDR_FLAG_SOURCE_ERROR = 0;
  localparam int HDR_TIMING_LSB = 32;
  localparam int LINK_LAG_MAX = 6;

  // Alignment buffers
  localparam int SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int ALIGN_DELAY_W = 6;
  localparam int ALIGN_DELAY_MIN = 11;
  localparam int ALIGN_DELAY_MAX = 63;
  localparam int ALIGN_DELAY_RESET = 40;

  // Link error kinds
  typedef enum logic [2:0] {
    LINK_ERR_CRC      = 3'd0,
    LINK_ERR_BCID     = 3'd1,
    LINK_ERR_LINK_ID  = 3'd2,
    LINK_ERR_SOURCE   = 3'd3,
    LINK_ERR_FRAMING  = 3'd4,
    LINK_ERR_MISSING  = 3'd5,
    LINK_ERR_OVERFLOW = 3'd6
  } link_err_e;
  localparam int LINK_ERR_KINDS = 7;

  // Raw tower
  localparam int RAW_ET_W = 8;
  localparam int RAW_W = 2 * RAW_ET_W;
  localparam logic [RAW_ET_W-1:0] RAW_SATURATED = 8'hFF;

  typedef struct packed {
    logic [RAW_ET_W-1:0] had;
    logic [RAW_ET_W-1:0] em;
  } raw_tower_t;

  // Timing bit of every tower of a row group, set when its pulse was out of time
  typedef logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] group_timing_t;

  // Calibration constants
  localparam int GAIN_W = 11;
  localparam int GAIN_FRAC = 9;
  localparam int OFFSET_W = 14;
  localparam int CAL_EXACT_FRAC = 5;

  // Calibrated tower, 1/32 GeV
  localparam int CAL_ET_W = 13;
  localparam int TOWER_ET_W = CAL_ET_W + 1;
  localparam logic [CAL_ET_W-1:0] CAL_FULL_SCALE = '1;

  typedef struct packed {
    logic                pu_below;
    logic                sat;
    logic [CAL_ET_W-1:0] had;
    logic [CAL_ET_W-1:0] em;
  } cal_tower_t;

  // Exact tower ET x = e_EM + e_HAD, 1/1024 GeV, and its residual x - 32 (EM + HAD)
  localparam int TOWER_EXACT_W = TOWER_ET_W + CAL_EXACT_FRAC;
  localparam int CAL_RESIDUAL_W = CAL_EXACT_FRAC + 1;

  typedef logic signed [CAL_RESIDUAL_W-1:0] cal_residual_t;

  // Window sums and pileup
  localparam int WIN_MAX = 9;
  localparam int WIN_HALF_MAX = (WIN_MAX - 1) / 2;
  localparam int WSUM_W = 21;
  localparam int SIZE_CODE_W = 2;
  localparam int RECIP_FRAC = 20;
  localparam int RECIP_W = RECIP_FRAC + 1;
  localparam int RHO_FRAC = 8;
  localparam int ROW_BELOW_SUM_W = TOWER_ET_W + 4;
  localparam int ROW_EXACT_SUM_W = ROW_BELOW_SUM_W + CAL_EXACT_FRAC;
  localparam int WSUM_EXACT_W = WSUM_W + CAL_EXACT_FRAC;
  localparam int RHO_W = TOWER_ET_W + RHO_FRAC;
  localparam int COUNT_W = 5;

  // Positions
  localparam int ETA_W = 5;
  localparam int PHI_W = 4;
  localparam int POS_W = ETA_W + PHI_W;

  // Sort keys
  localparam int KEY_W = WSUM_W + POS_W;
  localparam int JET_SORT_K = 16;
  localparam int EG_SORT_K = 8;

  typedef struct packed {
    logic              sat;
    logic [ETA_W-1:0]  eta;
    logic [PHI_W-1:0]  phi;
    logic [WSUM_W-1:0] et;
    logic              valid;
  } jet_t;

  localparam int EG_ET_W = CAL_ET_W + 1;
  localparam int EG_CUT_W = 8;
  localparam int EG_CUT_SHIFT = 6;

  typedef struct packed {
    logic               sat;
    logic               hoe;
    logic               iso;
    logic [ETA_W-1:0]   eta;
    logic [PHI_W-1:0]   phi;
    logic [EG_ET_W-1:0] et;
    logic               valid;
  } eg_t;

  // Taus
  localparam int TAU_ET_W = 18;
  localparam int TAU_SORT_K = 4;
  localparam int TAU_CUT_W = 8;
  localparam int TAU_SHIFT_W = 3;
  localparam logic [SIZE_CODE_W-1:0] TAU_CONE_MIN = 2'd1;

  typedef struct packed {
    logic                sat;
    logic                iso;
    logic [ETA_W-1:0]    eta;
    logic [PHI_W-1:0]    phi;
    logic [TAU_ET_W-1:0] et;
    logic                valid;
  } tau_t;

  // Large-radius jets
  localparam int LRJ_SUM_W = 25;
  localparam int LRJ_ET_W = 17;
  localparam int LRJ_ET_SHIFT = 2;
  localparam int LRJ_SUBJETS_W = 4;
  localparam int LRJ_DETA_ENTRIES = NUM_ROWS;

  typedef struct packed {
    logic                     sat;
    logic [LRJ_SUBJETS_W-1:0] subjets;
    logic [ETA_W-1:0]         eta;
    logic [PHI_W-1:0]         phi;
    logic [LRJ_ET_W-1:0]      et;
    logic                     valid;
  } lrjet_t;

  localparam int JET_W = $bits(jet_t);
  localparam int EG_W = $bits(eg_t);
  localparam int TAU_W = $bits(tau_t);
  localparam int LRJET_W = $bits(lrjet_t);

  // Out-of-time rejection
  typedef enum logic [1:0] {
    OOT_OFF   = 2'd0,
    OOT_BELOW = 2'd1,
    OOT_ALL   = 2'd2
  } oot_mode_e;
  localparam int OOT_MODE_W = 2;
  localparam int OOT_GROUP_COUNT_W = $clog2(POSITIONS + 1);
  localparam int OOT_GROUP_ET_W = TOWER_ET_W + $clog2(POSITIONS);
  localparam int OOT_COUNT_W = $clog2(NUM_ROWS * CORE_COLS + 1);
  localparam int OOT_ET_W = TOWER_ET_W + $clog2(NUM_ROWS * CORE_COLS);

  // Core towers of one row group: flagged, rejected and the calibrated ET of the rejected
  typedef struct packed {
    logic [OOT_GROUP_ET_W-1:0]    rejected_et;
    logic [OOT_GROUP_COUNT_W-1:0] rejected;
    logic [OOT_GROUP_COUNT_W-1:0] flagged;
  } oot_group_t;

  // The same over the crossing
  typedef struct packed {
    logic [OOT_ET_W-1:0]    rejected_et;
    logic [OOT_COUNT_W-1:0] rejected;
    logic [OOT_COUNT_W-1:0] flagged;
  } oot_counts_t;

  // Register-file access to a one-port RAM: read the row, merge the word, write it back
  typedef enum logic [1:0] {
    RAM_ACCESS_IDLE,
    RAM_ACCESS_READ,
    RAM_ACCESS_WRITE,
    RAM_ACCESS_ACK
  } ram_access_e;

  // Overlap removal
  localparam int DR2_W = 9;
  localparam int DETA2_W = 8;
  localparam int DPHI2_W = 8;
  localparam int DETA_RAM_WORDS = 2 * NUM_ROWS;
  localparam int DETA_RAM_W = NUM_ROWS * DETA2_W;
  localparam int DETA_RAM_ADDR_W = 6;
  localparam int DETA_WORD_W = $clog2(DETA_RAM_W / 32);

  typedef logic [LRJ_DETA_ENTRIES-1:0][DETA2_W-1:0] lrj_deta2_t;
  localparam int OUT_JETS = 12;
  localparam int OUT_EGS = 8;
  localparam int OUT_TAUS = 4;
  localparam int OUT_LRJETS = 4;
  localparam int OBJ_COUNT_W = 4;

  // Jet merging across instance boundaries
  localparam int HALF_COLS = CORE_COLS / 2;
  localparam int LRM_REACH = 8;
  localparam int LRM_SUM_W = LRJ_SUM_W + 1;
  localparam int LRM_SUBJETS_MAX = 2 ** LRJ_SUBJETS_W - 1;
  localparam int LRM_CHECK_W = 16;
  localparam logic [LRM_CHECK_W-1:0] LRM_CHECK_POLY = 16'h1021;
  localparam logic [LRM_CHECK_W-1:0] LRM_CHECK_INIT = 16'hFFFF;
  localparam int LRM_SIDES = 2;
  localparam int SIDE_LOW = 0;
  localparam int SIDE_HIGH = 1;

  typedef enum logic [1:0] {
    PIECE_NONE   = 2'd0,
    PIECE_SEED   = 2'd1,
    PIECE_SUBJET = 2'd2
  } piece_kind_e;

  // Piece of one jet after the local rule: its members' sum, count and saturation
  typedef struct packed {
    logic                     sat;
    logic [LRJ_SUBJETS_W-1:0] subjets;
    logic [LRJ_SUM_W-1:0]     sum;
    piece_kind_e              kind;
  } piece_t;

  // Local entry of one jet rank, from ery_lrjet to ery_lrmerge
  typedef struct packed {
    piece_t piece;
    jet_t   jet;
  } lrpiece_t;

  // Neighbour word, one port of the ring
  typedef enum logic {
    NB_JETS   = 1'b0,
    NB_PIECES = 1'b1
  } nb_kind_e;

  localparam int NB_SLOT_W = 32;

  typedef struct packed {
    logic [OUT_JETS-1:0][NB_SLOT_W-1:0] slots;
    logic [1:0]                               zero;
    logic [LRM_CHECK_W-1:0]                   check;
    logic [BCID_W-1:0]                        bcid;
    nb_kind_e                                 kind;
    logic                                     valid;
  } nb_word_t;

  localparam int NB_W = $bits(nb_word_t);

  // Anomaly score: 32 regions of 4 x 4 core towers, 8 eta by 4 phi, a region row per group
  localparam int ANOMALY_REGION_SIDE = 4;
  localparam int ANOMALY_REGIONS_PER_GROUP = CORE_COLS / ANOMALY_REGION_SIDE;
  localparam int ANOMALY_REGIONS = NUM_GROUPS * ANOMALY_REGIONS_PER_GROUP;
  localparam int ANOMALY_REGION_SUM_W = TOWER_ET_W + 4;
  localparam int ANOMALY_REGION_SHIFT = 4;
  localparam int ANOMALY_REGION_W = 10;
  localparam logic [ANOMALY_REGION_W-1:0] ANOMALY_REGION_MAX = '1;

  // Anomaly network: 16 hidden units, 8-bit signed weights, menu shifts
  localparam int ANOMALY_HIDDEN = 16;
  localparam int ANOMALY_WEIGHT_W = 8;
  localparam int ANOMALY_BIAS_W = 20;
  localparam int ANOMALY_OFFSET_W = 20;
  localparam int ANOMALY_SHIFT_W = 4;
  localparam int ANOMALY_HIDDEN_W = 8;
  localparam int ANOMALY_LAYER1_W = 24;
  localparam int ANOMALY_LAYER2_W = 21;
  localparam int ANOMALY_SCORE_W = 16;

  // Weight RAM: two banks of one row per region row, the 64 weights of its four regions
  localparam int ANOMALY_RAM_WORDS = 2 * NUM_GROUPS;
  localparam int ANOMALY_RAM_W = ANOMALY_REGIONS_PER_GROUP * ANOMALY_HIDDEN * ANOMALY_WEIGHT_W;
  localparam int ANOMALY_RAM_ADDR_W = $clog2(ANOMALY_RAM_WORDS);
  localparam int ANOMALY_ROW_WORDS = ANOMALY_RAM_W / 32;
  localparam int ANOMALY_WORD_W = $clog2(ANOMALY_ROW_WORDS);

  // Score of one crossing, as placed in beat 9 bits 81:64
  typedef struct packed {
    logic                       sat;
    logic                       flag;
    logic [ANOMALY_SCORE_W-1:0] score;
  } anomaly_t;

  localparam int ANOMALY_T_W = $bits(anomaly_t);

  // Energy sums
  localparam int SUM_ET_W = 23;
  localparam int SUM_HT_W = 30;
  localparam int SUM_XY_W = 24;
  localparam int TRIG_COEF_W = 16;
  localparam int TRIG_COEF_FRAC = 15;
  localparam int COL_SUM_W = TOWER_ET_W + ETA_W;

  typedef struct packed {
    logic                       ey_sat;
    logic signed [SUM_XY_W-1:0] ey;
    logic                       ex_sat;
    logic signed [SUM_XY_W-1:0] ex;
    logic                       ht_sat;
    logic [SUM_HT_W-1:0]        ht;
    logic                       et_sat;
    logic [SUM_ET_W-1:0]        et;
  } sums_t;

  // Crossing sideband, carried with every stream beat
  typedef struct packed {
    logic                 bcid_locked;
    logic                 menu_switch;
    logic [NUM_LINKS-1:0] bad_links;
    logic [SEQ_W-1:0]     seq;
    logic [BCID_W-1:0]    bcid;
    logic [GROUP_W-1:0]   group;
    logic                 valid;
  } sideband_t;

  // Menu
  typedef struct packed {
    logic [OFFSET_W-1:0] had_offset;
    logic [GAIN_W-1:0]   had_gain;
    logic [OFFSET_W-1:0] em_offset;
    logic [GAIN_W-1:0]   em_gain;
  } cal_row_t;

  typedef struct packed {
    logic [15:0]                       menu_id;
    // jets
    logic [SIZE_CODE_W-1:0]            jet_size;
    logic                              pu_enable;
    logic [TOWER_ET_W-1:0]             jet_seed_thr;
    logic [WSUM_W-1:0]                 jet_thr;
    logic [TOWER_ET_W-1:0]             pu_thr;
    // e/gamma
    logic [CAL_ET_W-1:0]               eg_seed_thr;
    logic [EG_ET_W-1:0]                eg_thr;
    logic [EG_CUT_W-1:0]               eg_hoe_cut;
    logic [EG_CUT_W-1:0]               eg_iso_cut;
    // taus
    logic [TOWER_ET_W-1:0]             tau_seed_thr;
    logic [TAU_ET_W-1:0]               tau_thr;
    logic [SIZE_CODE_W-1:0]            tau_cone;
    logic                              tau_pu_enable;
    logic                              tau_iso_only;
    logic [TAU_CUT_W-1:0]              tau_iso_cut;
    logic [TAU_SHIFT_W-1:0]            tau_iso_shift;
    // overlap removal
    logic                              olr_enable;
    logic                              olr_jet_priority;
    logic                              olr_qual_et;
    logic                              olr_qual_iso;
    logic                              olr_qual_hoe;
    logic [EG_ET_W-1:0]                olr_eg_min_et;
    logic [DR2_W-1:0]                  olr_cut;
    logic                              olr_bank;
    logic [CORE_COLS-1:0][DPHI2_W-1:0] dphi2;
    // large-radius jets
    logic [WSUM_W-1:0]                 lrj_subjet_thr;
    logic [WSUM_W-1:0]                 lrj_seed_thr;
    logic [WSUM_W-1:0]                 lrj_thr;
    logic [DR2_W-1:0]                  lrj_cut;
    lrj_deta2_t                        lrj_deta2;
    logic                              lrj_merge;
    // frame
    logic [OBJ_COUNT_W-1:0]            jet_count;
    logic [OBJ_COUNT_W-1:0]            eg_count;
    logic [OBJ_COUNT_W-1:0]            tau_count;
    logic [OBJ_COUNT_W-1:0]            lrj_count;
    // sums
    logic [TOWER_ET_W-1:0]             sum_tower_thr;
    logic [WSUM_W-1:0]                 ht_thr;
    // out-of-time rejection
    logic [OOT_MODE_W-1:0]             oot_mode;
    logic [TOWER_ET_W-1:0]             oot_thr;
    // anomaly score
    logic                                                 anomaly_enable;
    logic                                                 anomaly_bank;
    logic [ANOMALY_SHIFT_W-1:0]                           anomaly_shift1;
    logic [ANOMALY_SHIFT_W-1:0]                           anomaly_shift2;
    logic [ANOMALY_SCORE_W-1:0]                           anomaly_thr;
    logic [ANOMALY_OFFSET_W-1:0]                          anomaly_offset;
    logic [ANOMALY_HIDDEN-1:0][ANOMALY_BIAS_W-1:0]        anomaly_bias;
    logic [ANOMALY_HIDDEN-1:0][ANOMALY_WEIGHT_W-1:0]      anomaly_out_weight;
    // calibration
    cal_row_t [NUM_ROWS-1:0]           cal;
    logic [NUM_COLS-1:0][NUM_ROWS-1:0] hot_mask;
  } menu_t;

  // Menu reset value: unit gains, full object counts, 5 x 5 cone, everything else zero
  localparam logic [GAIN_W-1:0] GAIN_ONE = 11'd512;

  function automatic menu_t menu_reset_value();
    menu_t menu;
    menu = '0;
    menu.jet_count = OBJ_COUNT_W'(OUT_JETS);
    menu.eg_count = OBJ_COUNT_W'(OUT_EGS);
    menu.tau_count = OBJ_COUNT_W'(OUT_TAUS);
    menu.lrj_count = OBJ_COUNT_W'(OUT_LRJETS);
    menu.tau_cone = TAU_CONE_MIN;
    for (int row = 0; row < NUM_ROWS; row++) begin
      menu.cal[row].em_gain  = GAIN_ONE;
      menu.cal[row].had_gain = GAIN_ONE;
    end
    return menu;
  endfunction

  localparam menu_t MENU_RESET = menu_reset_value();

  // Trigger frame
  localparam int TRIG_W = 128;
  localparam int FRAME_BEATS = 10;
  localparam int OBJ_SLOT_W = 32;
  localparam int SLOTS_PER_BEAT = TRIG_W / OBJ_SLOT_W;
  localparam int BEAT_HEADER = 0;
  localparam int BEAT_JETS = 1;
  localparam int BEAT_EGS = 4;
  localparam int BEAT_SUMS = 6;
  localparam int BEAT_TAUS = 7;
  localparam int BEAT_LRJETS = 8;
  localparam int BEAT_MONITOR = 9;

  // Readout
  localparam int AXIS_W = 64;
  localparam int EVENT_WORDS = 1 + FRAME_BEATS * TRIG_W / AXIS_W;
  localparam int LATBUF_XINGS = 128;
  localparam int L1_LATENCY_W = 7;
  localparam int L1_LATENCY_MIN = 20;
  localparam int L1_LATENCY_MAX = 120;
  localparam int L1_LATENCY_RESET = 100;
  localparam int DERAND_EVENTS = 8;
  localparam int BUSY_THRESHOLD_RESET = 2;
  localparam int LINK_COUNTER_W = 16;
  localparam int COUNTER_W = 32;

  // APB
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;

  // Pipeline depths, in cycles
  localparam int LINK_RX_READ_DEPTH = 2;
  localparam int TOWER_CAL_DEPTH = 3;
  // Out-of-time counts of a row group after its calibrated beat
  localparam int OOT_COUNT_DEPTH = 2;
  localparam int LINE_BUF_DEPTH = 2;
  localparam int WIN_SUM_DEPTH = 4;
  localparam int PILEUP_DEPTH = 1;
  localparam int SEED_DEPTH = 12;
  localparam int EGAMMA_DEPTH = 2;
  localparam int TAU_DEPTH = 6;
  // Wait of the sorted e/gamma list for the jet list of its crossing, in ery_olr
  localparam int EG_LIST_WAIT = SEED_DEPTH - EGAMMA_DEPTH;
  localparam int SORT_DEPTH = 16;
  localparam int OLR_DEPTH = 16;
  localparam int FRAME_DEPTH = 2;
  // Large-radius path after the objects of a crossing: the local entries of ery_lrjet, then
  // the list of ery_lrmerge
  localparam int LRJET_DEPTH = 6;
  localparam int LRMERGE_DEPTH = 11;
  // Neighbour words on the output ports, cycles after the objects reach ery_lrmerge
  localparam int NB_JETS_STAGE = 1;
  localparam int NB_PIECES_STAGE = LRJET_DEPTH + 1;
  // Wait of the objects and sums in ery_readout for the large-radius list. The frame builder
  // selects beat 8 in the cycle after the list arrives.
  localparam int FRAME_WAIT = LRJET_DEPTH + LRMERGE_DEPTH - BEAT_LRJETS;
  // Wait of the sorted tau list for the objects of its crossing, and the lists it holds
  localparam int TAU_LIST_WAIT = SEED_DEPTH + OLR_DEPTH - TAU_DEPTH + FRAME_WAIT;
  localparam int TAU_HOLD_DEPTH = 8;
  localparam int SUMS_DEPTH = LINE_BUF_DEPTH + SEED_DEPTH + SORT_DEPTH + OLR_DEPTH;
  // Anomaly score after the last group of its crossing on the calibrated stream, its wait for
  // the objects of its crossing in the readout, and the scores held there
  localparam int ANOMALY_DEPTH = 16;
  localparam int ANOMALY_WAIT = LINE_BUF_DEPTH + SEED_DEPTH + SORT_DEPTH + OLR_DEPTH + FRAME_WAIT
                              - ANOMALY_DEPTH;
  localparam int ANOMALY_HOLD_DEPTH = 8;
  localparam int FRAME_OFFSET = LINK_RX_READ_DEPTH + TOWER_CAL_DEPTH + LINE_BUF_DEPTH
                              + SEED_DEPTH + (NUM_GROUPS - 1) + SORT_DEPTH + OLR_DEPTH
                              + FRAME_WAIT + FRAME_DEPTH;
  localparam int LATENCY = FRAME_OFFSET + (ALIGN_DELAY_MIN - PAYLOAD_WORDS);

endpackage
