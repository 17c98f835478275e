// Test plan cover points

// Window sizes in use
module ery_win_sum_cov
  import ery_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   valid,
    input logic [SIZE_CODE_W-1:0] size
);

  window_n3 :
  cover property (@(posedge clk) disable iff (!rst_n) valid && size == SIZE_CODE_W'(0));
  window_n5 :
  cover property (@(posedge clk) disable iff (!rst_n) valid && size == SIZE_CODE_W'(1));
  window_n7 :
  cover property (@(posedge clk) disable iff (!rst_n) valid && size == SIZE_CODE_W'(2));
  window_n9 :
  cover property (@(posedge clk) disable iff (!rst_n) valid && size == SIZE_CODE_W'(3));

endmodule

bind ery_win_sum ery_win_sum_cov u_win_sum_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cal.sb.valid),
    .size (size_now)
);

// Out-of-time rejection
module ery_tower_cal_cov
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input sideband_t raw_sb,
    input group_timing_t raw_timing,
    input logic [NUM_COLS-1:0][NUM_ROWS-1:0] hot_now,
    input logic menu_load,
    input logic [OOT_MODE_W-1:0] oot_mode_now,
    input logic [OOT_MODE_W-1:0] active_oot_mode,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0][CAL_ET_W+CAL_EXACT_FRAC-1:0] em_exact,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0][CAL_ET_W+CAL_EXACT_FRAC-1:0] had_exact,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] sat_exact,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] flagged_exact,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rejected_next,
    input logic [OOT_MODE_W-1:0] oot_mode_exact,
    input logic [TOWER_ET_W-1:0] oot_thr_exact,
    input logic [TOWER_ET_W-1:0] pu_thr_exact
);

  logic flagged_any;
  logic rejected_any;
  logic kept_on_threshold;
  logic saturated_kept;
  logic halo_rejected;
  logic hot_timing;

  // Fold the towers of the beat
  always_comb begin
    flagged_any = |flagged_exact;
    rejected_any = |rejected_next;
    kept_on_threshold = 1'b0;
    saturated_kept = 1'b0;
    halo_rejected = 1'b0;
    hot_timing = 1'b0;
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        if (flagged_exact[row][col] && !sat_exact[row][col] && !rejected_next[row][col]
            && int'(em_exact[row][col]) + int'(had_exact[row][col]) == 32 * int'(oot_thr_exact))
          kept_on_threshold = 1'b1;
        if (flagged_exact[row][col] && sat_exact[row][col] && !rejected_next[row][col])
          saturated_kept = 1'b1;
        if (rejected_next[row][col] && (col < CORE_COL_FIRST || col >= CORE_COL_FIRST + CORE_COLS))
          halo_rejected = 1'b1;
        if (raw_sb.valid && raw_timing[row][col] && hot_now[col][{raw_sb.group, 2'(row)}])
          hot_timing = 1'b1;
      end
    end
  end

  oot_off_kept :
  cover property (@(posedge clk) disable iff (!rst_n) flagged_any && oot_mode_exact == OOT_OFF);
  oot_below_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) rejected_any && oot_mode_exact == OOT_BELOW);
  oot_below_kept_on_threshold :
  cover property (@(posedge clk) disable iff (!rst_n)
    kept_on_threshold && oot_mode_exact == OOT_BELOW);
  oot_all_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) rejected_any && oot_mode_exact == OOT_ALL);
  oot_saturated_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
    saturated_kept && (oot_mode_exact == OOT_BELOW || oot_mode_exact == OOT_ALL));
  oot_hot_timing :
  cover property (@(posedge clk) disable iff (!rst_n) hot_timing);
  oot_rejected_pu_thr :
  cover property (@(posedge clk) disable iff (!rst_n) rejected_any && pu_thr_exact != '0);
  oot_halo_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) halo_rejected);
  oot_mode_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
    menu_load && oot_mode_now != active_oot_mode);

endmodule

bind ery_tower_cal ery_tower_cal_cov u_tower_cal_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .raw_sb         (raw.sb),
    .raw_timing     (raw.timing),
    .hot_now        (hot_now),
    .menu_load      (menu_load),
    .oot_mode_now   (oot_mode_now),
    .active_oot_mode(active_oot_mode),
    .em_exact       (em_exact),
    .had_exact      (had_exact),
    .sat_exact      (sat_exact),
    .flagged_exact  (flagged_exact),
    .rejected_next  (rejected_next),
    .oot_mode_exact (oot_mode_exact),
    .oot_thr_exact  (oot_thr_exact),
    .pu_thr_exact   (pu_thr_exact)
);

