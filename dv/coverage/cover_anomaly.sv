// Anomaly score cover points

module ery_anomaly_cov
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic read_marker,
    input logic shadow_bank,
    input logic read_bank,
    input logic crossing_start,
    input logic crossing_last,
    input logic network_read,
    input logic access_write,
    input logic write_pending,
    input logic write,
    input logic ack,
    input logic accumulated,
    input logic [ANOMALY_HIDDEN-1:0][ANOMALY_LAYER1_W-1:0] accumulator,
    input logic [ANOMALY_HIDDEN-1:0][ANOMALY_BIAS_W-1:0] bias,
    input logic rounded,
    input logic [ANOMALY_HIDDEN-1:0][ANOMALY_LAYER1_W-1:0] hidden_rounded,
    input logic [ANOMALY_SHIFT_W-1:0] shift1,
    input logic scored,
    input logic [ANOMALY_LAYER2_W-1:0] score_rounded,
    input logic [ANOMALY_SHIFT_W-1:0] shift2,
    input sideband_t score_sb,
    input anomaly_t score_result,
    input logic [ANOMALY_SCORE_W-1:0] threshold
);

  localparam int SHORT_LOCK = XING_CYCLES;
  localparam longint WEIGHT_MAX = (longint'(1) << (ANOMALY_WEIGHT_W - 1)) - 1;
  localparam longint WEIGHT_MIN = -(longint'(1) << (ANOMALY_WEIGHT_W - 1));
  localparam longint REGION_TOTAL_MAX = longint'(ANOMALY_REGIONS) * longint'(ANOMALY_REGION_MAX);
  localparam longint PRODUCTS_MAX = REGION_TOTAL_MAX * WEIGHT_MAX;
  localparam longint PRODUCTS_MIN = REGION_TOTAL_MAX * WEIGHT_MIN;
  localparam int HIDDEN_MAX = (1 << ANOMALY_HIDDEN_W) - 1;
  localparam int SCORE_MAX = (1 << ANOMALY_SCORE_W) - 1;

  logic relu_zero;
  logic hidden_clipped;
  logic score_clipped;
  logic accumulator_max;
  logic accumulator_min;
  logic held;
  logic [$clog2(SHORT_LOCK+1)-1:0] since_start;
  logic written_after_crossing;
  logic crossing_done;

  // Fold the hidden units
  always_comb begin
    relu_zero = 1'b0;
    hidden_clipped = 1'b0;
    accumulator_max = 1'b0;
    accumulator_min = 1'b0;
    for (int unit = 0; unit < ANOMALY_HIDDEN; unit++) begin
      longint products;
      products = longint'($signed(accumulator[unit])) - longint'($signed(bias[unit]));
      if (accumulated && accumulator[unit][ANOMALY_LAYER1_W-1]) relu_zero = 1'b1;
      if (rounded && (hidden_rounded[unit] >> shift1) > HIDDEN_MAX) hidden_clipped = 1'b1;
      if (accumulated && products == PRODUCTS_MAX) accumulator_max = 1'b1;
      if (accumulated && products == PRODUCTS_MIN) accumulator_min = 1'b1;
    end
    score_clipped = scored && (score_rounded >> shift2) > SCORE_MAX;
  end

  // Remember a write held off by a group read until it is acknowledged
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else if (ack) begin
      held <= 1'b0;
    end else if (write_pending && network_read) begin
      held <= 1'b1;
    end
  end

  // Track writes between a crossing and the next start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start <= '0;
      crossing_done <= 1'b0;
      written_after_crossing <= 1'b0;
    end else if (crossing_start) begin
      since_start <= 1;
      crossing_done <= 1'b0;
      written_after_crossing <= 1'b0;
    end else begin
      if (since_start < SHORT_LOCK) begin
        since_start <= since_start + 1'b1;
      end
      if (crossing_last) begin
        crossing_done <= 1'b1;
      end
      if ((crossing_done || crossing_last) && access_write) begin
        written_after_crossing <= 1'b1;
      end
    end
  end

  anomaly_relu_zero :
  cover property (@(posedge clk) disable iff (!rst_n) relu_zero);
  anomaly_hidden_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) hidden_clipped);
  anomaly_score_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) score_clipped);
  anomaly_on_threshold :
  cover property (@(posedge clk) disable iff (!rst_n)
      score_sb.valid && score_result.flag && score_result.score == threshold);
  anomaly_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) score_sb.valid && score_result.sat);
  anomaly_accumulator_max :
  cover property (@(posedge clk) disable iff (!rst_n) accumulator_max);
  anomaly_accumulator_min :
  cover property (@(posedge clk) disable iff (!rst_n) accumulator_min);
  anomaly_write_held :
  cover property (@(posedge clk) disable iff (!rst_n) ack && write && held);
  anomaly_write_short_lock :
  cover property (@(posedge clk) disable iff (!rst_n)
      crossing_start && since_start < SHORT_LOCK && written_after_crossing);
  anomaly_bank_switch :
  cover property (@(posedge clk) disable iff (!rst_n) read_marker && shadow_bank != read_bank);

endmodule

bind ery_anomaly ery_anomaly_cov u_anomaly_cov (
    .clk(clk),
    .rst_n(rst_n),
    .read_marker(read_marker),
    .shadow_bank(menu.shadow.anomaly_bank),
    .read_bank(read_bank),
    .crossing_start(sum_step.valid && sum_step.group == '0),
    .crossing_last(sum_step.valid && sum_step.group == LAST_GROUP),
    .network_read(weight_read),
    .access_write(u_weights.u_ram.en && u_weights.u_ram.we),
    .write_pending(u_weights.u_access.state == RAM_ACCESS_WRITE),
    .write(weight_access.write),
    .ack(weight_access.ack),
    .accumulated(done[DONE_STAGE].valid && done[DONE_STAGE].enabled),
    .accumulator(accumulator),
    .bias(bias),
    .rounded(done[DONE_STAGE+1].valid && done[DONE_STAGE+1].enabled),
    .hidden_rounded(hidden_rounded),
    .shift1(shift1),
    .scored(done[FLAG_STAGE-2].valid && done[FLAG_STAGE-2].enabled),
    .score_rounded(score_rounded),
    .shift2(shift2),
    .score_sb(score.sb),
    .score_result(score.result),
    .threshold(threshold)
);
