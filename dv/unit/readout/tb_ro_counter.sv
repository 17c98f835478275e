// Saturating counter testbench

module tb_ro_counter;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int CYCLES = 4000;

  // Narrow counters reach their largest value within a short run
  localparam int EVENT_WIDTH = 4;
  localparam int SUM_WIDTH = 6;
  localparam int SUM_AMOUNT_W = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic event_pulse = 1'b0;
  logic [SUM_AMOUNT_W-1:0] amount = '0;
  logic [EVENT_WIDTH-1:0] event_count;
  logic [SUM_WIDTH-1:0] sum_count;

  ery_ro_counter #(
      .WIDTH(EVENT_WIDTH)
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(event_pulse),
      .count(event_count)
  );

  ery_ro_counter #(
      .WIDTH(SUM_WIDTH),
      .AMOUNT_W(SUM_AMOUNT_W)
  ) u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .amount(amount),
      .count(sum_count)
  );

  always #1 clk = !clk;

  tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk(clk));

  int errors = 0;
  int checks = 0;
  int saturated_seen = 0;
  longint cycle = 0;

  // Count the cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Reference counts: clear first, then add and hold at the largest value
  longint expected_event = 0;
  longint expected_sum = 0;

  function automatic longint next_count(longint count, longint add, bit wipe, int width);
    longint largest;
    largest = (longint'(1) << width) - 1;
    if (wipe) return 0;
    return (count + add > largest) ? largest : count + add;
  endfunction

  // Compare after every edge
  task automatic check_counts();
    checks++;
    if (event_count !== EVENT_WIDTH'(expected_event)) begin
      errors++;
      $error("cycle %0d: event count %0d, expected %0d", cycle, event_count, expected_event);
    end
    if (sum_count !== SUM_WIDTH'(expected_sum)) begin
      errors++;
      $error("cycle %0d: sum count %0d, expected %0d", cycle, sum_count, expected_sum);
    end
  endtask

  initial begin
    // Leave reset
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(negedge clk) check_counts();

    // Drive random amounts, with clears rare enough that both counters often saturate
    for (int step = 0; step < CYCLES; step++) begin
      bit wipe;
      bit pulse;
      logic [SUM_AMOUNT_W-1:0] add;
      wipe = ($urandom_range(0, 39) == 0);
      pulse = $urandom_range(0, 1);
      add = SUM_AMOUNT_W'($urandom);
      clear <= wipe;
      event_pulse <= pulse;
      amount <= add;
      @(posedge clk);
      expected_event = next_count(expected_event, pulse, wipe, EVENT_WIDTH);
      expected_sum = next_count(expected_sum, add, wipe, SUM_WIDTH);
      @(negedge clk) check_counts();
      if (expected_sum == (1 << SUM_WIDTH) - 1 && expected_event == (1 << EVENT_WIDTH) - 1) begin
        saturated_seen++;
      end
    end

    // Clear and add in the same cycle: the addition is lost
    clear <= 1'b1;
    event_pulse <= 1'b1;
    amount <= '1;
    @(posedge clk);
    expected_event = 0;
    expected_sum = 0;
    @(negedge clk) check_counts();
    clear <= 1'b0;
    @(posedge clk);
    expected_event = 1;
    expected_sum = (1 << SUM_AMOUNT_W) - 1;
    @(negedge clk) check_counts();

    // Reset in the middle of counting
    rst_n <= 1'b0;
    @(posedge clk);
    expected_event = 0;
    expected_sum = 0;
    @(negedge clk) check_counts();
    rst_n <= 1'b1;
    event_pulse <= 1'b0;
    amount <= '0;
    @(posedge clk);
    @(negedge clk) check_counts();

    $display("counter: %0d checks, %0d cycles with both counters at their largest value", checks,
             saturated_seen);
    if (saturated_seen == 0) begin
      errors++;
      $error("no cycle reached the largest value of both counters");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
