// Tower preprocessor testbench

module tb_l1pre;
  import ery_pkg::*;

  localparam longint WATCHDOG_MARGIN = 2000;
  localparam longint WATCHDOG_BACKSTOP = 5_000_000;

  logic              clk;
  longint            cycle;
  logic              rst_n;
  logic              bx_strobe;
  logic              bc0;
  logic              core_valid;
  logic              core_start;
  logic [LINK_W-1:0] core_data;
  logic              halo_valid;
  logic              halo_start;
  logic [LINK_W-1:0] halo_data;
  int                errors = 0;

  tb_clock u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  tb_watchdog #(
      .LIMIT(WATCHDOG_BACKSTOP)
  ) u_backstop (
      .clk(clk)
  );

  tb_pre_unit #(
      .TAG("tb")
  ) u_unit (
      .clk       (clk),
      .cycle     (cycle),
      .rst_n     (rst_n),
      .bx_strobe (bx_strobe),
      .bc0       (bc0),
      .core_valid(core_valid),
      .core_start(core_start),
      .core_data (core_data),
      .halo_valid(halo_valid),
      .halo_start(halo_start),
      .halo_data (halo_data)
  );

  task automatic finish_run();
    errors += u_unit.summary();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    bit    ok;
    string case_dir;
    if (!$value$plusargs("precase=%s", case_dir)) begin
      errors++;
      $error("tb: +precase=<dir> missing");
      finish_run();
    end
    u_unit.load(case_dir, ok);
    if (!ok) finish_run();

    // Run to the end, then let the last transfers complete
    u_unit.drain(WATCHDOG_MARGIN);
    finish_run();
  end

endmodule
