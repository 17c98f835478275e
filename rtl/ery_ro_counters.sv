// Readout and link error counters

module ery_ro_counters
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Events
    input logic [NUM_LINKS-1:0][LINK_ERR_KINDS-1:0] link_err,
    input logic                                     strobe_err,
    input logic                                     bc0_err,
    input logic                                     l1a_received,
    input logic                                     l1a_dropped,
    input logic                                     event_sent,
    input logic                                     busy_cycle,
    input logic [OOT_COUNT_W-1:0]                   oot_rejected,
    input logic [  LRM_SIDES-1:0]                   merge_absent,
    input logic                                     anomaly_flag,

    // Counts
    output logic [LINK_ERR_KINDS-1:0][NUM_LINKS-1:0][LINK_COUNTER_W-1:0] link_err_count,
    output logic [     COUNTER_W-1:0]                                    strobe_err_count,
    output logic [     COUNTER_W-1:0]                                    bc0_err_count,
    output logic [     COUNTER_W-1:0]                                    l1a_count,
    output logic [     COUNTER_W-1:0]                                    l1a_dropped_count,
    output logic [     COUNTER_W-1:0]                                    event_count,
    output logic [     COUNTER_W-1:0]                                    busy_cycle_count,
    output logic [     COUNTER_W-1:0]                                    oot_rejected_count,
    output logic [     COUNTER_W-1:0]                                    merge_low_absent_count,
    output logic [     COUNTER_W-1:0]                                    merge_high_absent_count,
    output logic [     COUNTER_W-1:0]                                    anomaly_count
);

  // Link error counters, one per kind and link
  for (genvar kind = 0; kind < LINK_ERR_KINDS; kind++) begin : g_kind
    for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
      ery_ro_counter #(
          .WIDTH(LINK_COUNTER_W)
      ) u_link_err (
          .clk(clk),
          .rst_n(rst_n),
          .clear(clear),
          .amount(link_err[link][kind]),
          .count(link_err_count[kind][link])
      );
    end
  end

  // Block counters
  ery_ro_counter #(
      .WIDTH(COUNTER_W)
  ) u_strobe_err (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(strobe_err),
      .count(strobe_err_count)
  );

  ery_ro_counter #(
      .WIDTH(COUNTER_W)
  ) u_bc0_err (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(bc0_err),
      .count(bc0_err_count)
  );

  ery_ro_counter #(
      .WIDTH(COUNTER_W)
  ) u_l1a (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(l1a_received),
      .count(l1a_count)
  );

  ery_ro_counter #(
      .WIDTH(COUNTER_W)
  ) u_l1a_dropped (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(l1a_dropped),
      .count(l1a_dropped_count)
  );

  ery_ro_counter #(
      .WIDTH(COUNTER_W)
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(event_sent),
      .count(event_count)
  );

  ery_ro_counter #(
      .WIDTH(COUNTER_W)
  ) u_busy_cycle (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(busy_cycle),
      .count(busy_cycle_count)
  );

  // Rejected towers, a whole frame's count at once
  ery_ro_counter #(
      .WIDTH(COUNTER_W),
      .AMOUNT_W(OOT_COUNT_W)
  ) u_oot_rejected (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(oot_rejected),
      .count(oot_rejected_count)
  );

  // Frames with a neighbour side absent
  ery_ro_counter #(
      .WIDTH(COUNTER_W)
  ) u_merge_low_absent (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(merge_absent[SIDE_LOW]),
      .count(merge_low_absent_count)
  );

  ery_ro_counter #(
      .WIDTH(COUNTER_W)
  ) u_merge_high_absent (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(merge_absent[SIDE_HIGH]),
      .count(merge_high_absent_count)
  );

  // Frames with the anomaly flag set
  ery_ro_counter #(
      .WIDTH(COUNTER_W)
  ) u_anomaly (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(anomaly_flag),
      .count(anomaly_count)
  );

endmodule
