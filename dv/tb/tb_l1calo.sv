// Top-level testbench

module tb_l1calo;
  import ery_pkg::*;

  logic              clk;
  longint            cycle;
  logic              bx_strobe;
  logic              bc0;
  logic              rst_n;
  logic   [NB_W-1:0] nb_low_out;
  logic   [NB_W-1:0] nb_high_out;
  string             case_dir;

  tb_clock u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // The neighbour inputs come from the words of the case
  tb_harness #(
      .RING(0)
  ) u_harness (
      .clk         (clk),
      .cycle       (cycle),
      .bx_strobe   (bx_strobe),
      .bc0         (bc0),
      .strobe_plan (bx_strobe),
      .bc0_plan    (bc0),
      .rst_n       (rst_n),
      .ring_low_in ('0),
      .ring_high_in('0),
      .nb_low_out  (nb_low_out),
      .nb_high_out (nb_high_out),
      .ring_start  (-1),
      .ring_planned(),
      .ext_link_valid('0),
      .ext_link_start('0),
      .ext_link_data ('0)
  );

  task automatic finish_run();
    int failed;
    u_harness.close(failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > u_harness.watchdog_limit) begin
      u_harness.errors++;
      $error("tb: watchdog expired at cycle %0d", cycle);
      finish_run();
    end
  end

  initial begin
    if ($value$plusargs("case=%s", case_dir)) begin
      u_harness.run(case_dir, "tb", -1);
    end else begin
      u_harness.errors++;
      $error("tb: +case=<dir> missing");
    end
    finish_run();
  end

endmodule
