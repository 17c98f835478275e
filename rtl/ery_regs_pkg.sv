// Erinys-JET register map

package ery_regs_pkg;

  localparam logic [31:0] IDENT_VALUE = 32'h4552_5931;
  localparam logic [31:0] VERSION_VALUE = 32'h0002_0400;

  // Block registers
  localparam logic [15:0] REG_IDENT = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_INSTANCE = 16'h0010;
  localparam logic [15:0] REG_ORBIT_LENGTH = 16'h0014;
  localparam logic [15:0] REG_ALIGN_DELAY = 16'h0018;
  localparam logic [15:0] REG_LINK_ENABLE = 16'h001C;
  localparam logic [15:0] REG_LINK_LOCKED = 16'h0020;
  localparam logic [15:0] REG_L1_LATENCY = 16'h0024;
  localparam logic [15:0] REG_BUSY_THRESHOLD = 16'h0028;
  localparam logic [15:0] REG_SPY_BCID = 16'h002C;
  localparam logic [15:0] REG_ACTIVE_MENU_ID = 16'h0030;

  // CTRL command bits, write 1 to act
  localparam int CTRL_RESYNC = 0;
  localparam int CTRL_REALIGN = 1;
  localparam int CTRL_MENU_ARM = 2;
  localparam int CTRL_COUNTER_CLEAR = 3;
  localparam int CTRL_SPY_ARM = 4;

  // STATUS bits
  localparam int STATUS_PHASE_LOCKED = 0;
  localparam int STATUS_BCID_LOCKED = 1;
  localparam int STATUS_MENU_ARMED = 2;
  localparam int STATUS_MENU_IN_FLIGHT = 3;
  localparam int STATUS_SPY_ARMED = 4;
  localparam int STATUS_SPY_DONE = 5;
  localparam int STATUS_BUSY = 6;

  // Block counters
  localparam logic [15:0] REG_L1A_COUNT = 16'h0040;
  localparam logic [15:0] REG_EVENT_COUNT = 16'h0044;
  localparam logic [15:0] REG_BUSY_CYCLES = 16'h0048;
  localparam logic [15:0] REG_L1A_DROPPED = 16'h004C;
  localparam logic [15:0] REG_STROBE_ERRORS = 16'h0050;
  localparam logic [15:0] REG_BC0_ERRORS = 16'h0054;
  localparam logic [15:0] REG_OOT_REJECTED = 16'h0058;
  localparam logic [15:0] REG_MERGE_LOW_ABSENT = 16'h005C;
  localparam logic [15:0] REG_MERGE_HIGH_ABSENT = 16'h0060;
  localparam logic [15:0] REG_ANOMALY_COUNT = 16'h0064;

  // Link error counters, one block of 24 words per kind
  localparam logic [15:0] REG_LINK_ERR_BASE = 16'h0100;
  localparam logic [15:0] REG_LINK_ERR_KIND_STRIDE = 16'h0080;

  // Shadow menu
  localparam logic [15:0] REG_MENU_ID = 16'h0800;
  localparam logic [15:0] REG_JET_CFG = 16'h0804;
  localparam logic [15:0] REG_JET_SEED_THR = 16'h0808;
  localparam logic [15:0] REG_JET_THR = 16'h080C;
  localparam logic [15:0] REG_PU_THR = 16'h0810;
  localparam logic [15:0] REG_EG_SEED_THR = 16'h0814;
  localparam logic [15:0] REG_EG_THR = 16'h0818;
  localparam logic [15:0] REG_EG_CUTS = 16'h081C;
  localparam logic [15:0] REG_OLR_CFG = 16'h0820;
  localparam logic [15:0] REG_OLR_CUT = 16'h0824;
  localparam logic [15:0] REG_OLR_EG_MIN_ET = 16'h0828;
  localparam logic [15:0] REG_OBJ_COUNTS = 16'h082C;
  localparam logic [15:0] REG_SUM_TOWER_THR = 16'h0830;
  localparam logic [15:0] REG_HT_THR = 16'h0834;
  localparam logic [15:0] REG_DPHI_BASE = 16'h0840;
  localparam logic [15:0] REG_TAU_CFG = 16'h0880;
  localparam logic [15:0] REG_TAU_SEED_THR = 16'h0884;
  localparam logic [15:0] REG_TAU_THR = 16'h0888;
  localparam logic [15:0] REG_TAU_ISO = 16'h088C;
  localparam logic [15:0] REG_LRJ_SUBJET_THR = 16'h0890;
  localparam logic [15:0] REG_LRJ_SEED_THR = 16'h0894;
  localparam logic [15:0] REG_LRJ_THR = 16'h0898;
  localparam logic [15:0] REG_LRJ_CUT = 16'h089C;
  localparam logic [15:0] REG_LRJ_DETA_BASE = 16'h08A0;
  localparam logic [15:0] REG_OOT_CFG = 16'h08C0;
  localparam logic [15:0] REG_OOT_THR = 16'h08C4;
  localparam logic [15:0] REG_LRJ_MERGE = 16'h08C8;
  localparam logic [15:0] REG_ANOMALY_CFG = 16'h08CC;
  localparam logic [15:0] REG_ANOMALY_THR = 16'h08D0;
  localparam logic [15:0] REG_ANOMALY_OFFSET = 16'h08D4;
  localparam logic [15:0] REG_CAL_BASE = 16'h0900;
  localparam logic [15:0] REG_HOT_MASK_BASE = 16'h0A00;
  localparam logic [15:0] REG_ANOMALY_BIAS_BASE = 16'h0A60;
  localparam logic [15:0] REG_ANOMALY_OUT_BASE = 16'h0AA0;

  // JET_CFG fields
  localparam int JET_CFG_SIZE_LSB = 0;
  localparam int JET_CFG_PU_ENABLE = 8;

  // EG_CUTS fields
  localparam int EG_CUTS_HOE_LSB = 0;
  localparam int EG_CUTS_ISO_LSB = 8;

  // OLR_CFG fields
  localparam int OLR_CFG_ENABLE = 0;
  localparam int OLR_CFG_JET_PRIORITY = 1;
  localparam int OLR_CFG_QUAL_ET = 2;
  localparam int OLR_CFG_QUAL_ISO = 3;
  localparam int OLR_CFG_QUAL_HOE = 4;
  localparam int OLR_CFG_BANK = 8;

  // OBJ_COUNTS fields
  localparam int OBJ_COUNTS_JETS_LSB = 0;
  localparam int OBJ_COUNTS_EGS_LSB = 4;
  localparam int OBJ_COUNTS_TAUS_LSB = 8;
  localparam int OBJ_COUNTS_LRJETS_LSB = 12;

  // TAU_CFG fields
  localparam int TAU_CFG_CONE_LSB = 0;
  localparam int TAU_CFG_PU_ENABLE = 8;
  localparam int TAU_CFG_ISO_ONLY = 9;

  // TAU_ISO fields
  localparam int TAU_ISO_CUT_LSB = 0;
  localparam int TAU_ISO_SHIFT_LSB = 8;

  // OOT_CFG fields
  localparam int OOT_CFG_MODE_LSB = 0;

  // ANOMALY_CFG fields
  localparam int ANOMALY_CFG_ENABLE = 0;
  localparam int ANOMALY_CFG_BANK = 4;
  localparam int ANOMALY_CFG_SHIFT1_LSB = 8;
  localparam int ANOMALY_CFG_SHIFT2_LSB = 12;

  // CAL word fields, EM at row offset 0 and hadronic at 4
  localparam int CAL_GAIN_LSB = 0;
  localparam int CAL_OFFSET_LSB = 16;

  // RAM windows
  localparam logic [15:0] REG_DETA_BASE = 16'h1000;
  localparam logic [15:0] REG_DETA_BANK_STRIDE = 16'h0400;
  localparam logic [15:0] REG_SPY_BASE = 16'h2000;
  localparam logic [15:0] REG_ANOMALY_W_BASE = 16'h3000;
  localparam logic [15:0] REG_ANOMALY_W_BANK_STRIDE = 16'h0200;
  localparam logic [15:0] REG_ANOMALY_W_ROW_STRIDE = 16'h0040;
  localparam int SPY_TOWER_WORDS = 384;
  localparam int SPY_TIMING_WORDS = 24;
  localparam int SPY_WORDS = SPY_TOWER_WORDS + SPY_TIMING_WORDS;

endpackage
