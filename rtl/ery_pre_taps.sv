// Filter output in carry-save form

module ery_pre_taps
  import ery_pre_pkg::*;
#(
    parameter int W = PRE_FILTER_W + 1
) (
    input logic [PRE_TAPS-1:0][ADC_SAMPLE_W-1:0] samples,
    input logic [PRE_TAPS-1:0][  PRE_COEF_W-1:0] coef,
    input logic signed [PRE_PEDESTAL_W-1:0]      pedestal,

    output logic [W-1:0] sum,
    output logic [W-1:0] carry
);

  localparam int ROWS = PRE_TAPS * PRE_COEF_W + 2;
  localparam int SIGN = PRE_COEF_W - 1;

  logic [ROWS-1:0][W-1:0] rows;

  // Form one row per coefficient bit
  // The sign row of a tap holds the one's complement of the shifted sample, so each negative
  // coefficient owes a one in the correction row. Subtracting the pedestal owes one more.
  always_comb begin
    logic [2:0] owed;
    owed = 3'd1;
    for (int tap = 0; tap < PRE_TAPS; tap++) begin
      logic [W-1:0] sample;
      sample = W'(samples[tap]);
      for (int bit_index = 0; bit_index < SIGN; bit_index++) begin
        rows[PRE_COEF_W*tap+bit_index] = coef[tap][bit_index] ? sample << bit_index : '0;
      end
      rows[PRE_COEF_W*tap+SIGN] = coef[tap][SIGN] ? ~(sample << SIGN) : '0;
      owed += 3'(coef[tap][SIGN]);
    end
    rows[ROWS-2] = ~W'(pedestal);
    rows[ROWS-1] = W'(owed);
  end

  // Reduce the rows
  ery_wsum_csa #(
      .OPERANDS(ROWS),
      .WIDTH(W)
  ) u_tree (
      .operands(rows),
      .sum(sum),
      .carry(carry)
  );

endmodule
