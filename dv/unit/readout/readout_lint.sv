// Lint top for the readout with its unit connections as ports

module readout_lint
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [INSTANCE_W-1:0] instance_id,
    input logic menu_marker_sent,
    input logic phase_locked,
    input logic bcid_locked,
    input logic [NUM_LINKS-1:0] link_locked,
    input logic xing_start,
    input logic [SEQ_W-1:0] xing_seq,
    input logic [BCID_W-1:0] xing_bcid,
    input logic [NUM_LINKS-1:0][LINK_ERR_KINDS-1:0] link_err,
    input logic strobe_err,
    input logic bc0_err,
    output logic [BCID_W-1:0] orbit_length,
    output logic [ALIGN_DELAY_W-1:0] align_delay,
    output logic [NUM_LINKS-1:0] link_enable,
    output logic resync,
    output logic realign,
    output logic menu_armed,
    output menu_t shadow,
    output logic req,
    output logic write,
    output logic bank,
    output logic [ETA_W-1:0] row,
    output logic [2:0] word,
    output logic [APB_DATA_W-1:0] wdata,
    output logic [APB_STRB_W-1:0] wstrb,
    input logic ack,
    input logic [APB_DATA_W-1:0] rdata,
    input logic active_bank,
    output logic weight_req,
    output logic weight_write,
    output logic weight_bank,
    output logic [GROUP_W-1:0] weight_row,
    output logic [ANOMALY_WORD_W-1:0] weight_word,
    output logic [APB_DATA_W-1:0] weight_wdata,
    output logic [APB_STRB_W-1:0] weight_wstrb,
    input logic weight_ack,
    input logic [APB_DATA_W-1:0] weight_rdata,
    input logic weight_active_bank,
    input sideband_t score_sb,
    input anomaly_t score_result,
    input sideband_t raw_sb,
    input raw_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] raw_rows,
    input group_timing_t raw_timing,
    input sideband_t obj_sb,
    input jet_t [OUT_JETS-1:0] jets,
    input eg_t [OUT_EGS-1:0] egs,
    input sideband_t taus_sb,
    input logic [TAU_SORT_K-1:0][KEY_W-1:0] taus_key,
    input logic [TAU_SORT_K-1:0][TAU_W-1:0] taus_item,
    input sideband_t lrj_sb,
    input lrjet_t [OUT_LRJETS-1:0] lrj_jets,
    input logic [LRM_SIDES-1:0] lrj_absent,
    input sideband_t sums_sb,
    input sums_t sums_in,
    input oot_counts_t oot_in,
    output logic trig_valid,
    output logic trig_sof,
    output logic [TRIG_W-1:0] trig_data,
    input logic l1a,
    output logic busy,
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [AXIS_W-1:0] m_axis_tdata,
    output logic m_axis_tlast,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr
);
  ery_ctrl_if ctrl ();
  ery_menu_if menu ();
  ery_ram_access_if #(
      .ROW_INDEX_W (ETA_W),
      .WORD_INDEX_W(DETA_WORD_W)
  ) table_access ();
  ery_ram_access_if #(
      .ROW_INDEX_W (GROUP_W),
      .WORD_INDEX_W(ANOMALY_WORD_W)
  ) weight_access ();
  ery_score_if score ();
  ery_raw_if raw ();
  ery_olr_if objects ();
  ery_lrjet_if lrjets ();
  ery_sums_if sums ();
  ery_sorted_if #(
      .K(TAU_SORT_K),
      .ITEM_W(TAU_W)
  ) taus ();

  assign ctrl.menu_marker_sent = menu_marker_sent;
  assign ctrl.phase_locked = phase_locked;
  assign ctrl.bcid_locked = bcid_locked;
  assign ctrl.link_locked = link_locked;
  assign ctrl.xing_start = xing_start;
  assign ctrl.xing_seq = xing_seq;
  assign ctrl.xing_bcid = xing_bcid;
  assign ctrl.link_err = link_err;
  assign ctrl.strobe_err = strobe_err;
  assign ctrl.bc0_err = bc0_err;
  assign orbit_length = ctrl.orbit_length;
  assign align_delay = ctrl.align_delay;
  assign link_enable = ctrl.link_enable;
  assign resync = ctrl.resync;
  assign realign = ctrl.realign;
  assign menu_armed = ctrl.menu_armed;
  assign shadow = menu.shadow;
  assign req = table_access.req;
  assign write = table_access.write;
  assign bank = table_access.bank;
  assign row = table_access.row;
  assign word = table_access.word;
  assign wdata = table_access.wdata;
  assign wstrb = table_access.wstrb;
  assign table_access.ack = ack;
  assign table_access.rdata = rdata;
  assign table_access.active_bank = active_bank;
  assign weight_req = weight_access.req;
  assign weight_write = weight_access.write;
  assign weight_bank = weight_access.bank;
  assign weight_row = weight_access.row;
  assign weight_word = weight_access.word;
  assign weight_wdata = weight_access.wdata;
  assign weight_wstrb = weight_access.wstrb;
  assign weight_access.ack = weight_ack;
  assign weight_access.rdata = weight_rdata;
  assign weight_access.active_bank = weight_active_bank;
  assign score.sb = score_sb;
  assign score.result = score_result;
  assign raw.sb = raw_sb;
  assign raw.rows = raw_rows;
  assign raw.timing = raw_timing;
  assign objects.sb = obj_sb;
  assign objects.jets = jets;
  assign objects.egs = egs;
  assign taus.sb = taus_sb;
  assign taus.key = taus_key;
  assign taus.item = taus_item;
  assign lrjets.sb = lrj_sb;
  assign lrjets.jets = lrj_jets;
  assign lrjets.absent = lrj_absent;
  assign sums.sb = sums_sb;
  assign sums.sums = sums_in;
  assign sums.oot = oot_in;

  ery_readout u_readout (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .ctrl(ctrl.regs),
      .menu(menu.regs),
      .table_access(table_access.regs),
      .weight_access(weight_access.regs),
      .raw(raw.dst),
      .objects(objects.dst),
      .taus(taus.dst),
      .lrjets(lrjets.dst),
      .sums(sums.dst),
      .score(score.dst),
      .trig_valid(trig_valid),
      .trig_sof(trig_sof),
      .trig_data(trig_data),
      .l1a(l1a),
      .busy(busy),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );
endmodule
