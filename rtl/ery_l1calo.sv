// Erinys-JET Level-1 calorimeter trigger processor

module ery_l1calo
  import ery_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [INSTANCE_W-1:0] instance_id,

    // Crossing timing
    input logic bx_strobe,
    input logic bc0,

    // Tower links
    input logic [NUM_LINKS-1:0]             link_valid,
    input logic [NUM_LINKS-1:0]             link_start,
    input logic [NUM_LINKS-1:0][LINK_W-1:0] link_data,

    // Trigger output
    output logic              trig_valid,
    output logic              trig_sof,
    output logic [TRIG_W-1:0] trig_data,

    // Neighbour instances of the ring
    output logic [NB_W-1:0] nb_low_out,
    output logic [NB_W-1:0] nb_high_out,
    input  logic [NB_W-1:0] nb_low_in,
    input  logic [NB_W-1:0] nb_high_in,

    // Level-1 accept
    input  logic l1a,
    output logic busy,

    // Readout stream
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [AXIS_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast,

    // Configuration
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  // Unit connections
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
  ery_raw_if raw ();
  ery_cal_if cal ();
  ery_oot_if oot_counts ();
  ery_hood_if hood ();
  ery_win_if wsum ();
  ery_win_if jet_et ();
  ery_win_if cone ();
  ery_rho_if density ();
  ery_cand_if #(.ITEM_W(JET_W)) jet_cand ();
  ery_cand_if #(.ITEM_W(EG_W)) eg_cand ();
  ery_cand_if #(.ITEM_W(TAU_W)) tau_cand ();
  ery_sorted_if #(
      .K(JET_SORT_K),
      .ITEM_W(JET_W)
  ) jet_sorted ();
  ery_sorted_if #(
      .K(EG_SORT_K),
      .ITEM_W(EG_W)
  ) eg_sorted ();
  ery_sorted_if #(
      .K(TAU_SORT_K),
      .ITEM_W(TAU_W)
  ) tau_sorted ();
  ery_olr_if objects ();
  ery_lrpiece_if lrpieces ();
  ery_lrjet_if lrjets ();
  ery_sums_if energy_sums ();
  ery_score_if anomaly_score ();

  // Input path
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

  ery_tower_cal u_tower_cal (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu.unit),
      .raw  (raw.dst),
      .cal  (cal.src),
      .oot  (oot_counts.src)
  );

  ery_line_buf u_line_buf (
      .clk  (clk),
      .rst_n(rst_n),
      .cal  (cal.dst),
      .hood (hood.src)
  );

  // Window path
  ery_win_sum u_win_sum (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu.unit),
      .cal  (cal.dst),
      .wsum (wsum.src)
  );

  ery_pileup u_pileup (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu.unit),
      .cal(cal.dst),
      .wsum(wsum.dst),
      .jet_et(jet_et.src),
      .rho(density.src)
  );

  ery_seed u_seed (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .menu(menu.unit),
      .hood(hood.dst),
      .jet_et(jet_et.dst),
      .cand(jet_cand.src)
  );

  ery_egamma u_egamma (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .menu(menu.unit),
      .hood(hood.dst),
      .cand(eg_cand.src)
  );

  // Tau path
  ery_win_sum #(
      .CONE(1'b1)
  ) u_cone_sum (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu.unit),
      .cal  (cal.dst),
      .wsum (cone.src)
  );

  ery_tau u_tau (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .menu(menu.unit),
      .hood(hood.dst),
      .cone(cone.dst),
      .rho(density.dst),
      .cand(tau_cand.src)
  );

  // Sorting and overlap removal
  ery_sort #(
      .K(JET_SORT_K),
      .ITEM_W(JET_W)
  ) u_jet_sort (
      .clk(clk),
      .rst_n(rst_n),
      .cand(jet_cand.dst),
      .sorted(jet_sorted.src)
  );

  ery_sort #(
      .K(EG_SORT_K),
      .ITEM_W(EG_W)
  ) u_eg_sort (
      .clk(clk),
      .rst_n(rst_n),
      .cand(eg_cand.dst),
      .sorted(eg_sorted.src)
  );

  ery_sort #(
      .K(TAU_SORT_K),
      .ITEM_W(TAU_W)
  ) u_tau_sort (
      .clk(clk),
      .rst_n(rst_n),
      .cand(tau_cand.dst),
      .sorted(tau_sorted.src)
  );

  ery_olr u_olr (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu.unit),
      .jets(jet_sorted.dst),
      .egs(eg_sorted.dst),
      .table_access(table_access.owner),
      .objects(objects.src)
  );

  // Large-radius jets
  ery_lrjet u_lrjet (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu.unit),
      .objects(objects.dst),
      .pieces(lrpieces.src)
  );

  ery_lrmerge u_lrmerge (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .menu(menu.unit),
      .objects(objects.dst),
      .pieces(lrpieces.dst),
      .lrjets(lrjets.src),
      .nb_low_out(nb_low_out),
      .nb_high_out(nb_high_out),
      .nb_low_in(nb_low_in),
      .nb_high_in(nb_high_in)
  );

  // Energy sums
  ery_sums u_sums (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .menu(menu.unit),
      .cal(cal.dst),
      .oot(oot_counts.dst),
      .jets(jet_cand.dst),
      .sums(energy_sums.src)
  );

  // Anomaly score
  ery_anomaly u_anomaly (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu.unit),
      .cal(cal.dst),
      .weight_access(weight_access.owner),
      .score(anomaly_score.src)
  );

  // Frame, readout and registers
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
      .taus(tau_sorted.dst),
      .lrjets(lrjets.dst),
      .sums(energy_sums.dst),
      .score(anomaly_score.dst),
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
