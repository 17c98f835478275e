// Global merge unit testbench

module tb_gl_rank #(
    parameter int N = 3,
    parameter int S = 6,
    parameter int K = 8,
    parameter int LANES = 2,
    parameter int ET_W = 4
);

  localparam int GROUPS = S / LANES;
  localparam int GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;
  localparam int COUNT_W = $clog2(K + 1);
  localparam int INPUT_W = $clog2(N);
  localparam int SLOT_W = S > 1 ? $clog2(S) : 1;
  localparam int EXTRA_W = 6;
  localparam int ITEM_W = INPUT_W + SLOT_W + ET_W + EXTRA_W;
  localparam int WATCHDOG_CYCLES = 200000;

  // The merge holds its slots until the list leaves, so a crossing may start no sooner than
  // this many cycles after the start of the one before.
  localparam int PERIOD_MIN = GROUPS + $clog2(N);

  typedef struct packed {
    logic [INPUT_W-1:0] source;
    logic [SLOT_W-1:0]  slot;
    logic [ET_W-1:0]    et;
    logic [EXTRA_W-1:0] extra;
  } item_t;

  typedef struct {
    int unsigned last_group;
    int count;
    item_t item[K];
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;
  int lists_checked = 0;
  int latency = -1;
  string test_name;
  int crossings;

  logic in_valid;
  logic [GROUP_W-1:0] in_group;
  logic [N-1:0][LANES-1:0] in_present;
  logic [N-1:0][LANES-1:0][ET_W-1:0] in_et;
  item_t [N-1:0][LANES-1:0] in_item;
  logic out_valid;
  logic [COUNT_W-1:0] out_count;
  item_t [K-1:0] out_item;

  logic present[N][S];
  item_t item[N][S];
  expect_t expected[$];

  ery_gl_rank #(
      .N(N),
      .S(S),
      .K(K),
      .LANES(LANES),
      .ET_W(ET_W),
      .ITEM_W(ITEM_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_group(in_group),
      .in_present(in_present),
      .in_et(in_et),
      .in_item(in_item),
      .out_valid(out_valid),
      .out_count(out_count),
      .out_item(out_item)
  );

  always #1 clk = !clk;

  tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk(clk));

  always @(posedge clk) cycle++;

  // Fill the lists of one crossing, each in descending ET with its empty slots last
  task automatic fill_crossing(string mode);
    for (int i = 0; i < N; i++) begin
      int count;
      int et[S];
      case (mode)
        "full":  count = S;
        "none":  count = 0;
        default: count = $urandom_range(2) == 0 ? S : $urandom_range(S);
      endcase
      for (int s = 0; s < S; s++) begin
        et[s] = mode == "ties" ? $urandom_range(1) : $urandom_range((1 << ET_W) - 1);
      end
      for (int s = 0; s < S; s++) begin
        for (int t = s + 1; t < S; t++) begin
          if (et[t] > et[s]) begin
            int swap = et[s];
            et[s] = et[t];
            et[t] = swap;
          end
        end
      end
      for (int s = 0; s < S; s++) begin
        present[i][s] = s < count;
        item[i][s] = '{
            source: INPUT_W'(i),
            slot: SLOT_W'(s),
            et: ET_W'(et[s]),
            extra: EXTRA_W'($urandom)
        };
        if (s >= count) begin
          // Empty slots carry stray bits, which the merge must ignore
          item[i][s] = ITEM_W'({$urandom, $urandom});
        end
      end
    end
  endtask

  // Reference: order the valid objects by ET, input and slot, and keep the first K
  function automatic expect_t reference_list();
    expect_t list;
    item_t   pool [$];
    for (int i = 0; i < N; i++) begin
      for (int s = 0; s < S; s++) begin
        if (present[i][s]) begin
          pool.push_back(item[i][s]);
        end
      end
    end
    for (int a = 0; a < pool.size(); a++) begin
      int best = a;
      for (int b = a + 1; b < pool.size(); b++) begin
        if (pool[b].et > pool[best].et || (pool[b].et == pool[best].et
            && (pool[b].source < pool[best].source
                || (pool[b].source == pool[best].source && pool[b].slot < pool[best].slot)))) begin
          best = b;
        end
      end
      if (best != a) begin
        item_t swap = pool[a];
        pool[a] = pool[best];
        pool[best] = swap;
      end
    end
    list.count = pool.size() < K ? pool.size() : K;
    for (int k = 0; k < K; k++) begin
      list.item[k] = k < list.count ? pool[k] : '0;
    end
    return list;
  endfunction

  task automatic drive_idle();
    @(negedge clk);
    in_valid   = 1'b0;
    in_group   = '0;
    in_present = '0;
    in_et      = '0;
    in_item    = '0;
  endtask

  // Drive the groups of one crossing on consecutive cycles, then idle up to the period
  task automatic drive_crossing(string mode, int period);
    expect_t list;
    fill_crossing(mode);
    list = reference_list();
    for (int g = 0; g < GROUPS; g++) begin
      @(negedge clk);
      in_valid = 1'b1;
      in_group = GROUP_W'(g);
      for (int i = 0; i < N; i++) begin
        for (int l = 0; l < LANES; l++) begin
          in_present[i][l] = present[i][g*LANES+l];
          in_et[i][l] = item[i][g*LANES+l].et;
          in_item[i][l] = item[i][g*LANES+l];
        end
      end
    end
    list.last_group = cycle;
    expected.push_back(list);
    for (int idle = GROUPS; idle < period; idle++) begin
      drive_idle();
    end
  endtask

  // Compare each list with the reference, and keep the latency fixed
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("cycle %0d: list without a crossing", cycle);
        errors++;
      end else begin
        automatic expect_t list = expected.pop_front();
        if (latency < 0) begin
          latency = cycle - list.last_group;
          $display("[%0d] latency %0d cycles after the last group", cycle, latency);
        end else if (cycle - list.last_group != latency) begin
          $error("cycle %0d: latency %0d, earlier %0d", cycle, cycle - list.last_group, latency);
          errors++;
        end
        if (int'(out_count) != list.count) begin
          $error("cycle %0d: count %0d, expected %0d", cycle, out_count, list.count);
          errors++;
        end
        for (int k = 0; k < K; k++) begin
          if (out_item[k] !== list.item[k]) begin
            $error("cycle %0d: slot %0d is %h, expected %h", cycle, k, out_item[k], list.item[k]);
            errors++;
          end
        end
        lists_checked++;
      end
    end
    if (expected.size() != 0 && cycle - expected[0].last_group > 4 * PERIOD_MIN) begin
      $error("cycle %0d: list never came out", cycle);
      errors++;
      void'(expected.pop_front());
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("crossings=%d", crossings)) begin
      crossings = 200;
    end
    $display("merge test %s: %0d inputs of %0d slots into %0d, %0d lanes, %0d-bit ET", test_name,
             N, S, K, LANES, ET_W);
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < crossings; n++) begin
      automatic string mode = test_name;
      if (mode == "mixed") begin
        case ($urandom_range(
            3
        ))
          0: mode = "full";
          1: mode = "none";
          2: mode = "ties";
          default: mode = "random";
        endcase
      end
      drive_crossing(mode, $urandom_range(1) == 0 ? PERIOD_MIN : PERIOD_MIN + $urandom_range(6));
      if (n % 50 == 49 || n == crossings - 1) begin
        $display("[%0d] %0d crossings driven, %0d lists checked", cycle, n + 1, lists_checked);
      end
    end
    repeat (4 * PERIOD_MIN) drive_idle();
    if (expected.size() != 0) begin
      $error("%0d lists never came out", expected.size());
      errors++;
    end
    if (lists_checked == 0) begin
      $error("no list was checked");
      errors++;
    end
    $display("%0d lists checked, %0d errors", lists_checked, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
