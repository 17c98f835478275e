// Clock and cycle count

module tb_clock (
    output logic   clk,
    output longint cycle
);
  localparam int HALF_PERIOD = 1;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Count cycles. Cycle n ends at a rising edge, and processes woken by that edge still read n.
  always @(posedge clk) cycle <= cycle + 1;

endmodule
