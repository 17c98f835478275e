// Trigger frame builder

module ery_ro_frame
  import ery_pkg::*;
#(
    localparam int LINES = FRAME_BEATS / 2,
    localparam int LAT_SLOT_W = $clog2(LATBUF_XINGS),
    localparam int LAT_ADDR_W = $clog2(LATBUF_XINGS * LINES),
    localparam int BEAT_W = $clog2(FRAME_BEATS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [INSTANCE_W-1:0] instance_id,

    // Crossing results
    ery_olr_if.dst  objects,
    ery_sums_if.dst sums,

    // Tau list of the crossing that the objects bring
    input tau_t [OUT_TAUS-1:0] taus,
    input logic                taus_valid,

    // Anomaly score of the crossing that the objects bring
    input anomaly_t score,
    input logic     score_valid,

    // Large-radius list, LRJ_LIST_LAG cycles after the objects of its crossing
    ery_lrjet_if.dst lrjets,

    // Shadow menu fields used here
    input logic [           15:0] shadow_menu_id,
    input logic [OBJ_COUNT_W-1:0] shadow_jet_count,
    input logic [OBJ_COUNT_W-1:0] shadow_eg_count,
    input logic [OBJ_COUNT_W-1:0] shadow_tau_count,
    input logic [OBJ_COUNT_W-1:0] shadow_lrj_count,

    // Trigger output
    output logic              trig_valid,
    output logic              trig_sof,
    output logic [TRIG_W-1:0] trig_data,

    // Rejected towers and absent sides of the frame whose beat 9 is on trig_data
    output logic [OOT_COUNT_W-1:0] oot_rejected,
    output logic [  LRM_SIDES-1:0] merge_absent,
    output logic                   anomaly_flag,

    // Latency buffer write, two beats a line
    output logic                  lat_we,
    output logic [LAT_ADDR_W-1:0] lat_addr,
    output logic [  2*TRIG_W-1:0] lat_wdata,
    output logic                  lat_last,
    output logic [LAT_SLOT_W-1:0] lat_slot,

    // Menu switch
    output logic        switch_done,
    output logic [15:0] active_menu_id
);

  localparam int FRAME_BCID_LSB = 0;
  localparam int FRAME_INSTANCE_LSB = 12;
  localparam int FRAME_MENU_ID_LSB = 16;
  localparam int FRAME_BAD_LINKS_LSB = 32;
  localparam int FRAME_BCID_LOCKED = 56;
  localparam int FRAME_MENU_SWITCH = 57;
  localparam int FRAME_ANOMALY_FLAG = 58;
  localparam int FRAME_NO_SCORE = 59;
  localparam int FRAME_JETS_LSB = 64;
  localparam int FRAME_EGS_LSB = 68;
  localparam int FRAME_SEQ_LSB = 72;
  localparam int FRAME_TAUS_LSB = 80;
  localparam int FRAME_OOT_FLAGGED_LSB = 0;
  localparam int FRAME_OOT_REJECTED_LSB = 16;
  localparam int FRAME_OOT_ET_LSB = 32;
  localparam int FRAME_SCORE_LSB = 64;
  localparam int FRAME_SCORE_FLAG = FRAME_SCORE_LSB + ANOMALY_SCORE_W;
  localparam int FRAME_ABSENT_LSB = 96;
  localparam int SUM_LANE_SAT = OBJ_SLOT_W - 1;
  localparam int SUM_XY_EXT_W = OBJ_SLOT_W - 1;
  localparam int MENU_ID_W = 16;
  localparam int LRJ_LIST_LAG = LRJET_DEPTH + LRMERGE_DEPTH - FRAME_WAIT;

  // The list is held in the cycle it arrives and shown from the next one. A list in the cycle of
  // the objects would be taken for an earlier crossing.
  if (LRJ_LIST_LAG < 1 || LRJ_LIST_LAG > BEAT_LRJETS) begin : g_late_lrjets
    $error(
        "the large-radius list comes %0d cycles after the objects, outside 1 to beat %0d",
        LRJ_LIST_LAG,
        BEAT_LRJETS
    );
  end

  // The rejected count is taken from the last beat on the output
  if (BEAT_MONITOR != FRAME_BEATS - 1) begin : g_monitor_not_last
    $error("BEAT_MONITOR (%0d) is not the last beat of the frame", BEAT_MONITOR);
  end

  // Active copies of the menu fields
  logic [MENU_ID_W-1:0] frame_menu_id;
  logic [OBJ_COUNT_W-1:0] jet_count;
  logic [OBJ_COUNT_W-1:0] eg_count;
  logic [OBJ_COUNT_W-1:0] tau_count;
  logic [OBJ_COUNT_W-1:0] lrj_count;
  logic [MENU_ID_W-1:0] use_menu_id;
  logic [OBJ_COUNT_W-1:0] use_jet_count;
  logic [OBJ_COUNT_W-1:0] use_eg_count;
  logic [OBJ_COUNT_W-1:0] use_tau_count;
  logic [OBJ_COUNT_W-1:0] use_lrj_count;

  // Crossing held for its beats
  jet_t [OUT_JETS-1:0] hold_jets;
  eg_t [OUT_EGS-1:0] hold_egs;
  tau_t [OUT_TAUS-1:0] hold_taus;
  sums_t hold_sums;
  sums_t last_sums;
  oot_counts_t hold_oot;
  oot_counts_t last_oot;
  logic [BCID_W-1:0] hold_bcid;
  logic [SEQ_W-1:0] hold_seq;
  logic [NUM_LINKS-1:0] hold_bad_links;
  logic hold_bcid_locked;
  logic hold_switch;
  logic [MENU_ID_W-1:0] hold_menu_id;
  anomaly_t hold_score;
  logic hold_no_score;

  // Large-radius list of the crossing, with its count, absent sides and tag
  lrjet_t [OUT_LRJETS-1:0] hold_lrjets;
  logic [LRM_SIDES-1:0] hold_absent;
  logic [OBJ_COUNT_W-1:0] hold_lrj_count;
  // verilator lint_off UNUSEDSIGNAL
  // The tag is read only by the bound checker
  logic [SEQ_W-1:0] hold_lrj_tag;
  // verilator lint_on UNUSEDSIGNAL

  // Beat sequencing
  logic building;
  logic [BEAT_W-1:0] beat_index;
  logic [TRIG_W-1:0] beat;
  logic [OBJ_COUNT_W-1:0] jets_sent;
  logic [OBJ_COUNT_W-1:0] egs_sent;
  logic [OBJ_COUNT_W-1:0] taus_sent;
  logic out_switch;
  logic out_last;

  // Take the new menu on the marker
  assign use_menu_id   = objects.sb.menu_switch ? shadow_menu_id : frame_menu_id;
  assign use_jet_count = objects.sb.menu_switch ? shadow_jet_count : jet_count;
  assign use_eg_count  = objects.sb.menu_switch ? shadow_eg_count : eg_count;
  assign use_tau_count = objects.sb.menu_switch ? shadow_tau_count : tau_count;
  assign use_lrj_count = objects.sb.menu_switch ? shadow_lrj_count : lrj_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_menu_id <= MENU_RESET.menu_id;
      jet_count     <= MENU_RESET.jet_count;
      eg_count      <= MENU_RESET.eg_count;
      tau_count     <= MENU_RESET.tau_count;
      lrj_count     <= MENU_RESET.lrj_count;
    end else if (objects.sb.valid) begin
      frame_menu_id <= use_menu_id;
      jet_count     <= use_jet_count;
      eg_count      <= use_eg_count;
      tau_count     <= use_tau_count;
      lrj_count     <= use_lrj_count;
    end
  end

  // Keep the sums until the objects come
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_sums <= '0;
      last_oot  <= '0;
    end else if (sums.sb.valid) begin
      last_sums <= sums.sums;
      last_oot  <= sums.oot;
    end
  end

  // Latch the crossing, slots past the menu's counts cleared
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_jets        <= '0;
      hold_egs         <= '0;
      hold_taus        <= '0;
      hold_sums        <= '0;
      hold_oot         <= '0;
      hold_bcid        <= '0;
      hold_seq         <= '0;
      hold_bad_links   <= '0;
      hold_bcid_locked <= 1'b0;
      hold_switch      <= 1'b0;
      hold_menu_id     <= '0;
      hold_score       <= '0;
      hold_no_score    <= 1'b0;
    end else if (objects.sb.valid) begin
      for (int slot = 0; slot < OUT_JETS; slot++) begin
        hold_jets[slot] <= slot < use_jet_count ? objects.jets[slot] : '0;
      end
      for (int slot = 0; slot < OUT_EGS; slot++) begin
        hold_egs[slot] <= slot < use_eg_count ? objects.egs[slot] : '0;
      end
      for (int slot = 0; slot < OUT_TAUS; slot++) begin
        hold_taus[slot] <= taus_valid && slot < use_tau_count ? taus[slot] : '0;
      end
      hold_sums        <= sums.sb.valid ? sums.sums : last_sums;
      hold_oot         <= sums.sb.valid ? sums.oot : last_oot;
      hold_bcid        <= objects.sb.bcid;
      hold_seq         <= objects.sb.seq;
      hold_bad_links   <= objects.sb.bad_links;
      hold_bcid_locked <= objects.sb.bcid_locked;
      hold_switch      <= objects.sb.menu_switch;
      hold_menu_id     <= use_menu_id;
      hold_score       <= score_valid ? score : '0;
      hold_no_score    <= !score_valid;
    end
  end

  // Hold the large-radius list, slots past the crossing's count cleared
  // The objects of a new crossing clear the list before their own arrives. A list in the same
  // cycle as those objects is of an earlier crossing, so it is not held.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_lrjets    <= '0;
      hold_lrj_count <= '0;
      hold_absent    <= '0;
      hold_lrj_tag   <= '0;
    end else if (objects.sb.valid) begin
      hold_lrjets    <= '0;
      hold_lrj_count <= use_lrj_count;
      hold_absent    <= '0;
    end else if (lrjets.sb.valid) begin
      for (int slot = 0; slot < OUT_LRJETS; slot++) begin
        hold_lrjets[slot] <= slot < hold_lrj_count ? lrjets.jets[slot] : '0;
      end
      hold_absent  <= lrjets.absent;
      hold_lrj_tag <= lrjets.sb.seq;
    end
  end

  // Count the objects sent
  always_comb begin
    jets_sent = '0;
    egs_sent  = '0;
    taus_sent = '0;
    for (int slot = 0; slot < OUT_JETS; slot++) begin
      jets_sent = jets_sent + OBJ_COUNT_W'(hold_jets[slot].valid);
    end
    for (int slot = 0; slot < OUT_EGS; slot++) begin
      egs_sent = egs_sent + OBJ_COUNT_W'(hold_egs[slot].valid);
    end
    for (int slot = 0; slot < OUT_TAUS; slot++) begin
      taus_sent = taus_sent + OBJ_COUNT_W'(hold_taus[slot].valid);
    end
  end

  // Select the beat
  always_comb begin
    beat = '0;
    case (beat_index)
      BEAT_W'(BEAT_HEADER): begin
        beat[FRAME_BCID_LSB+:BCID_W] = hold_bcid;
        beat[FRAME_INSTANCE_LSB+:INSTANCE_W] = instance_id;
        beat[FRAME_MENU_ID_LSB+:MENU_ID_W] = hold_menu_id;
        beat[FRAME_BAD_LINKS_LSB+:NUM_LINKS] = hold_bad_links;
        beat[FRAME_BCID_LOCKED] = hold_bcid_locked;
        beat[FRAME_MENU_SWITCH] = hold_switch;
        beat[FRAME_ANOMALY_FLAG] = hold_score.flag;
        beat[FRAME_NO_SCORE] = hold_no_score;
        beat[FRAME_JETS_LSB+:OBJ_COUNT_W] = jets_sent;
        beat[FRAME_EGS_LSB+:OBJ_COUNT_W] = egs_sent;
        beat[FRAME_SEQ_LSB+:SEQ_W] = hold_seq;
        beat[FRAME_TAUS_LSB+:OBJ_COUNT_W] = taus_sent;
      end
      BEAT_W'(BEAT_SUMS): begin
        beat[0*OBJ_SLOT_W+:SUM_ET_W] = hold_sums.et;
        beat[0*OBJ_SLOT_W+SUM_LANE_SAT] = hold_sums.et_sat;
        beat[1*OBJ_SLOT_W+:SUM_HT_W] = hold_sums.ht;
        beat[1*OBJ_SLOT_W+SUM_LANE_SAT] = hold_sums.ht_sat;
        beat[2*OBJ_SLOT_W+:SUM_XY_EXT_W] = {
          {(SUM_XY_EXT_W - SUM_XY_W) {hold_sums.ex[SUM_XY_W-1]}}, hold_sums.ex
        };
        beat[2*OBJ_SLOT_W+SUM_LANE_SAT] = hold_sums.ex_sat;
        beat[3*OBJ_SLOT_W+:SUM_XY_EXT_W] = {
          {(SUM_XY_EXT_W - SUM_XY_W) {hold_sums.ey[SUM_XY_W-1]}}, hold_sums.ey
        };
        beat[3*OBJ_SLOT_W+SUM_LANE_SAT] = hold_sums.ey_sat;
      end
      BEAT_W'(BEAT_MONITOR): begin
        beat[FRAME_OOT_FLAGGED_LSB+:OOT_COUNT_W] = hold_oot.flagged;
        beat[FRAME_OOT_REJECTED_LSB+:OOT_COUNT_W] = hold_oot.rejected;
        beat[FRAME_OOT_ET_LSB+:OOT_ET_W] = hold_oot.rejected_et;
        beat[FRAME_SCORE_LSB+:ANOMALY_T_W] = hold_score;
        beat[FRAME_ABSENT_LSB+SIDE_LOW] = hold_absent[SIDE_LOW];
        beat[FRAME_ABSENT_LSB+SIDE_HIGH] = hold_absent[SIDE_HIGH];
      end
      default: begin
        for (int lane = 0; lane < SLOTS_PER_BEAT; lane++) begin
          for (int jet_beat = 0; jet_beat < OUT_JETS / SLOTS_PER_BEAT; jet_beat++) begin
            if (beat_index == BEAT_W'(BEAT_JETS + jet_beat)) begin
              beat[OBJ_SLOT_W*lane+:OBJ_SLOT_W] = OBJ_SLOT_W'(hold_jets[SLOTS_PER_BEAT*jet_beat+lane]);
            end
          end
          for (int eg_beat = 0; eg_beat < OUT_EGS / SLOTS_PER_BEAT; eg_beat++) begin
            if (beat_index == BEAT_W'(BEAT_EGS + eg_beat)) begin
              beat[OBJ_SLOT_W*lane+:OBJ_SLOT_W] = OBJ_SLOT_W'(hold_egs[SLOTS_PER_BEAT*eg_beat+lane]);
            end
          end
        end
        for (int slot = 0; slot < OUT_TAUS; slot++) begin
          if (beat_index == BEAT_W'(BEAT_TAUS)) begin
            beat[OBJ_SLOT_W*slot+:OBJ_SLOT_W] = OBJ_SLOT_W'(hold_taus[slot]);
          end
        end
        for (int slot = 0; slot < OUT_LRJETS; slot++) begin
          if (beat_index == BEAT_W'(BEAT_LRJETS)) begin
            beat[OBJ_SLOT_W*slot+:OBJ_SLOT_W] = OBJ_SLOT_W'(hold_lrjets[slot]);
          end
        end
      end
    endcase
  end

  // Step through the beats, restarting on every crossing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      building   <= 1'b0;
      beat_index <= '0;
    end else if (objects.sb.valid) begin
      building   <= 1'b1;
      beat_index <= '0;
    end else if (building) begin
      building   <= beat_index != BEAT_W'(FRAME_BEATS - 1);
      beat_index <= beat_index + 1'b1;
    end
  end

  // Drive the trigger output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trig_valid <= 1'b0;
      trig_sof   <= 1'b0;
      trig_data  <= '0;
      out_switch <= 1'b0;
      out_last   <= 1'b0;
    end else begin
      trig_valid <= building;
      trig_sof   <= building && beat_index == '0;
      trig_data  <= building ? beat : '0;
      out_last   <= building && beat_index == BEAT_W'(FRAME_BEATS - 1);
      if (building && beat_index == '0) begin
        out_switch <= hold_switch;
      end
    end
  end

  // Count the rejected towers, absent sides and flag as beat 9 leaves
  assign oot_rejected = out_last ? trig_data[FRAME_OOT_REJECTED_LSB+:OOT_COUNT_W] : '0;
  assign merge_absent = out_last ? trig_data[FRAME_ABSENT_LSB+:LRM_SIDES] : '0;
  assign anomaly_flag = out_last && trig_data[FRAME_SCORE_FLAG];

  // Write each odd beat with the one before it
  assign lat_we = building && beat_index[0];
  assign lat_wdata = {beat, trig_data};
  assign lat_last = beat_index == BEAT_W'(FRAME_BEATS - 1);
  assign lat_slot = hold_seq[LAT_SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lat_addr <= '0;
    end else if (objects.sb.valid) begin
      lat_addr <= LAT_ADDR_W'(objects.sb.seq[LAT_SLOT_W-1:0]) * LAT_ADDR_W'(LINES);
    end else if (lat_we) begin
      lat_addr <= lat_addr + 1'b1;
    end
  end

  // End the switch when its frame leaves or is cut short
  assign switch_done = trig_valid && out_switch && (out_last || (building && beat_index == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_menu_id <= MENU_RESET.menu_id;
    end else if (switch_done) begin
      active_menu_id <= frame_menu_id;
    end
  end

endmodule