// Link error kinds
module ery_link_rx_cov
  import ery_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [NUM_LINKS-1:0][LINK_ERR_KINDS-1:0] link_err
);

  logic [LINK_ERR_KINDS-1:0] kind_seen;

  // Fold the links of each kind
  always_comb begin
    kind_seen = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      kind_seen |= link_err[link];
    end
  end

  link_err_crc :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[LINK_ERR_CRC]);
  link_err_bcid :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[LINK_ERR_BCID]);
  link_err_link_id :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[LINK_ERR_LINK_ID]);
  link_err_source :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[LINK_ERR_SOURCE]);
  link_err_framing :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[LINK_ERR_FRAMING]);
  link_err_missing :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[LINK_ERR_MISSING]);
  link_err_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[LINK_ERR_OVERFLOW]);

endmodule

bind ery_link_rx ery_link_rx_cov u_link_rx_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .link_err(ctrl.link_err)
);

// Timing bits on good and bad links
module ery_link_timing_cov
  import ery_pkg::*;
#(
    localparam int WORD_W = $clog2(PAYLOAD_WORDS),
    localparam int ADDR_W = SLOT_W + WORD_W
) (
    input logic clk,
    input logic rst_n,
    input logic [ALIGN_DELAY_W-1:0] align_delay,
    input logic [NUM_LINKS-1:0] link_valid,
    input logic [NUM_LINKS-1:0] link_start,
    input logic [NUM_LINKS-1:0][LINK_W-1:0] link_data,
    input logic [NUM_LINKS-1:0] wr_en,
    input logic [NUM_LINKS-1:0][ADDR_W-1:0] wr_addr,
    input logic read_start,
    input logic [SLOT_W-1:0] read_slot,
    input logic [NUM_LINKS-1:0] read_good,
    input sideband_t sb,
    input group_timing_t timing
);

  logic [NUM_LINKS-1:0] good_timing;
  logic [NUM_LINKS-1:0] bad_timing;

  // Fold the rows of each good link
  always_comb begin
    good_timing = '0;
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      good_timing |= timing[row] & ~sb.bad_links;
    end
  end

  // Mark slots written by a frame whose header had timing bits set
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    logic [NUM_ROWS-1:0] header_timing_q;
    logic [   SLOTS-1:0] fresh_q;
    logic                frame_write;

    assign frame_write = wr_en[link] && wr_addr[link][WORD_W-1:0] == '0;

    always_ff @(posedge clk) begin
      if (link_valid[link] && link_start[link]) begin
        header_timing_q <= link_data[link][HDR_TIMING_LSB+:NUM_ROWS];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fresh_q <= '0;
      end else begin
        if (read_start) begin
          fresh_q[read_slot] <= 1'b0;
        end
        if (frame_write) begin
          fresh_q[wr_addr[link][ADDR_W-1:WORD_W]] <= |header_timing_q;
        end
      end
    end

    assign bad_timing[link] = read_start && !read_good[link] && fresh_q[read_slot];
  end

  link_timing_good_delay_max :
  cover property (@(posedge clk) disable iff (!rst_n)
    sb.valid && align_delay == ALIGN_DELAY_W'(ALIGN_DELAY_MAX) && good_timing != '0);
  link_timing_bad_link :
  cover property (@(posedge clk) disable iff (!rst_n) bad_timing != '0);

endmodule

bind ery_link_rx ery_link_timing_cov u_link_timing_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .align_delay(ctrl.align_delay),
    .link_valid (link_valid),
    .link_start (link_start),
    .link_data  (link_data),
    .wr_en      (wr_en),
    .wr_addr    (wr_addr),
    .read_start (u_read.accept),
    .read_slot  (rd_slot),
    .read_good  (rd_good),
    .sb         (raw.sb),
    .timing     (raw.timing)
);

// Fully equal row seeded by instance 0
module ery_seed_cov
  import ery_pkg::*;
(
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    instance_zero,
    input logic [ROWS_PER_GROUP-1:0]                               row_equal,
    input logic [ROWS_PER_GROUP-1:0][NUM_COLS-1:0][TOWER_ET_W-1:0] centre_rows
);

  logic equal_row;

  // Ignore empty rows, which are equal everywhere
  always_comb begin
    equal_row = 1'b0;
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      equal_row |= row_equal[row] && centre_rows[row][0] != '0;
    end
  end

  seed_equal_row_instance0 :
  cover property (@(posedge clk) disable iff (!rst_n) instance_zero && equal_row);

endmodule

bind ery_seed ery_seed_cov u_seed_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .instance_zero(instance_zero),
    .row_equal    (row_equal),
    .centre_rows  (tower_et[HOOD_ROW_CENTRE+ROWS_PER_GROUP-1:HOOD_ROW_CENTRE])
);

