// Tau list hold testbench

module tb_ro_tau_hold;
  import ery_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MAX_GAP = XING_CYCLES + 4;
  // Lists waiting at once with a crossing every XING_CYCLES
  localparam int LISTS_IN_FLIGHT = TAU_LIST_WAIT / XING_CYCLES + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic take = 1'b0;
  logic [SEQ_W-1:0] take_seq = '0;
  tau_t [OUT_TAUS-1:0] list;
  logic list_valid;

  ery_sorted_if #(
      .K(TAU_SORT_K),
      .ITEM_W(TAU_W)
  ) taus ();

  tau_t [OUT_TAUS-1:0] items;

  // Keep the slots that the frame sends
  always_comb begin
    for (int slot = 0; slot < OUT_TAUS; slot++) begin
      items[slot] = tau_t'(taus.item[slot][TAU_W-1:0]);
    end
  end

  ery_ro_hold #(
      .WIDTH($bits(items)),
      .DEPTH(TAU_HOLD_DEPTH),
      .WAIT (TAU_LIST_WAIT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .store(taus.sb.valid),
      .store_tag(taus.sb.seq),
      .store_data(items),
      .take(take),
      .take_tag(take_seq),
      .data(list),
      .found(list_valid)
  );

  always #1 clk = !clk;

  tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk(clk));

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  // Count the cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Crossings in flight, each with its own list
  typedef struct {
    logic [SEQ_W-1:0]    seq;
    tau_t [OUT_TAUS-1:0] items;
    longint              take_cycle;
  } crossing_t;

  crossing_t waiting[$];

  function automatic tau_t [TAU_SORT_K-1:0] random_list();
    tau_t [TAU_SORT_K-1:0] items;
    int filled;
    filled = $urandom_range(0, TAU_SORT_K);
    for (int slot = 0; slot < TAU_SORT_K; slot++) begin
      items[slot] = tau_t'($urandom);
      items[slot].valid = 1'b1;
      if (slot >= filled) begin
        items[slot] = '0;
      end
    end
    return items;
  endfunction

  // Send the list of a crossing and remember when its objects come
  task automatic send_list(input logic [SEQ_W-1:0] seq);
    crossing_t crossing;
    tau_t [TAU_SORT_K-1:0] items;
    logic [TAU_SORT_K-1:0][KEY_W-1:0] keys;
    sideband_t sb;
    items = random_list();
    for (int slot = 0; slot < TAU_SORT_K; slot++) begin
      keys[slot] = KEY_W'({$urandom, $urandom});
    end
    sb = '0;
    sb.valid = 1'b1;
    sb.seq = seq;
    taus.sb   <= sb;
    taus.key  <= keys;
    taus.item <= items;
    crossing.seq = seq;
    crossing.items = items[OUT_TAUS-1:0];
    crossing.take_cycle = cycle + TAU_LIST_WAIT;
    waiting.push_back(crossing);
  endtask

  // Take each crossing TAU_LIST_WAIT cycles after its list and compare with its own list
  always @(posedge clk) begin
    take <= 1'b0;
    if (waiting.size() != 0 && waiting[0].take_cycle == cycle) begin
      take <= 1'b1;
      take_seq <= waiting[0].seq;
    end
  end

  always @(negedge clk) begin
    if (take) begin
      crossing_t crossing;
      crossing = waiting.pop_front();
      checks++;
      if (list_valid !== 1'b1 || list !== crossing.items) begin
        errors++;
        $error("crossing %0d: valid %b, list %h, expected %h", take_seq, list_valid, list,
               crossing.items);
      end
    end
  end

  // Record the most lists waiting at once
  int most_waiting = 0;

  always @(negedge clk) begin
    if (waiting.size() > most_waiting) begin
      most_waiting = waiting.size();
    end
  end

  // Wait the given cycles with no list
  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      taus.sb <= '0;
    end
  endtask

  // Send crossings at the given spacing, from the given sequence number
  task automatic run_lock(input logic [SEQ_W-1:0] first_seq, input int crossings,
                          input int gap_max);
    for (int index = 0; index < crossings; index++) begin
      @(posedge clk);
      send_list(first_seq + SEQ_W'(index));
      idle($urandom_range(XING_CYCLES - 1, gap_max - 1));
    end
  endtask

  initial begin
    int crossings;
    int resyncs;
    logic [SEQ_W-1:0] next_seq;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 2000;
    $display("tb_ro_tau_hold: %0d crossings", crossings);
    taus.sb   = '0;
    taus.key  = '0;
    taus.item = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Steady crossings, every 10 cycles
    $display("[%0t] steady crossings", $time);
    run_lock('0, crossings / 4, XING_CYCLES);

    // Resyncs that restart the sequence while lists still wait
    $display("[%0t] resyncs", $time);
    next_seq = SEQ_W'(crossings / 4);
    resyncs  = 0;
    while (resyncs < crossings / 40) begin
      int lock;
      lock = $urandom_range(1, 12);
      run_lock(next_seq, lock, MAX_GAP);
      next_seq = '0;
      resyncs++;
    end

    // Short locks of one or two crossings, so that two waiting lists share a number
    $display("[%0t] short locks", $time);
    for (int index = 0; index < crossings / 40; index++) begin
      run_lock('0, $urandom_range(1, 2), XING_CYCLES);
    end

    // Sequence numbers that wrap
    $display("[%0t] sequence wrap", $time);
    run_lock(SEQ_W'(256 - 8), crossings / 4, MAX_GAP);

    idle(TAU_LIST_WAIT + 2);
    if (waiting.size() != 0) begin
      errors++;
      $error("%0d crossings never taken", waiting.size());
    end
    $display("checks %0d, errors %0d, at most %0d lists waiting in %0d entries", checks, errors,
             most_waiting, TAU_HOLD_DEPTH);
    if (most_waiting < LISTS_IN_FLIGHT) begin
      errors++;
      $error("at most %0d lists waited, never the %0d of a crossing every %0d cycles",
             most_waiting, LISTS_IN_FLIGHT, XING_CYCLES);
    end
    if (checks == 0) begin
      errors++;
      $error("no crossing checked");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
