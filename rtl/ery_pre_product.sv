// Unsigned product and addend in carry-save form

module ery_pre_product #(
    parameter int A_W = 19,
    parameter int B_W = 12,
    parameter int W = A_W + B_W
) (
    input logic [A_W-1:0] a,
    input logic [B_W-1:0] b,
    input logic [  W-1:0] addend,

    output logic [W-1:0] sum,
    output logic [W-1:0] carry
);

  logic [B_W:0][W-1:0] rows;

  // Gate one shifted copy of A per bit of B
  always_comb begin
    for (int bit_index = 0; bit_index < B_W; bit_index++) begin
      rows[bit_index] = b[bit_index] ? W'(a) << bit_index : '0;
    end
    rows[B_W] = addend;
  end

  // Reduce the rows
  ery_wsum_csa #(
      .OPERANDS(B_W + 1),
      .WIDTH(W)
  ) u_tree (
      .operands(rows),
      .sum(sum),
      .carry(carry)
  );

endmodule