// Tau cone sizes, isolation and ring pileup
module ery_tau_cov
  import ery_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [   SIZE_CODE_W-1:0]             ring_cone,
    input logic                                  ring_enable,
    input logic                                  ring_valid,
    input logic [ROWS_PER_GROUP-1:0][WSUM_W-1:0] ring_pileup,
    input logic [     POSITIONS-1:0][ TAU_W-1:0] items
);

  localparam int CONE_TO_CAND = TAU_DEPTH - 1;

  logic found;
  logic found_iso;
  logic found_non_iso;
  logic [CONE_TO_CAND:1][SIZE_CODE_W-1:0] cone_delayed;

  // Fold the candidate slots
  always_comb begin
    found = 1'b0;
    found_iso = 1'b0;
    found_non_iso = 1'b0;
    for (int pos = 0; pos < POSITIONS; pos++) begin
      automatic tau_t item = items[pos];
      found |= item.valid;
      found_iso |= item.valid && item.iso;
      found_non_iso |= item.valid && !item.iso;
    end
  end

  // Follow the cone size of a beat to its candidates
  always_ff @(posedge clk) begin
    cone_delayed[1] <= ring_cone;
    for (int stage = 2; stage <= CONE_TO_CAND; stage++) begin
      cone_delayed[stage] <= cone_delayed[stage-1];
    end
  end

  tau_cone_n5 :
  cover property (@(posedge clk) disable iff (!rst_n) found && cone_delayed[CONE_TO_CAND] == 2'd1);
  tau_cone_n7 :
  cover property (@(posedge clk) disable iff (!rst_n) found && cone_delayed[CONE_TO_CAND] == 2'd2);
  tau_cone_n9 :
  cover property (@(posedge clk) disable iff (!rst_n) found && cone_delayed[CONE_TO_CAND] == 2'd3);
  tau_isolated :
  cover property (@(posedge clk) disable iff (!rst_n) found_iso);
  tau_not_isolated :
  cover property (@(posedge clk) disable iff (!rst_n) found_non_iso);
  tau_ring_pileup :
  cover property (@(posedge clk) disable iff (!rst_n) ring_valid && $past(
      ring_enable, 2
  ) && ring_pileup != '0);

endmodule

bind ery_tau ery_tau_cov u_tau_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .ring_cone  (ring_cone),
    .ring_enable(ring_enable),
    .ring_valid (sideband[STAGE_RING].valid),
    .ring_pileup(ring_pileup),
    .items      (cand.item)
);

// Overlap removal outcomes and saturated jets
module ery_olr_cov
  import ery_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  match_done,
    input logic                  jet_priority,
    input logic [JET_SORT_K-1:0] jet_removed,
    input logic [ EG_SORT_K-1:0] eg_removed,
    input logic                  out_valid,
    input jet_t [  OUT_JETS-1:0] out_jets
);

  logic saturated;

  // Look for a saturated jet among the sent ones
  always_comb begin
    saturated = 1'b0;
    for (int jet = 0; jet < OUT_JETS; jet++) begin
      saturated |= out_jets[jet].valid && out_jets[jet].sat;
    end
  end

  olr_jets_removed :
  cover property (@(posedge clk) disable iff (!rst_n) match_done && |jet_removed);
  olr_egs_removed :
  cover property (@(posedge clk) disable iff (!rst_n) match_done && |eg_removed);
  olr_jet_priority :
  cover property (@(posedge clk) disable iff (!rst_n) match_done && jet_priority && |eg_removed);
  olr_eg_priority :
  cover property (@(posedge clk) disable iff (!rst_n) match_done && !jet_priority && |jet_removed);
  jet_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && saturated);

endmodule

bind ery_olr ery_olr_cov u_olr_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .match_done  (match_done),
    .jet_priority(kept_jet_priority),
    .jet_removed (jet_removed),
    .eg_removed  (eg_removed),
    .out_valid   (objects.sb.valid),
    .out_jets    (objects.jets)
);

// Table write held off by the match matrix
module ery_olr_table_cov (
    input logic clk,
    input logic rst_n,
    input logic write_held,
    input logic write,
    input logic ack
);

  logic held;

  // Remember a stall until the write is acknowledged
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else if (ack) begin
      held <= 1'b0;
    end else if (write_held) begin
      held <= 1'b1;
    end
  end

  table_write_acked_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) ack && write && held);

endmodule

bind ery_olr ery_olr_table_cov u_olr_table_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_held(u_table.u_access.state == RAM_ACCESS_WRITE && u_table.owner_read),
    .write     (table_access.write),
    .ack       (table_access.ack)
);

// Menu switch reaching the frame
module ery_ro_frame_cov
  import ery_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input sideband_t sb
);

  menu_switch_framed :
  cover property (@(posedge clk) disable iff (!rst_n) sb.valid && sb.menu_switch);

endmodule

bind ery_ro_frame ery_ro_frame_cov u_ro_frame_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .sb   (objects.sb)
);

// Derandomizer full and dropped accepts
module ery_ro_derand_cov (
    input logic clk,
    input logic rst_n,
    input logic full,
    input logic l1a_dropped
);

  derand_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);
  accept_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) l1a_dropped);
  accept_dropped_full :
  cover property (@(posedge clk) disable iff (!rst_n) l1a_dropped && full);

endmodule

bind ery_ro_derand ery_ro_derand_cov u_ro_derand_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .full       (full),
    .l1a_dropped(l1a_dropped)
);

