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

bind ery_olr_table ery_olr_table_cov u_olr_table_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_held(state == ACCESS_WRITE && matrix_read),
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

// Large-radius counts against the lists
module ery_ro_frame_lrj_cov
  import ery_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     take,
    input lrjet_t [ OUT_LRJETS-1:0] lrjets,
    input logic   [OBJ_COUNT_W-1:0] lrj_count
);

  logic [OBJ_COUNT_W-1:0] listed;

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

endmodule

bind ery_ro_frame ery_ro_frame_lrj_cov u_ro_frame_lrj_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .take     (lrjets.sb.valid && !objects.sb.valid),
    .lrjets   (lrjets.jets),
    .lrj_count(hold_lrj_count)
);
