// Vectoring CORDIC

module ery_gl_cordic
  import ery_gl_pkg::*;
#(
    parameter int W = GL_MET_W,
    parameter int SIDE_W = 1,
    localparam int LATENCY = CORDIC_ITERATIONS + 2
) (
    input logic clk,
    input logic rst_n,

    // Vector
    input logic                in_valid,
    input logic [SIDE_W-1:0]   in_side,
    input logic signed [W-1:0] in_x,
    input logic signed [W-1:0] in_y,
    input logic                in_sat,

    // Mark carried beside the side, cleared in every stage at once
    input logic in_mark,
    input logic mark_clear,

    // Magnitude and phi
    output logic                  out_valid,
    output logic [    SIDE_W-1:0] out_side,
    output logic [         W-1:0] mag,
    output logic [GL_ANGLE_W-1:0] phi,
    output logic                  sat,
    output logic                  out_mark
);

  localparam int XW = W + 10;
  localparam int ZW = CORDIC_Z_W;
  localparam int LAST = CORDIC_ITERATIONS;
  localparam int GAIN_SHIFT = CORDIC_GAIN_W + CORDIC_GUARD;
  localparam int PRODUCT_W = XW + CORDIC_GAIN_W;
  localparam int SCALED_W = PRODUCT_W - GAIN_SHIFT;
  localparam int PHI_SHIFT = ZW - GL_ANGLE_W;
  localparam logic [ZW-1:0] PHI_ROUND = ZW'(1) << (PHI_SHIFT - 1);
  localparam logic [ZW-1:0] HALF_TURN = ZW'(1) << (ZW - 1);

  localparam logic [ZW-1:0] ATAN[CORDIC_ITERATIONS] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1,
      16'd1,
      16'd0
  };

  // Count the rows of the gain multiply
  function automatic int gain_rows();
    int count;
    count = 0;
    for (int position = 0; position < CORDIC_GAIN_W; position++) begin
      count += int'(CORDIC_GAIN[position]);
    end
    return count;
  endfunction

  // Find the shift of a gain row
  function automatic int gain_shift(input int row);
    int seen;
    seen = 0;
    for (int position = 0; position < CORDIC_GAIN_W; position++) begin
      if (CORDIC_GAIN[position]) begin
        if (seen == row) begin
          return position;
        end
        seen++;
      end
    end
    return 0;
  endfunction

  localparam int GAIN_ROWS = gain_rows();

  // Carry the control beside the data
  logic [LATENCY-1:0] valid_pipe;
  logic [SIDE_W-1:0] side_pipe[LATENCY-1];
  logic [LATENCY-2:0] sat_pipe;
  logic [LAST-1:0] x_negative;
  logic [LAST-1:0] y_negative;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_pipe[0] <= in_side;
    for (int stage = 1; stage < LATENCY - 1; stage++) begin
      side_pipe[stage] <= side_pipe[stage-1];
    end
    sat_pipe   <= {sat_pipe[LATENCY-3:0], in_sat};
    x_negative <= {x_negative[LAST-2:0], in_x[W-1]};
    y_negative <= {y_negative[LAST-2:0], in_y[W-1]};
  end

  // Carry the mark and clear it on request
  logic [LATENCY-2:0] mark_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_pipe <= '0;
      out_mark  <= 1'b0;
    end else begin
      mark_pipe <= mark_clear ? '0 : {mark_pipe[LATENCY-3:0], in_mark};
      out_mark  <= mark_pipe[LAST] && !mark_clear;
    end
  end

  // Fold and take iteration 0
  // Y_0 = |y| * 2^8 is never negative, so iteration 0 always adds Y_0 to X_0 and subtracts X_0
  // from Y_0. Each absolute value is a one's complement whose carry-in joins the same adder.
  logic signed [XW-1:0] x_stage[1:LAST];
  logic signed [XW-1:0] y_stage[1:LAST-1];
  logic [ZW-1:0] z_stage[2:LAST];

  always_ff @(posedge clk) begin
    logic [W-1:0] x_ones;
    logic [W-1:0] y_ones;
    logic x_sign;
    logic y_sign;
    x_sign = in_x[W-1];
    y_sign = in_y[W-1];
    x_ones = in_x ^ {W{x_sign}};
    y_ones = in_y ^ {W{y_sign}};
    x_stage[1] <= (XW'(x_ones) + XW'(y_ones) + XW'(x_sign) + XW'(y_sign)) <<< CORDIC_GUARD;
    y_stage[1] <= (XW'(y_ones) + ~XW'(x_ones) + XW'(y_sign) + XW'(!x_sign)) <<< CORDIC_GUARD;
  end

  // Rotate once per stage
  for (genvar step = 1; step < LAST; step++) begin : g_step
    logic signed [XW-1:0] y_shifted;
    logic [ZW-1:0] z_now;
    logic rotate_down;

    assign y_shifted = y_stage[step] >>> step;
    assign rotate_down = !y_stage[step][XW-1];

    if (step == 1) begin : g_first_angle
      assign z_now = ATAN[0];
    end else begin : g_angle
      assign z_now = z_stage[step];
    end

    always_ff @(posedge clk) begin
      if (rotate_down) begin
        x_stage[step+1] <= x_stage[step] + y_shifted;
        z_stage[step+1] <= z_now + ATAN[step];
      end else begin
        x_stage[step+1] <= x_stage[step] - y_shifted;
        z_stage[step+1] <= z_now - ATAN[step];
      end
    end

    // Skip Y in the last iteration, whose Y is never read
    if (step < LAST - 1) begin : g_y
      logic signed [XW-1:0] x_shifted;

      assign x_shifted = x_stage[step] >>> step;

      always_ff @(posedge clk) begin
        y_stage[step+1] <= rotate_down ? y_stage[step] - x_shifted : y_stage[step] + x_shifted;
      end
    end
  end

  // Reduce the gain rows
  // X_16 is never negative, because every iteration moves X away from zero.
  logic [PRODUCT_W-1:0] gain_sum;
  logic [PRODUCT_W-1:0] gain_carry;
  logic [GL_ANGLE_W-1:0] phi_stage;

  always_ff @(posedge clk) begin
    logic [PRODUCT_W-1:0] magnitude;
    logic [PRODUCT_W-1:0] row;
    logic [PRODUCT_W-1:0] sum;
    logic [PRODUCT_W-1:0] carry;
    magnitude = PRODUCT_W'(unsigned'(x_stage[LAST]));
    sum = PRODUCT_W'(1) << (GAIN_SHIFT - 1);
    carry = '0;
    for (int gain_row = 0; gain_row < GAIN_ROWS; gain_row++) begin
      logic [PRODUCT_W-1:0] next_carry;
      row = magnitude << gain_shift(gain_row);
      next_carry = ((sum & carry) | (sum & row) | (carry & row)) << 1;
      sum = sum ^ carry ^ row;
      carry = next_carry;
    end
    gain_sum   <= sum;
    gain_carry <= carry;
  end

  // Unfold and round phi
  // P + 8 is formed in one add, as base + 8 + Z or, in a mirrored quadrant, base + 9 + ~Z.
  always_ff @(posedge clk) begin
    logic mirrored;
    logic [ZW-1:0] base;
    logic [ZW-1:0] rounded;
    mirrored = x_negative[LAST-1] ^ y_negative[LAST-1];
    base = x_negative[LAST-1] ? HALF_TURN : '0;
    if (mirrored) begin
      rounded = base + PHI_ROUND + ZW'(1) + ~z_stage[LAST];
    end else begin
      rounded = base + PHI_ROUND + z_stage[LAST];
    end
    phi_stage <= GL_ANGLE_W'(rounded >> PHI_SHIFT);
  end

  // Scale and saturate the magnitude
  logic [SCALED_W-1:0] scaled;

  assign scaled = SCALED_W'((gain_sum + gain_carry) >> GAIN_SHIFT);

  always_ff @(posedge clk) begin
    mag <= sat_pipe[LAST] || |scaled[SCALED_W-1:W] ? '1 : W'(scaled);
    phi <= phi_stage;
    sat <= sat_pipe[LAST];
    out_side <= side_pipe[LAST];
  end

  assign out_valid = valid_pipe[LATENCY-1];

endmodule