// Spy capture completion
module ery_ro_spy_cov (
    input logic clk,
    input logic rst_n,
    input logic spy_done
);

  spy_capture_done :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(spy_done));

endmodule

bind ery_ro_spy ery_ro_spy_cov u_ro_spy_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .spy_done(spy_done)
);

// Tau list longer than the tau count
module ery_ro_frame_tau_cov
  import ery_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   take,
    input tau_t [   OUT_TAUS-1:0] taus,
    input logic                   taus_valid,
    input logic [OBJ_COUNT_W-1:0] tau_count
);

  logic [OBJ_COUNT_W-1:0] listed;

  // Count the valid taus of the list
  always_comb begin
    listed = '0;
    for (int slot = 0; slot < OUT_TAUS; slot++) begin
      listed = listed + OBJ_COUNT_W'(taus[slot].valid);
    end
  end

  tau_list_cut :
  cover property (@(posedge clk) disable iff (!rst_n) take && taus_valid && listed > tau_count);

endmodule

bind ery_ro_frame ery_ro_frame_tau_cov u_ro_frame_tau_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .take      (objects.sb.valid),
    .taus      (taus),
    .taus_valid(taus_valid),
    .tau_count (use_tau_count)
);

// Anomaly scores in the frame and their hold
module ery_ro_score_cov
  import ery_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          take,
    input logic                          found,
    input anomaly_t                      score,
    input logic     [ANOMALY_HOLD_DEPTH-1:0] waiting
);

  localparam int IN_FLIGHT = ANOMALY_WAIT / XING_CYCLES + 1;

  score_flag_framed :
  cover property (@(posedge clk) disable iff (!rst_n) take && found && score.flag);
  score_sat_framed :
  cover property (@(posedge clk) disable iff (!rst_n) take && found && score.sat);
  score_missing_framed :
  cover property (@(posedge clk) disable iff (!rst_n) take && !found);
  score_hold_full :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(waiting) == IN_FLIGHT);

endmodule

bind ery_readout ery_ro_score_cov u_ro_score_cov (
    .clk    (clk),
    .rst_n  (rst_n),
    .take   (objects_wait.sb.valid),
    .found  (score_found),
    .score  (score_held),
    .waiting(u_score_hold.entry_valid)
);

// Weight RAM accesses refused or kept waiting
module ery_ro_weight_cov (
    input logic clk,
    input logic rst_n,
    input logic refused_write,
    input logic active_bank_hit,
    input logic shadow_bank_hit,
    input logic req,
    input logic ack
);

  weight_write_refused_active :
  cover property (@(posedge clk) disable iff (!rst_n) refused_write && active_bank_hit);
  weight_write_refused_shadow :
  cover property (@(posedge clk) disable iff (!rst_n)
                  refused_write && shadow_bank_hit && !active_bank_hit);
  weight_access_waited :
  cover property (@(posedge clk) disable iff (!rst_n) req && !ack && $past(req && !ack));

endmodule

bind ery_ro_regfile ery_ro_weight_cov u_ro_weight_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .refused_write  (request.setup && request.write && weight_hit && refused),
    .active_bank_hit(addr[WEIGHT_BANK_BIT] == weight_access.active_bank),
    .shadow_bank_hit(switch_busy && addr[WEIGHT_BANK_BIT] == shadow.anomaly_bank),
    .req            (weight_req),
    .ack            (weight_access.ack)
);

