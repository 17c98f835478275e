// Ex and Ey accumulation

module ery_sums_xy
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [INSTANCE_W-1:0] instance_id,
    input logic start,
    input logic [CORE_COLS-1:0][COL_SUM_W-1:0] column_sum,
    output logic done,
    output logic signed [SUM_XY_W-1:0] ex,
    output logic signed [SUM_XY_W-1:0] ey
);

  localparam int LANES = 4;
  localparam int STEPS = CORE_COLS / LANES;
  localparam int STEP_W = $clog2(STEPS);
  localparam int PRODUCT_W = COL_SUM_W + 1 + TRIG_COEF_W;
  localparam int ACC_W = SUM_XY_W + TRIG_COEF_FRAC;
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (TRIG_COEF_FRAC - 1);

  // Column sums of the crossing
  logic [CORE_COLS-1:0][COL_SUM_W-1:0] column_hold;
  logic running;
  logic [STEP_W-1:0] step;

  always_ff @(posedge clk) begin
    if (start) begin
      column_hold <= column_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      step <= '0;
    end else if (start) begin
      running <= 1'b1;
      step <= '0;
    end else if (running) begin
      step <= step + 1'b1;
      if (step == STEP_W'(STEPS - 1)) begin
        running <= 1'b0;
      end
    end
  end

  // Select the lane columns and their coefficients
  logic [LANES-1:0][COL_SUM_W-1:0] lane_column;
  logic signed [TRIG_COEF_W-1:0] lane_cos[LANES];
  logic signed [TRIG_COEF_W-1:0] lane_sin[LANES];
  logic [LANES-1:0][COL_SUM_W-1:0] operand_column;
  logic signed [TRIG_COEF_W-1:0] operand_cos[LANES];
  logic signed [TRIG_COEF_W-1:0] operand_sin[LANES];
  logic operand_valid;
  logic operand_first;
  logic operand_last;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [PHI_W-1:0] column;

    assign column = PHI_W'(LANES * step + lane);
    assign lane_column[lane] = column_hold[column];

    ery_trig_rom u_rom (
        .index({instance_id, column}),
        .cos_value(lane_cos[lane]),
        .sin_value(lane_sin[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
      operand_first <= 1'b0;
      operand_last  <= 1'b0;
    end else begin
      operand_valid <= running;
      operand_first <= running && step == '0;
      operand_last  <= running && step == STEP_W'(STEPS - 1);
    end
  end

  always_ff @(posedge clk) begin
    operand_column <= lane_column;
    operand_cos <= lane_cos;
    operand_sin <= lane_sin;
  end

  // Reduce the partial products to a sum and a carry
  // The coefficient's sign bit weighs -2^15, so its row is the inverted shifted column sum,
  // and the 1 that completes the negation goes into bit 0 of row 1, which is always zero.
  // The sum and the carry then add to the product modulo 2^PRODUCT_W.
  localparam int AXES = 2;
  localparam int PARTIALS = TRIG_COEF_W;

  logic [PRODUCT_W-1:0] reduced_sum  [AXES][LANES];
  logic [PRODUCT_W-1:0] reduced_carry[AXES][LANES];

  // Axis 0 is x with the cosine, axis 1 is y with the sine
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_product
    for (genvar axis = 0; axis < AXES; axis++) begin : g_axis
      logic [PRODUCT_W-1:0] multiplicand;
      logic [TRIG_COEF_W-1:0] coefficient;
      logic [PARTIALS-1:0][PRODUCT_W-1:0] partial_row;

      assign multiplicand = PRODUCT_W'(operand_column[lane]);
      assign coefficient  = axis == 0 ? operand_cos[lane] : operand_sin[lane];

      // Form the partial product rows
      for (genvar partial = 0; partial < PARTIALS; partial++) begin : g_row
        logic [PRODUCT_W-1:0] shifted;
        logic [PRODUCT_W-1:0] row;
        assign shifted = multiplicand << partial;
        if (partial == PARTIALS - 1) begin : g_sign
          assign row = coefficient[partial] ? ~shifted : '0;
        end else begin : g_magnitude
          assign row = coefficient[partial] ? shifted : '0;
        end
        if (partial == 1) begin : g_negate
          assign partial_row[partial] = row | PRODUCT_W'(coefficient[PARTIALS-1]);
        end else begin : g_plain
          assign partial_row[partial] = row;
        end
      end

      ery_wsum_csa #(
          .OPERANDS(PARTIALS),
          .WIDTH(PRODUCT_W)
      ) u_csa (
          .operands(partial_row),
          .sum(reduced_sum[axis][lane]),
          .carry(reduced_carry[axis][lane])
      );
    end
  end

  logic [PRODUCT_W-1:0] product_sum_x[LANES];
  logic [PRODUCT_W-1:0] product_carry_x[LANES];
  logic [PRODUCT_W-1:0] product_sum_y[LANES];
  logic [PRODUCT_W-1:0] product_carry_y[LANES];
  logic product_pair_valid;
  logic product_pair_first;
  logic product_pair_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_pair_valid <= 1'b0;
      product_pair_first <= 1'b0;
      product_pair_last  <= 1'b0;
    end else begin
      product_pair_valid <= operand_valid;
      product_pair_first <= operand_first;
      product_pair_last  <= operand_last;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      product_sum_x[lane]   <= reduced_sum[0][lane];
      product_carry_x[lane] <= reduced_carry[0][lane];
      product_sum_y[lane]   <= reduced_sum[1][lane];
      product_carry_y[lane] <= reduced_carry[1][lane];
    end
  end

  // Add the sum and the carry
  logic signed [PRODUCT_W-1:0] product_x[LANES];
  logic signed [PRODUCT_W-1:0] product_y[LANES];
  logic product_valid;
  logic product_first;
  logic product_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      product_first <= 1'b0;
      product_last  <= 1'b0;
    end else begin
      product_valid <= product_pair_valid;
      product_first <= product_pair_first;
      product_last  <= product_pair_last;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      product_x[lane] <= $signed(product_sum_x[lane] + product_carry_x[lane]);
      product_y[lane] <= $signed(product_sum_y[lane] + product_carry_y[lane]);
    end
  end

  // Add the lane products, the first step carrying the rounding constant
  logic signed [ACC_W-1:0] lane_sum_x;
  logic signed [ACC_W-1:0] lane_sum_y;
  logic lane_valid;
  logic lane_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= 1'b0;
      lane_last  <= 1'b0;
    end else begin
      lane_valid <= product_valid;
      lane_last  <= product_last;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      logic signed [ACC_W-1:0] sum_x;
      logic signed [ACC_W-1:0] sum_y;
      sum_x = product_first ? ROUND_HALF : '0;
      sum_y = product_first ? ROUND_HALF : '0;
      for (int lane = 0; lane < LANES; lane++) begin
        sum_x += ACC_W'(product_x[lane]);
        sum_y += ACC_W'(product_y[lane]);
      end
      lane_sum_x <= sum_x;
      lane_sum_y <= sum_y;
    end
  end

  // Accumulate the steps
  logic signed [SUM_XY_W-1:0] acc_x;
  logic signed [SUM_XY_W-1:0] acc_y;
  logic signed [ACC_W-1:0] acc_base_x;
  logic signed [ACC_W-1:0] acc_base_y;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= lane_valid && lane_last;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid) begin
      acc_x <= SUM_XY_W'((acc_base_x + lane_sum_x) >>> TRIG_COEF_FRAC);
      acc_y <= SUM_XY_W'((acc_base_y + lane_sum_y) >>> TRIG_COEF_FRAC);
    end
  end

  // Clear the addend of a first step a cycle early
  // This keeps the step flag and its fan-out out of the accumulator's carry chain.
  always_ff @(posedge clk) begin
    if (product_first) begin
      acc_base_x <= '0;
      acc_base_y <= '0;
    end else if (lane_valid) begin
      acc_base_x <= acc_base_x + lane_sum_x;
      acc_base_y <= acc_base_y + lane_sum_y;
    end
  end

  assign ex = acc_x;
  assign ey = acc_y;

endmodule
