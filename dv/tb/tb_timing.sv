// Reset and crossing strobe

module tb_timing #(
    parameter int POWER_ON_RESET = 16
) (
    input  logic   clk,
    input  longint cycle,
    output logic   rst_n,
    output logic   bx_strobe,
    output logic   bc0
);
  typedef struct {
    longint at;
    bit     with_bc0;
  } strobe_t;

  typedef struct {
    longint first;
    longint last;
  } window_t;

  strobe_t strobes          [$];
  window_t resets           [$];
  longint  strobes_sent = 0;
  int      errors = 0;

  initial begin
    rst_n = 1'b0;
    bx_strobe = 1'b0;
    bc0 = 1'b0;
    resets.push_back('{first: 0, last: longint'(POWER_ON_RESET) - 1});
  end

  function automatic bit in_reset(input longint at);
    foreach (resets[i]) begin
      if (at >= resets[i].first && at <= resets[i].last) return 1;
    end
    return 0;
  endfunction

  // Queue a strobe for cycle at, with bc0 when asked
  task automatic schedule_strobe(input longint at, input bit with_bc0);
    if (at <= cycle + 1) begin
      $error("timing: strobe for cycle %0d queued too late (cycle %0d)", at, cycle);
      errors++;
    end
    if (strobes.size() != 0 && strobes[$].at >= at) begin
      $error("timing: strobe for cycle %0d out of order", at);
      errors++;
    end
    strobes.push_back('{at: at, with_bc0: with_bc0});
  endtask

  // Hold rst_n low for cycles first .. first + length - 1
  task automatic schedule_reset(input longint first, input longint length);
    if (first <= cycle + 1) begin
      $error("timing: reset for cycle %0d queued too late (cycle %0d)", first, cycle);
      errors++;
    end
    resets.push_back('{first: first, last: first + length - 1});
  endtask

  function automatic longint last_reset_cycle();
    longint last;
    last = -1;
    foreach (resets[i]) if (resets[i].last > last) last = resets[i].last;
    return last;
  endfunction

  // Drive the values of the next cycle
  always @(posedge clk) begin
    longint next;
    next = cycle + 1;
    rst_n <= !in_reset(next);
    while (strobes.size() != 0 && strobes[0].at < next) void'(strobes.pop_front());
    if (strobes.size() != 0 && strobes[0].at == next) begin
      bx_strobe <= 1'b1;
      bc0 <= strobes[0].with_bc0;
      strobes_sent++;
      void'(strobes.pop_front());
    end else begin
      bx_strobe <= 1'b0;
      bc0 <= 1'b0;
    end
  end

endmodule
