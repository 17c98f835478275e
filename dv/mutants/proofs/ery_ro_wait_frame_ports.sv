// Object wait and frame builder with plain ports

module ery_ro_wait_frame_ports
  import ery_pkg::*;
#(
    localparam int LINES = FRAME_BEATS / 2,
    localparam int LAT_SLOT_W = $clog2(LATBUF_XINGS),
    localparam int LAT_ADDR_W = $clog2(LATBUF_XINGS * LINES)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic        [     INSTANCE_W-1:0]   instance_id,
    input  sideband_t                           objects_sb,
    input  jet_t        [       OUT_JETS-1:0]   objects_jets,
    input  eg_t         [        OUT_EGS-1:0]   objects_egs,
    input  sideband_t                           sums_sb,
    input  sums_t                               sums_sums,
    input  oot_counts_t                         sums_oot,
    input  tau_t        [       OUT_TAUS-1:0]   taus,
    input  logic                                taus_valid,
    input  anomaly_t                            score,
    input  logic                                score_valid,
    input  sideband_t                           lrjets_sb,
    input  lrjet_t      [     OUT_LRJETS-1:0]   lrjets_jets,
    input  logic        [      LRM_SIDES-1:0]   lrjets_absent,
    input  logic        [               15:0]   shadow_menu_id,
    input  logic        [    OBJ_COUNT_W-1:0]   shadow_jet_count,
    input  logic        [    OBJ_COUNT_W-1:0]   shadow_eg_count,
    input  logic        [    OBJ_COUNT_W-1:0]   shadow_tau_count,
    input  logic        [    OBJ_COUNT_W-1:0]   shadow_lrj_count,
    output sideband_t                           objects_wait_sb,
    output sideband_t                           sums_wait_sb,
    output sums_t                               sums_wait_sums,
    output oot_counts_t                         sums_wait_oot,
    output logic                                trig_valid,
    output logic                                trig_sof,
    output logic        [         TRIG_W-1:0]   trig_data,
    output logic        [    OOT_COUNT_W-1:0]   oot_rejected,
    output logic        [      LRM_SIDES-1:0]   merge_absent,
    output logic                                anomaly_flag,
    output logic                                lat_we,
    output logic        [     LAT_ADDR_W-1:0]   lat_addr,
    output logic        [       2*TRIG_W-1:0]   lat_wdata,
    output logic                                lat_last,
    output logic        [     LAT_SLOT_W-1:0]   lat_slot,
    output logic                                switch_done,
    output logic        [               15:0]   active_menu_id
);

  ery_olr_if objects ();
  ery_sums_if sums ();
  ery_olr_if objects_wait ();
  ery_sums_if sums_wait ();
  ery_lrjet_if lrjets ();

  assign objects.sb = objects_sb;
  assign objects.jets = objects_jets;
  assign objects.egs = objects_egs;
  assign sums.sb = sums_sb;
  assign sums.sums = sums_sums;
  assign sums.oot = sums_oot;
  assign lrjets.sb = lrjets_sb;
  assign lrjets.jets = lrjets_jets;
  assign lrjets.absent = lrjets_absent;

  ery_ro_wait u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .objects_in(objects.dst),
      .sums_in(sums.dst),
      .objects_out(objects_wait.src),
      .sums_out(sums_wait.src)
  );

  assign objects_wait_sb = objects_wait.sb;
  assign sums_wait_sb = sums_wait.sb;
  assign sums_wait_sums = sums_wait.sums;
  assign sums_wait_oot = sums_wait.oot;

  ery_ro_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .objects(objects_wait.dst),
      .sums(sums_wait.dst),
      .taus(taus),
      .taus_valid(taus_valid),
      .score(score),
      .score_valid(score_valid),
      .lrjets(lrjets.dst),
      .shadow_menu_id(shadow_menu_id),
      .shadow_jet_count(shadow_jet_count),
      .shadow_eg_count(shadow_eg_count),
      .shadow_tau_count(shadow_tau_count),
      .shadow_lrj_count(shadow_lrj_count),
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

endmodule