// Large-radius jet shapes
module ery_lrjet_cov
  import ery_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  table_valid,
    input jet_t [               OUT_JETS-1:0]                    table_jets,
    input logic [               OUT_JETS-1:0]                    table_subjet,
    input logic [               OUT_JETS-1:0]                    table_candidate,
    input logic [OUT_JETS*(OUT_JETS-1)/2-1:0][        DR2_W-1:0] pair_distance,
    input logic [OUT_JETS*(OUT_JETS-1)/2-1:0]                    pair_far,
    input logic [                  DR2_W-1:0]                    cut,
    input logic                                                  near_valid,
    input logic [               OUT_JETS-1:0]                    near_candidate,
    input logic [               OUT_JETS-1:0][     OUT_JETS-1:0] near_matrix,
    input logic [               OUT_JETS-1:0]                    seed_next,
    input logic                                                  entry_valid,
    input logic [               OUT_JETS-1:0]                    unassigned
);

  localparam int JETS = OUT_JETS;

  logic on_cut;
  logic beyond_cut;
  logic beyond_reach;
  logic below_subjet;
  logic subjet_not_candidate;
  logic suppressed;
  logic chain;

  // Fold the pairs and jets of the table stage
  always_comb begin
    automatic int pair = 0;
    on_cut = 1'b0;
    beyond_cut = 1'b0;
    beyond_reach = 1'b0;
    below_subjet = 1'b0;
    subjet_not_candidate = 1'b0;
    for (int first = 0; first < JETS; first++) begin
      below_subjet |= table_jets[first].valid && !table_subjet[first];
      subjet_not_candidate |= table_subjet[first] && !table_candidate[first];
      for (int second = first + 1; second < JETS; second++) begin
        automatic logic both = table_subjet[first] && table_subjet[second];
        on_cut |= both && pair_distance[pair] == cut;
        beyond_cut |= both && {1'b0, pair_distance[pair]} == {1'b0, cut} + 1'b1;
        beyond_reach |= both && pair_far[pair] && pair_distance[pair] <= cut;
        pair++;
      end
    end
  end

  // Fold the seeds of the chain stage
  always_comb begin
    suppressed = 1'b0;
    chain = 1'b0;
    for (int middle = 0; middle < JETS; middle++) begin
      suppressed |= near_candidate[middle] && !seed_next[middle];
      for (int first = 0; first < middle; first++) begin
        for (int last = middle + 1; last < JETS; last++) begin
          chain |= seed_next[first] && near_candidate[middle] && !seed_next[middle]
                 && near_matrix[first][middle] && near_matrix[middle][last] && seed_next[last];
        end
      end
    end
  end

  lrj_pair_on_cut :
  cover property (@(posedge clk) disable iff (!rst_n) table_valid && on_cut);
  lrj_pair_beyond_cut :
  cover property (@(posedge clk) disable iff (!rst_n) table_valid && beyond_cut);
  lrj_pair_beyond_reach :
  cover property (@(posedge clk) disable iff (!rst_n) table_valid && beyond_reach);
  lrj_below_subjet :
  cover property (@(posedge clk) disable iff (!rst_n) table_valid && below_subjet);
  lrj_subjet_not_cand :
  cover property (@(posedge clk) disable iff (!rst_n) table_valid && subjet_not_candidate);
  lrj_cand_suppressed :
  cover property (@(posedge clk) disable iff (!rst_n) near_valid && suppressed);
  lrj_chain_abc :
  cover property (@(posedge clk) disable iff (!rst_n) near_valid && chain);
  lrj_unassigned :
  cover property (@(posedge clk) disable iff (!rst_n) entry_valid && |unassigned);

endmodule

bind ery_lrjet ery_lrjet_cov u_lrjet_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .table_valid    (sideband[STAGE_TABLE].valid),
    .table_jets     (jet_table),
    .table_subjet   (subjet_table),
    .table_candidate(candidate_table),
    .pair_distance  (pair_distance),
    .pair_far       (pair_far),
    .cut            (cut),
    .near_valid     (sideband[STAGE_NEAR].valid),
    .near_candidate (candidate_near),
    .near_matrix    (near_matrix),
    .seed_next      (seed_next),
    .entry_valid    (sideband[STAGE_ENTRY-1].valid),
    .unassigned     (unassigned)
);

// Large-radius list after merging
module ery_lrj_list_cov
  import ery_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 sum_valid,
    input logic      [  OUT_JETS-1:0]                           seed_sum,
    input logic      [  OUT_JETS-1:0][    LRM_SUM_W-1:0]        sum,
    input logic      [  OUT_JETS-1:0][LRJ_SUBJETS_W-1:0]        subjets,
    input logic      [    WSUM_W-1:0]                           lrj_thr,
    input sideband_t                                            out_sb,
    input lrjet_t    [OUT_LRJETS-1:0]                           out_jets
);

  localparam int JETS = OUT_JETS;
  localparam logic [LRM_SUM_W-1:0] CLIP_SUM = LRM_SUM_W'(((1 << LRJ_ET_W) << LRJ_ET_SHIFT) - 2);

  logic twelve;
  logic clipped;
  logic rounds_up;
  logic equal_sum;
  logic list_cut;
  logic [JETS-1:0] listed;
  logic [4:0] seed_edges;

  // Fold the sums of the candidates
  always_comb begin
    automatic int count = 0;
    twelve = 1'b0;
    clipped = 1'b0;
    rounds_up = 1'b0;
    equal_sum = 1'b0;
    for (int owner = 0; owner < JETS; owner++) begin
      listed[owner] = seed_sum[owner] && sum[owner] >= LRM_SUM_W'(lrj_thr);
      count += int'(listed[owner]);
      twelve |= listed[owner] && subjets[owner] == LRJ_SUBJETS_W'(JETS);
      clipped |= listed[owner] && sum[owner] >= CLIP_SUM;
      rounds_up |= listed[owner] && sum[owner][1];
      for (int other = owner + 1; other < JETS; other++) begin
        equal_sum |= listed[owner] && listed[other] && sum[owner] == sum[other];
      end
    end
    list_cut = count > OUT_LRJETS;
  end

  // Fold the seeds and saturation of the list
  always_comb begin
    seed_edges = '0;
    for (int slot = 0; slot < OUT_LRJETS; slot++) begin
      seed_edges[0] |= out_jets[slot].valid && out_jets[slot].eta == '0;
      seed_edges[1] |= out_jets[slot].valid && out_jets[slot].eta == ETA_W'(NUM_ROWS - 1);
      seed_edges[2] |= out_jets[slot].valid && out_jets[slot].phi == '0;
      seed_edges[3] |= out_jets[slot].valid && out_jets[slot].phi == PHI_W'(CORE_COLS - 1);
      seed_edges[4] |= out_jets[slot].valid && out_jets[slot].sat;
    end
  end

  lrj_twelve_subjets :
  cover property (@(posedge clk) disable iff (!rst_n) sum_valid && twelve);
  lrj_et_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) sum_valid && clipped);
  lrj_rounds_up :
  cover property (@(posedge clk) disable iff (!rst_n) sum_valid && rounds_up);
  lrj_equal_et :
  cover property (@(posedge clk) disable iff (!rst_n) sum_valid && equal_sum);
  lrj_list_cut :
  cover property (@(posedge clk) disable iff (!rst_n) sum_valid && list_cut);
  lrj_seed_eta0 :
  cover property (@(posedge clk) disable iff (!rst_n) seed_edges[0]);
  lrj_seed_eta31 :
  cover property (@(posedge clk) disable iff (!rst_n) seed_edges[1]);
  lrj_seed_phi0 :
  cover property (@(posedge clk) disable iff (!rst_n) seed_edges[2]);
  lrj_seed_phi15 :
  cover property (@(posedge clk) disable iff (!rst_n) seed_edges[3]);
  lrj_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) seed_edges[4]);
  lrj_menu_switch :
  cover property (@(posedge clk) disable iff (!rst_n) out_sb.valid && out_sb.menu_switch);

