// Cycle watchdog

module tb_watchdog #(
    parameter longint LIMIT = 200000
) (
    input logic clk
);

  longint cycle = 0;

  // Stop a run that never ends
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > LIMIT) begin
      $error("watchdog: no end after %0d cycles", LIMIT);
      $display("TEST FAILED");
      $finish;
    end
  end

endmodule
