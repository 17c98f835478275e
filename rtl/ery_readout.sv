// Frame, readout and registers

module ery_readout
  import ery_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [INSTANCE_W-1:0] instance_id,

    // Unit connections
    ery_ctrl_if.regs       ctrl,
    ery_menu_if.regs       menu,
    ery_ram_access_if.regs table_access,
    ery_ram_access_if.regs weight_access,
    ery_raw_if.dst         raw,
    ery_olr_if.dst         objects,
    ery_sorted_if.dst      taus,
    ery_lrjet_if.dst       lrjets,
    ery_sums_if.dst        sums,
    ery_score_if.dst       score,

    // Trigger output
    output logic              trig_valid,
    output logic              trig_sof,
    output logic [TRIG_W-1:0] trig_data,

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
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes carry no meaning for this slave
    input  logic [           2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  localparam int LINES = FRAME_BEATS / 2;
  localparam int LAT_SLOT_W = $clog2(LATBUF_XINGS);
  localparam int LAT_ADDR_W = $clog2(LATBUF_XINGS * LINES);
  localparam int LINE_W = 2 * TRIG_W;
  localparam int LINE_INDEX_W = $clog2(LINES);
  localparam int EVENT_W = $clog2(DERAND_EVENTS);
  localparam int BUSY_THR_W = $clog2(DERAND_EVENTS + 1);
  localparam int SPY_INDEX_W = $clog2(ery_regs_pkg::SPY_WORDS);

  // Settings and commands
  logic [BCID_W-1:0] orbit_length;
  logic [ALIGN_DELAY_W-1:0] align_delay;
  logic [NUM_LINKS-1:0] link_enable;
  logic resync;
  logic realign;
  logic menu_armed;
  menu_t shadow;
  logic [L1_LATENCY_W-1:0] l1_latency;
  logic [BUSY_THR_W-1:0] busy_threshold;
  logic counter_clear;

  // Menu switch
  logic switch_done;
  logic [15:0] active_menu_id;

  // Objects and sums of the crossing at the frame builder
  ery_olr_if objects_wait ();
  ery_sums_if sums_wait ();

  // Tau list and anomaly score of the crossing at the frame builder
  tau_t [OUT_TAUS-1:0] tau_items;
  tau_t [OUT_TAUS-1:0] tau_list;
  logic tau_list_valid;
  anomaly_t score_held;
  logic score_found;

  // Latency buffer
  logic lat_we;
  logic [LAT_ADDR_W-1:0] lat_addr;
  logic [LINE_W-1:0] lat_wdata;
  logic lat_last;
  logic [LAT_SLOT_W-1:0] lat_slot;
  logic copy_valid;
  logic [EVENT_W-1:0] copy_event;
  logic [LAT_ADDR_W-1:0] copy_base;
  logic [LAT_SLOT_W-1:0] copy_slot;
  logic copy_take;
  logic line_we;
  logic [EVENT_W-1:0] line_event;
  logic [LINE_INDEX_W-1:0] line_index;
  logic [LINE_W-1:0] line_data;

  // Counter events and counts
  logic l1a_received;
  logic l1a_dropped;
  logic event_sent;
  logic busy_cycle;
  logic [OOT_COUNT_W-1:0] oot_rejected;
  logic [LRM_SIDES-1:0] merge_absent;
  logic anomaly_flag;
  logic [LINK_ERR_KINDS-1:0][NUM_LINKS-1:0][LINK_COUNTER_W-1:0] link_err_count;
  logic [COUNTER_W-1:0] strobe_err_count;
  logic [COUNTER_W-1:0] bc0_err_count;
  logic [COUNTER_W-1:0] l1a_count;
  logic [COUNTER_W-1:0] l1a_dropped_count;
  logic [COUNTER_W-1:0] event_count;
  logic [COUNTER_W-1:0] busy_cycle_count;
  logic [COUNTER_W-1:0] oot_rejected_count;
  logic [COUNTER_W-1:0] merge_low_absent_count;
  logic [COUNTER_W-1:0] merge_high_absent_count;
  logic [COUNTER_W-1:0] anomaly_count;

  // Tower spy
  logic [BCID_W-1:0] spy_bcid;
  logic spy_arm;
  logic spy_armed;
  logic spy_done;
  logic spy_rd_req;
  logic [SPY_INDEX_W-1:0] spy_rd_index;
  logic spy_rd_valid;
  logic [APB_DATA_W-1:0] spy_rd_data;

  // Drive the unit connections
  assign ctrl.orbit_length = orbit_length;
  assign ctrl.align_delay = align_delay;
  assign ctrl.link_enable = link_enable;
  assign ctrl.resync = resync;
  assign ctrl.realign = realign;
  assign ctrl.menu_armed = menu_armed;
  assign menu.shadow = shadow;

  ery_ro_regfile u_regfile (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .orbit_length(orbit_length),
      .align_delay(align_delay),
      .link_enable(link_enable),
      .resync(resync),
      .realign(realign),
      .menu_armed(menu_armed),
      .menu_marker_sent(ctrl.menu_marker_sent),
      .phase_locked(ctrl.phase_locked),
      .bcid_locked(ctrl.bcid_locked),
      .link_locked(ctrl.link_locked),
      .shadow(shadow),
      .switch_done(switch_done),
      .active_menu_id(active_menu_id),
      .l1_latency(l1_latency),
      .busy_threshold(busy_threshold),
      .counter_clear(counter_clear),
      .busy(busy),
      .link_err_count(link_err_count),
      .strobe_err_count(strobe_err_count),
      .bc0_err_count(bc0_err_count),
      .l1a_count(l1a_count),
      .l1a_dropped_count(l1a_dropped_count),
      .event_count(event_count),
      .busy_cycle_count(busy_cycle_count),
      .oot_rejected_count(oot_rejected_count),
      .merge_low_absent_count(merge_low_absent_count),
      .merge_high_absent_count(merge_high_absent_count),
      .anomaly_count(anomaly_count),
      .spy_bcid(spy_bcid),
      .spy_arm(spy_arm),
      .spy_armed(spy_armed),
      .spy_done(spy_done),
      .spy_rd_req(spy_rd_req),
      .spy_rd_index(spy_rd_index),
      .spy_rd_valid(spy_rd_valid),
      .spy_rd_data(spy_rd_data),
      .table_access(table_access),
      .weight_access(weight_access)
  );

  ery_ro_counters u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .clear(counter_clear),
      .link_err(ctrl.link_err),
      .strobe_err(ctrl.strobe_err),
      .bc0_err(ctrl.bc0_err),
      .l1a_received(l1a_received),
      .l1a_dropped(l1a_dropped),
      .event_sent(event_sent),
      .busy_cycle(busy_cycle),
      .oot_rejected(oot_rejected),
      .merge_absent(merge_absent),
      .anomaly_flag(anomaly_flag),
      .link_err_count(link_err_count),
      .strobe_err_count(strobe_err_count),
      .bc0_err_count(bc0_err_count),
      .l1a_count(l1a_count),
      .l1a_dropped_count(l1a_dropped_count),
      .event_count(event_count),
      .busy_cycle_count(busy_cycle_count),
      .oot_rejected_count(oot_rejected_count),
      .merge_low_absent_count(merge_low_absent_count),
      .merge_high_absent_count(merge_high_absent_count),
      .anomaly_count(anomaly_count)
  );

  ery_ro_wait u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .objects_in(objects),
      .sums_in(sums),
      .objects_out(objects_wait.src),
      .sums_out(sums_wait.src)
  );

  // Keep the tau slots that the frame sends
  always_comb begin
    for (int slot = 0; slot < OUT_TAUS; slot++) begin
      tau_items[slot] = tau_t'(taus.item[slot][TAU_W-1:0]);
    end
  end

  ery_ro_hold #(
      .WIDTH($bits(tau_items)),
      .DEPTH(TAU_HOLD_DEPTH),
      .WAIT (TAU_LIST_WAIT)
  ) u_tau_hold (
      .clk(clk),
      .rst_n(rst_n),
      .store(taus.sb.valid),
      .store_tag(taus.sb.seq),
      .store_data(tau_items),
      .take(objects_wait.sb.valid),
      .take_tag(objects_wait.sb.seq),
      .data(tau_list),
      .found(tau_list_valid)
  );

  ery_ro_hold #(
      .WIDTH(ANOMALY_T_W),
      .DEPTH(ANOMALY_HOLD_DEPTH),
      .WAIT (ANOMALY_WAIT)
  ) u_score_hold (
      .clk(clk),
      .rst_n(rst_n),
      .store(score.sb.valid),
      .store_tag(score.sb.seq),
      .store_data(score.result),
      .take(objects_wait.sb.valid),
      .take_tag(objects_wait.sb.seq),
      .data(score_held),
      .found(score_found)
  );

  ery_ro_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .objects(objects_wait.dst),
      .sums(sums_wait.dst),
      .taus(tau_list),
      .taus_valid(tau_list_valid),
      .score(score_held),
      .score_valid(score_found),
      .lrjets(lrjets),
      .shadow_menu_id(shadow.menu_id),
      .shadow_jet_count(shadow.jet_count),
      .shadow_eg_count(shadow.eg_count),
      .shadow_tau_count(shadow.tau_count),
      .shadow_lrj_count(shadow.lrj_count),
      .trig_valid(trig_valid),
      .trig_sof(trig_sof),
      .trig_data(trig_data),
      .oot_rejected(oot_rejected),
      .merge_absent(merge_absent),
      .anomaly_flag(anomaly_flag),
      .lat_we(lat_we),
      .lat_addr(lat_addr),
      .lat_wdata(lat_wdata),
      .lat_last(lat_last),
      .lat_slot(lat_slot),
      .switch_done(switch_done),
      .active_menu_id(active_menu_id)
  );

  ery_ro_latbuf u_latbuf (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(lat_we),
      .wr_addr(lat_addr),
      .wr_data(lat_wdata),
      .wr_last(lat_last),
      .wr_slot(lat_slot),
      .copy_valid(copy_valid),
      .copy_event(copy_event),
      .copy_base(copy_base),
      .copy_slot(copy_slot),
      .copy_take(copy_take),
      .line_we(line_we),
      .line_event(line_event),
      .line_index(line_index),
      .line_data(line_data)
  );

  ery_ro_derand u_derand (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .l1a(l1a),
      .phase_locked(ctrl.phase_locked),
      .xing_start(ctrl.xing_start),
      .xing_seq(ctrl.xing_seq),
      .l1_latency(l1_latency),
      .busy_threshold(busy_threshold),
      .l1a_count(l1a_count),
      .copy_valid(copy_valid),
      .copy_event(copy_event),
      .copy_base(copy_base),
      .copy_slot(copy_slot),
      .copy_take(copy_take),
      .line_we(line_we),
      .line_event(line_event),
      .line_index(line_index),
      .line_data(line_data),
      .busy(busy),
      .l1a_received(l1a_received),
      .l1a_dropped(l1a_dropped),
      .event_sent(event_sent),
      .busy_cycle(busy_cycle),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast)
  );

  ery_ro_spy u_spy (
      .clk(clk),
      .rst_n(rst_n),
      .raw(raw),
      .spy_bcid(spy_bcid),
      .spy_arm(spy_arm),
      .spy_armed(spy_armed),
      .spy_done(spy_done),
      .rd_req(spy_rd_req),
      .rd_index(spy_rd_index),
      .rd_valid(spy_rd_valid),
      .rd_data(spy_rd_data)
  );

endmodule