endmodule

bind ery_lrmerge ery_lrj_list_cov u_lrj_list_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .sum_valid(sideband[STAGE_ORDER-1].valid),
    .seed_sum (kept_sum),
    .sum      (sum),
    .subjets  (subjets),
    .lrj_thr  (lrj_thr),
    .out_sb   (lrjets.sb),
    .out_jets (lrjets.jets)
);

// Large-radius counts against the lists
module ery_ro_frame_lrj_cov
  import ery_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     take,
    input lrjet_t [ OUT_LRJETS-1:0] lrjets,
    input logic   [OBJ_COUNT_W-1:0] lrj_count,
    input logic                     new_crossing,
    input logic                     beat_lrjets
);

  logic [OBJ_COUNT_W-1:0] listed;
  logic list_held;

  // Note whether the crossing's list came before its beat 8
  always_ff @(posedge clk) begin
    if (!rst_n || new_crossing) begin
      list_held <= 1'b0;
    end else if (take) begin
      list_held <= 1'b1;
    end
  end

  // Count the valid entries of the list
  always_comb begin
    listed = '0;
    for (int slot = 0; slot < OUT_LRJETS; slot++) begin
      listed = listed + OBJ_COUNT_W'(lrjets[slot].valid);
    end
  end

  lrj_count_zero :
  cover property (@(posedge clk) disable iff (!rst_n) take && lrj_count == '0 && listed != '0);
  lrj_count_full :
  cover property (@(posedge clk) disable iff (!rst_n)
                  take && lrj_count == OBJ_COUNT_W'(OUT_LRJETS) && listed == OBJ_COUNT_W'(OUT_LRJETS));
  lrj_count_cut :
  cover property (@(posedge clk) disable iff (!rst_n)
                  take && (lrj_count == OBJ_COUNT_W'(1) || lrj_count == OBJ_COUNT_W'(2))
                  && listed > lrj_count);
  lrj_list_missing_framed :
  cover property (@(posedge clk) disable iff (!rst_n) beat_lrjets && !list_held);

endmodule

bind ery_ro_frame ery_ro_frame_lrj_cov u_ro_frame_lrj_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .take        (lrjets.sb.valid && !objects.sb.valid),
    .lrjets      (lrjets.jets),
    .lrj_count   (hold_lrj_count),
    .new_crossing(objects.sb.valid),
    .beat_lrjets (building && beat_index == BEAT_W'(BEAT_LRJETS))
);

