// Chain testbench: 24 preprocessors into one instance

module tb_chain;
  import ery_pkg::*;
  import tb_vector_pkg::*;

  localparam int CORE_FIRST = 4;
  localparam int CORE_LAST = CORE_FIRST + 15;
  localparam longint PRE_DRAIN = 2000;
  localparam longint WATCHDOG_BACKSTOP = 5_000_000;
  localparam longint XING = longint'(XING_CYCLES);
  localparam int SOURCE_ERROR_BIT = 24;
  localparam int REPORT_LIMIT = 20;
  localparam string CHAIN_KEYS[5] = '{"orbit_length", "bc0_delay", "lag", "phase", "adc_delay"};

  logic                                clk;
  longint                              cycle;
  logic                                bx_strobe;
  logic                                bc0;
  logic                                rst_n;
  logic   [      NB_W-1:0]             nb_low_out;
  logic   [      NB_W-1:0]             nb_high_out;
  logic   [ NUM_LINKS-1:0]             link_valid;
  logic   [ NUM_LINKS-1:0]             link_start;
  logic   [ NUM_LINKS-1:0][LINK_W-1:0] link_data;
  logic   [ NUM_LINKS-1:0]             pre_strobe;
  logic   [ NUM_LINKS-1:0]             pre_bc0;
  logic   [ NUM_LINKS-1:0]             pre_rst_n;

  string                               case_dir;
  int                                  chain[string];
  string                               source_text[NUM_LINKS];
  bit                                  chain_loaded = 0;
  bit                                  harness_done = 0;
  int                                  pre_loaded = 0;
  int                                  pre_failed_loads = 0;
  int                                  pre_finished = 0;
  int                                  pre_errors = 0;
  int                                  errors = 0;
  int                                  reported = 0;

  tb_clock u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  tb_watchdog #(
      .LIMIT(WATCHDOG_BACKSTOP)
  ) u_backstop (
      .clk(clk)
  );

  // Instance, with its links from the preprocessors
  tb_harness #(
      .RING(0),
      .EXTERNAL_LINKS(1)
  ) u_harness (
      .clk           (clk),
      .cycle         (cycle),
      .bx_strobe     (bx_strobe),
      .bc0           (bc0),
      .strobe_plan   (bx_strobe),
      .bc0_plan      (bc0),
      .rst_n         (rst_n),
      .ring_low_in   ('0),
      .ring_high_in  ('0),
      .nb_low_out    (nb_low_out),
      .nb_high_out   (nb_high_out),
      .ring_start    (-1),
      .ring_planned  (),
      .ext_link_valid(link_valid),
      .ext_link_start(link_start),
      .ext_link_data (link_data)
  );

  // One preprocessor per instance link: the core link of a core column, else the halo link of a
  // neighbour's column
  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_pre
    logic              core_valid;
    logic              core_start;
    logic [LINK_W-1:0] core_data;
    logic              halo_valid;
    logic              halo_start;
    logic [LINK_W-1:0] halo_data;

    tb_pre_unit #(
        .TAG("pre"),
        .PROGRESS_EVERY(64'h7fff_ffff_ffff_ffff)
    ) u_unit (
        .clk       (clk),
        .cycle     (cycle),
        .rst_n     (pre_rst_n[i]),
        .bx_strobe (pre_strobe[i]),
        .bc0       (pre_bc0[i]),
        .core_valid(core_valid),
        .core_start(core_start),
        .core_data (core_data),
        .halo_valid(halo_valid),
        .halo_start(halo_start),
        .halo_data (halo_data)
    );

    if (i >= CORE_FIRST && i <= CORE_LAST) begin : g_core
      assign link_valid[i] = core_valid;
      assign link_start[i] = core_start;
      assign link_data[i]  = core_data;
    end else begin : g_halo
      assign link_valid[i] = halo_valid;
      assign link_start[i] = halo_start;
      assign link_data[i]  = halo_data;
    end

    // Load, run and judge this preprocessor beside the instance
    initial begin
      bit ok;
      wait (chain_loaded);
      u_unit.load($sformatf("%s/pre%0d", case_dir, i), ok);
      if (!ok) pre_failed_loads++;
      pre_loaded++;
      wait (harness_done);
      if (ok) u_unit.drain(PRE_DRAIN);
      pre_errors += u_unit.summary();
      pre_finished++;
    end
  end

  function automatic void fail(input string text);
    errors++;
    if (reported < REPORT_LIMIT) $error("chain: %s", text);
    else if (reported == REPORT_LIMIT) $error("chain: further failures are counted, not printed");
    reported++;
  endfunction

  // Read chain.txt: the settings of the chain and the source of each link
  task automatic load_chain(output bit ok);
    int    fd;
    string text;
    string name;
    int    value;
    int    link;
    int    owner;
    int    column;
    string kind;
    int    skew;
    int    line_number;
    ok = 0;
    fd = $fopen({case_dir, "/chain.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s/chain.txt", case_dir));
      return;
    end
    line_number = 0;
    while ($fgets(text, fd) != 0) begin
      line_number++;
      if (is_blank(text)) continue;
      case (text[0])
        "P": begin
          if ($sscanf(text, "P %s %d", name, value) != 2) fail($sformatf("chain.txt line %0d: bad P line", line_number));
          else chain[name] = value;
        end
        "L": begin
          if ($sscanf(text, "L %d %d %d %s %d", link, owner, column, kind, skew) != 5 || link < 0
              || link >= NUM_LINKS) begin
            fail($sformatf("chain.txt line %0d: bad L line", line_number));
          end else begin
            source_text[link] = $sformatf("%s link of column %0d of the %s instance, model offset %0d", kind,
                                          column, owner < 0 ? "previous" : (owner > 0 ? "next" : "same"), skew);
          end
        end
        default: fail($sformatf("chain.txt line %0d: unknown line %s", line_number, text));
      endcase
    end
    $fclose(fd);
    foreach (source_text[link]) begin
      if (source_text[link] == "") fail($sformatf("chain.txt gives no source of link %0d", link));
    end
    foreach (CHAIN_KEYS[k]) begin
      if (!chain.exists(CHAIN_KEYS[k])) fail($sformatf("chain.txt gives no %s", CHAIN_KEYS[k]));
    end
    ok = errors == 0;
  endtask

  // Crossings of the instance, kept from its strobe and bc0
  bit     xing_running = 0;
  bit     id_locked = 0;
  longint xing_start = 0;
  int     xing_id = 0;
  longint pre_bc0_last = -1;
  longint strobes_compared = 0;
  longint bc0_seen = 0;

  // Lag and phase of every clean header, by link
  int     lag_first   [NUM_LINKS] = '{default: -1};
  int     phase_first [NUM_LINKS] = '{default: -1};
  longint headers_clean[NUM_LINKS] = '{default: 0};
  longint headers_wrong[NUM_LINKS] = '{default: 0};
  longint headers_flagged[NUM_LINKS] = '{default: 0};

  always @(posedge clk) begin
    int lag;
    int phase;
    int orbit;
    if (chain_loaded && !harness_done && rst_n === 1'b1) begin
      orbit = chain["orbit_length"];

      // Every preprocessor takes the instance's strobe, and its bc0 the given crossings earlier
      for (int i = 0; i < NUM_LINKS; i++) begin
        if (pre_rst_n[i] === 1'b1 && pre_strobe[i] !== bx_strobe)
          fail($sformatf("cycle %0d: strobe of preprocessor %0d is %b, the instance's %b", cycle, i,
                         pre_strobe[i], bx_strobe));
      end
      strobes_compared++;
      if (pre_bc0[0] === 1'b1) pre_bc0_last = cycle;
      if (bc0 === 1'b1) begin
        bc0_seen++;
        if (pre_bc0_last < 0 || cycle - pre_bc0_last != XING * chain["bc0_delay"])
          fail($sformatf("cycle %0d: bc0 of the instance %0d cycles after the preprocessors', expected %0d",
                         cycle, cycle - pre_bc0_last, XING * chain["bc0_delay"]));
      end

      // Crossing of this cycle
      if (bx_strobe === 1'b1) begin
        xing_id = !xing_running ? 0 : (xing_id + 1) % orbit;
        if (bc0 === 1'b1) begin
          xing_id = 0;
          id_locked = 1;
        end
        xing_running = 1;
        xing_start = cycle;
      end else if (xing_running && cycle == xing_start + XING) begin
        xing_id = (xing_id + 1) % orbit;
        xing_start = cycle;
      end

      // Lag and phase of each header against the instance's crossing
      for (int i = 0; i < NUM_LINKS; i++) begin
        if (link_valid[i] === 1'b1 && link_start[i] === 1'b1 && id_locked) begin
          if (link_data[i][SOURCE_ERROR_BIT]) begin
            headers_flagged[i]++;
            continue;
          end
          lag = (xing_id - int'(link_data[i][BCID_W-1:0]) + orbit) % orbit;
          phase = int'(cycle - xing_start);
          if (lag_first[i] < 0) begin
            lag_first[i] = lag;
            phase_first[i] = phase;
          end
          headers_clean[i]++;
          if (lag != chain["lag"] || phase != chain["phase"]) begin
            headers_wrong[i]++;
            fail($sformatf("cycle %0d: link %0d header of crossing ID %0d at lag %0d phase %0d, specified lag %0d phase %0d",
                           cycle, i, link_data[i][BCID_W-1:0], lag, phase, chain["lag"], chain["phase"]));
          end
        end
      end
    end
  end

  // Report the lag and phase of every link
  function automatic void lag_report();
    $display("chain: ADC_DELAY %0d, instance bc0 %0d crossings after the preprocessors', specified lag %0d phase %0d (arrival offset %0d), ALIGN_DELAY %0d",
             chain["adc_delay"], chain["bc0_delay"], chain["lag"], chain["phase"],
             XING * chain["lag"] + chain["phase"], u_harness.align_delay);
    for (int i = 0; i < NUM_LINKS; i++) begin
      $display("chain: link %2d (%s): lag %0d phase %0d at the first clean header, %0d clean headers, %0d off the specified lag and phase, %0d flagged",
               i, source_text[i], lag_first[i], phase_first[i], headers_clean[i], headers_wrong[i],
               headers_flagged[i]);
      if (headers_clean[i] == 0) fail($sformatf("link %0d sent no clean header", i));
    end
    $display("chain: strobes compared in %0d cycles, %0d instance bc0 checked against the preprocessors'",
             strobes_compared, bc0_seen);
    if (bc0_seen == 0) fail("the instance never saw bc0");
  endfunction

  task automatic finish_run();
    int failed;
    harness_done = 1;
    wait (pre_finished == pre_loaded);
    u_harness.close(failed);
    if (chain_loaded) lag_report();
    failed += errors + pre_errors;
    $display("chain: %0d preprocessors, %0d errors of the preprocessors, %0d of the chain", pre_loaded, pre_errors,
             errors);
    if (failed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // Watchdog of the instance's script
  always @(posedge clk) begin
    if (cycle > u_harness.watchdog_limit) begin
      fail($sformatf("watchdog expired at cycle %0d", cycle));
      finish_run();
    end
  end

  initial begin
    bit ok;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("+case=<dir> missing");
      finish_run();
    end
    load_chain(ok);
    if (!ok) finish_run();
    chain_loaded = 1;
    wait (pre_loaded == NUM_LINKS);
    if (pre_failed_loads != 0) begin
      fail($sformatf("%0d preprocessor folders cannot be loaded", pre_failed_loads));
      finish_run();
    end
    u_harness.run(case_dir, "tb", -1);
    finish_run();
  end

endmodule
