// Global stage register map

package ery_gl_regs_pkg;

  // Identification
  localparam logic [31:0] GL_IDENT_VALUE = 32'h4552_5947;
  localparam logic [31:0] GL_VERSION_VALUE = 32'h0001_0200;

  // Control and status
  localparam logic [15:0] GL_REG_IDENT = 16'h0000;
  localparam logic [15:0] GL_REG_VERSION = 16'h0004;
  localparam logic [15:0] GL_REG_CTRL = 16'h0008;
  localparam logic [15:0] GL_REG_STATUS = 16'h000C;
  localparam logic [15:0] GL_REG_ORBIT_LENGTH = 16'h0014;
  localparam logic [15:0] GL_REG_FRAME_DELAY = 16'h0018;
  localparam logic [15:0] GL_REG_ACTIVE_MENU_ID = 16'h0030;

  localparam int GL_CTRL_RESYNC = 0;
  localparam int GL_CTRL_MENU_ARM = 2;
  localparam int GL_CTRL_COUNTER_CLEAR = 3;

  localparam int GL_STATUS_PHASE_LOCKED = 0;
  localparam int GL_STATUS_BCID_LOCKED = 1;
  localparam int GL_STATUS_MENU_ARMED = 2;
  localparam int GL_STATUS_MENU_IN_FLIGHT = 3;

  // Counters
  localparam logic [15:0] GL_REG_REQUEST_COUNT = 16'h0040;
  localparam logic [15:0] GL_REG_FRAMES_SKIPPED = 16'h0044;
  localparam logic [15:0] GL_REG_STROBE_ERRORS = 16'h0050;
  localparam logic [15:0] GL_REG_BC0_ERRORS = 16'h0054;
  localparam logic [15:0] GL_REG_INPUT_MISSED_BASE = 16'h0080;
  localparam logic [15:0] GL_REG_COND_PASSED_BASE = 16'h0100;
  localparam logic [15:0] GL_REG_COND_ACCEPTED_BASE = 16'h0180;

  // Shadow menu
  localparam logic [15:0] GL_REG_MENU_ID = 16'h0800;
  localparam logic [15:0] GL_REG_INST_MENU_ID = 16'h0804;
  localparam logic [15:0] GL_REG_MHT_JET_THR = 16'h0808;
  localparam logic [15:0] GL_REG_COSH_BASE = 16'h0900;
  localparam logic [15:0] GL_REG_SINH_BASE = 16'h0980;
  localparam logic [15:0] GL_REG_COND_BASE = 16'h0C00;
  localparam logic [15:0] GL_REG_COND_STRIDE = 16'h0010;
  localparam logic [15:0] GL_REG_COND_CFG = 16'h0000;
  localparam logic [15:0] GL_REG_COND_THR = 16'h0004;
  localparam logic [15:0] GL_REG_COND_MASS = 16'h0008;
  localparam logic [15:0] GL_REG_PRESCALE = 16'h000C;
  localparam logic [15:0] GL_MENU_FIRST = 16'h0800;
  localparam logic [15:0] GL_MENU_LAST = 16'h0DFF;

  // Condition word fields
  localparam int GL_COND_TYPE_LSB = 0;
  localparam int GL_COND_COUNT_LSB = 4;
  localparam int GL_COND_ISO_BIT = 6;
  localparam int GL_COND_HOE_BIT = 7;
  localparam int GL_COND_SCORE_BIT = 8;
  localparam int GL_COND_ETA_LOW_LSB = 10;
  localparam int GL_COND_ETA_HIGH_LSB = 15;
  localparam int GL_COND_MIN_DETA_LSB = 20;
  localparam int GL_COND_ENABLE_BIT = 31;

  // Reset values
  localparam logic [19:0] GL_COSH_RESET = 20'h01000;

endpackage