// Out-of-time counts on beat 9, their counter and the spy's timing words
module ery_readout_oot_cov
  import ery_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [OOT_COUNT_W-1:0] oot_rejected,
    input logic                   counter_clear,
    input logic                   spy_timing_valid,
    input logic [ APB_DATA_W-1:0] spy_timing_word
);

  oot_beat_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) oot_rejected != '0);
  oot_count_at_clear :
  cover property (@(posedge clk) disable iff (!rst_n) oot_rejected != '0 && counter_clear);
  spy_timing_set :
  cover property (@(posedge clk) disable iff (!rst_n) spy_timing_valid && spy_timing_word != '0);

endmodule

bind ery_readout ery_readout_oot_cov u_readout_oot_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .oot_rejected    (oot_rejected),
    .counter_clear   (counter_clear),
    .spy_timing_valid(u_spy.rd_valid && u_spy.timing_read),
    .spy_timing_word (u_spy.rd_data)
);

// Large-radius merging at the two boundaries
module ery_lrmerge_cov
  import ery_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic      [  INSTANCE_W-1:0]                          instance_id,
    input sideband_t                                             jets_sb,
    input sideband_t                                             pieces_sb,
    input logic      [ LRM_CHECK_W-1:0]                          jets_check,
    input logic      [ LRM_CHECK_W-1:0]                          pieces_check,
    input nb_word_t  [   LRM_SIDES-1:0]                          nb_in,
    input logic                                                  order_valid,
    input jet_t      [   LRM_SIDES-1:0][OUT_JETS-1:0]            own_jets,
    input jet_t      [   LRM_SIDES-1:0][OUT_JETS-1:0]            other_jets,
    input logic                                                  take_valid,
    input logic      [   LRM_SIDES-1:0]                          absent,
    input logic                                                  kept_valid,
    input logic      [   LRM_SIDES-1:0][OUT_JETS-1:0]            own_seed,
    input logic      [   LRM_SIDES-1:0][OUT_JETS-1:0]            other_seed,
    input logic      [   LRM_SIDES-1:0][OUT_JETS-1:0]            other_subjet,
    input logic      [   LRM_SIDES-1:0][OUT_JETS-1:0][OUT_JETS-1:0] near,
    input logic      [   LRM_SIDES-1:0][OUT_JETS-1:0][OUT_JETS-1:0] merged,
    input logic                                                  merge_valid,
    input logic      [    OUT_JETS-1:0]                          kept_merge,
    input logic      [    OUT_JETS-1:0][$clog2((OUT_JETS + 1) * LRM_SUBJETS_MAX + 1)-1:0] count,
    input logic      [    OUT_JETS-1:0][$clog2((OUT_JETS + 1) * LRM_SUBJETS_MAX + 1)-1:0] count_carry,
    input logic                                                  sum_valid,
    input logic      [    OUT_JETS-1:0]                          kept_sum,
    input logic      [    OUT_JETS-1:0][LRM_SUM_W-1:0]           sum,
    input logic                                                  jets_withheld
);

  localparam int JETS = OUT_JETS;
  localparam int STAGE_KEPT = NB_PIECES_STAGE + 6;
  localparam int TIE_WAIT = STAGE_KEPT - NB_JETS_STAGE - 1;
  localparam logic [LRM_SUM_W-1:0] CLIP_SUM = LRM_SUM_W'(((1 << LRJ_ET_W) << LRJ_ET_SHIFT) - 2);

  logic [LRM_SIDES-1:0] id_mismatch;
  logic [LRM_SIDES-1:0] check_mismatch;
  logic [LRM_SIDES-1:0] straddle;
  logic [LRM_SIDES-1:0] seed_merged;
  logic [LRM_SIDES-1:0] subjet_merged;
  logic [LRM_SIDES-1:0] tie_decided;
  logic [LRM_SIDES-1:0][JETS-1:0][JETS-1:0] tie_next;
  logic [LRM_SIDES-1:0][JETS-1:0][JETS-1:0] tie_at[TIE_WAIT];
  logic count_clipped;
  logic et_clipped;

  // Fold the headers of the sampled words against the crossing
  always_comb begin
    for (int side = 0; side < LRM_SIDES; side++) begin
      id_mismatch[side] = nb_in[side].valid
          && (jets_sb.valid && nb_in[side].kind == NB_JETS && nb_in[side].bcid != jets_sb.bcid
              || pieces_sb.valid && nb_in[side].kind == NB_PIECES
                 && nb_in[side].bcid != pieces_sb.bcid);
      check_mismatch[side] = nb_in[side].valid
          && (jets_sb.valid && nb_in[side].kind == NB_JETS && nb_in[side].bcid == jets_sb.bcid
              && nb_in[side].check != jets_check
              || pieces_sb.valid && nb_in[side].kind == NB_PIECES
                 && nb_in[side].bcid == pieces_sb.bcid && nb_in[side].check != pieces_check);
    end
  end

  // Mark the pairs of equal ET and eta, and carry them to the kept seeds
  always_comb begin
    for (int side = 0; side < LRM_SIDES; side++) begin
      for (int own = 0; own < JETS; own++) begin
        for (int other = 0; other < JETS; other++) begin
          tie_next[side][own][other] = own_jets[side][own].valid && other_jets[side][other].valid
              && own_jets[side][own].et == other_jets[side][other].et
              && own_jets[side][own].eta == other_jets[side][other].eta;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    tie_at[0] <= order_valid ? tie_next : '0;
    for (int stage = 1; stage < TIE_WAIT; stage++) begin
      tie_at[stage] <= tie_at[stage-1];
    end
  end

  // Fold the merges of the kept stage
  always_comb begin
    for (int side = 0; side < LRM_SIDES; side++) begin
      straddle[side] = 1'b0;
      seed_merged[side] = 1'b0;
      subjet_merged[side] = 1'b0;
      tie_decided[side] = 1'b0;
      for (int own = 0; own < JETS; own++) begin
        for (int other = 0; other < JETS; other++) begin
          straddle[side] |= merged[side][own][other];
          seed_merged[side] |= merged[side][own][other] && other_seed[side][other];
          subjet_merged[side] |= merged[side][own][other] && other_subjet[side][other];
          tie_decided[side] |= tie_at[TIE_WAIT-1][side][own][other] && near[side][own][other]
                            && own_seed[side][own] && other_seed[side][other];
        end
      end
    end
  end

  // Fold the counts and sums of the kept seeds
  always_comb begin
    count_clipped = 1'b0;
    et_clipped = 1'b0;
    for (int own = 0; own < JETS; own++) begin
      count_clipped |= kept_merge[own] && 32'(count[own]) + 32'(count_carry[own]) > LRM_SUBJETS_MAX;
      et_clipped |= kept_sum[own] && sum[own] >= CLIP_SUM;
    end
  end

  lrm_straddle_low :
  cover property (@(posedge clk) disable iff (!rst_n) kept_valid && straddle[SIDE_LOW]);
  lrm_straddle_high :
  cover property (@(posedge clk) disable iff (!rst_n) kept_valid && straddle[SIDE_HIGH]);
  lrm_seed_merged_whole :
  cover property (@(posedge clk) disable iff (!rst_n) kept_valid && |seed_merged);
  lrm_subjet_merged :
  cover property (@(posedge clk) disable iff (!rst_n) kept_valid && |subjet_merged);
  lrm_tie_by_phi :
  cover property (@(posedge clk) disable iff (!rst_n) kept_valid && |tie_decided);
  lrm_count_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) merge_valid && count_clipped);
  lrm_et_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) sum_valid && et_clipped);
  lrm_low_absent :
  cover property (@(posedge clk) disable iff (!rst_n) take_valid && absent[SIDE_LOW]);
  lrm_high_absent :
  cover property (@(posedge clk) disable iff (!rst_n) take_valid && absent[SIDE_HIGH]);
  lrm_id_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) |id_mismatch);
  lrm_check_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) |check_mismatch);
  lrm_jets_withheld :
  cover property (@(posedge clk) disable iff (!rst_n) jets_withheld);
  lrm_ring_closing :
  cover property (@(posedge clk) disable iff (!rst_n)
                  kept_valid && (instance_id == INSTANCE_W'(NUM_INSTANCES - 1) && straddle[SIDE_HIGH]
                                 || instance_id == '0 && straddle[SIDE_LOW]));

endmodule

bind ery_lrmerge ery_lrmerge_cov u_lrmerge_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .instance_id (instance_id),
    .jets_sb     (sideband[NB_JETS_STAGE]),
    .pieces_sb   (sideband[NB_PIECES_STAGE]),
    .jets_check  (check_at[NB_JETS_STAGE]),
    .pieces_check(check_at[NB_PIECES_STAGE]),
    .nb_in       (nb_in),
    .order_valid (sideband[STAGE_JETS].valid),
    .own_jets    ({g_side[SIDE_HIGH].u_side.own_jets_at, g_side[SIDE_LOW].u_side.own_jets_at}),
    .other_jets  ({g_side[SIDE_HIGH].u_side.other_jets, g_side[SIDE_LOW].u_side.other_jets}),
    .take_valid  (sideband[STAGE_TAKE].valid),
    .absent      (absent_take),
    .kept_valid  (sideband[STAGE_KEPT].valid),
    .own_seed    ({
      g_side[SIDE_HIGH].u_side.own_seed_at[STAGE_KEPT],
      g_side[SIDE_LOW].u_side.own_seed_at[STAGE_KEPT]
    }),
    .other_seed  ({
      g_side[SIDE_HIGH].u_side.other_seed_at[STAGE_KEPT],
      g_side[SIDE_LOW].u_side.other_seed_at[STAGE_KEPT]
    }),
    .other_subjet({
      g_side[SIDE_HIGH].u_side.other_subjet_at[STAGE_KEPT],
      g_side[SIDE_LOW].u_side.other_subjet_at[STAGE_KEPT]
    }),
    .near        ({g_side[SIDE_HIGH].u_side.near_kept, g_side[SIDE_LOW].u_side.near_kept}),
    .merged      ({g_side[SIDE_HIGH].u_side.merged, g_side[SIDE_LOW].u_side.merged}),
    .merge_valid (sideband[STAGE_MERGE].valid),
    .kept_merge  (kept_merge),
    .count       (partial_count),
    .count_carry (partial_count_carry),
    .sum_valid   (sideband[STAGE_SUM].valid),
    .kept_sum    (kept_sum),
    .sum         (sum),
    .jets_withheld(sideband[NB_JETS_STAGE-1].valid && jets_withheld)
);
