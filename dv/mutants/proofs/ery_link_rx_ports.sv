// Link receiver with plain ports

module ery_link_rx_ports
  import ery_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                bx_strobe,
    input  logic                                                bc0,
    input  logic       [     NUM_LINKS-1:0]                     link_valid,
    input  logic       [     NUM_LINKS-1:0]                     link_start,
    input  logic       [     NUM_LINKS-1:0][        LINK_W-1:0] link_data,
    input  logic       [        BCID_W-1:0]                     orbit_length,
    input  logic       [ ALIGN_DELAY_W-1:0]                     align_delay,
    input  logic       [     NUM_LINKS-1:0]                     link_enable,
    input  logic                                                resync,
    input  logic                                                realign,
    input  logic                                                menu_armed,
    output logic                                                menu_marker_sent,
    output logic                                                phase_locked,
    output logic                                                bcid_locked,
    output logic       [     NUM_LINKS-1:0]                     link_locked,
    output logic                                                xing_start,
    output logic       [         SEQ_W-1:0]                     xing_seq,
    output logic       [        BCID_W-1:0]                     xing_bcid,
    output logic       [     NUM_LINKS-1:0][LINK_ERR_KINDS-1:0] link_err,
    output logic                                                strobe_err,
    output logic                                                bc0_err,
    output sideband_t                                           raw_sb,
    output raw_tower_t [ROWS_PER_GROUP-1:0][      NUM_COLS-1:0] raw_rows,
    output group_timing_t                                       raw_timing
);

  ery_ctrl_if ctrl ();
  ery_raw_if raw ();

  assign ctrl.orbit_length = orbit_length;
  assign ctrl.align_delay  = align_delay;
  assign ctrl.link_enable  = link_enable;
  assign ctrl.resync       = resync;
  assign ctrl.realign      = realign;
  assign ctrl.menu_armed   = menu_armed;

  ery_link_rx u_link_rx (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .bc0(bc0),
      .link_valid(link_valid),
      .link_start(link_start),
      .link_data(link_data),
      .ctrl(ctrl.rx),
      .raw(raw.src)
  );

  assign menu_marker_sent = ctrl.menu_marker_sent;
  assign phase_locked     = ctrl.phase_locked;
  assign bcid_locked      = ctrl.bcid_locked;
  assign link_locked      = ctrl.link_locked;
  assign xing_seq         = ctrl.xing_seq;
  assign xing_bcid        = ctrl.xing_bcid;
  assign link_err         = ctrl.link_err;
  assign strobe_err       = ctrl.strobe_err;
  assign bc0_err          = ctrl.bc0_err;
  assign raw_sb           = raw.sb;
  assign raw_rows         = raw.rows;
  assign raw_timing       = raw.timing;

  // Register the crossing start so that the timer's tm_start stays unmatched
  always_ff @(posedge clk) begin
    xing_start <= ctrl.xing_start;
  end

endmodule
