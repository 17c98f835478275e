// Saturating event counter

module ery_ro_counter #(
    parameter int WIDTH = 32,
    parameter int AMOUNT_W = 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic [AMOUNT_W-1:0] amount,
    output logic [   WIDTH-1:0] count
);

  logic [WIDTH:0] total;

  // Add the amount, holding at the largest value
  assign total = {1'b0, count} + (WIDTH + 1)'(amount);

  // Clear first, so an amount in the clearing cycle is lost
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= '0;
    end else if (total[WIDTH]) begin
      count <= '1;
    end else begin
      count <= total[WIDTH-1:0];
    end
  end

endmodule
