// Ring testbench of six instances

module tb_ring;
  import ery_pkg::*;

  localparam int LATENCY_LIMIT = 80;
  localparam int REPORT_LIMIT = 20;
  // Start the shared traffic far enough ahead for every harness to see the cycle in time
  localparam longint START_MARGIN = 4;
  localparam longint UNKNOWN = -1;

  logic                                  clk;
  longint                                cycle;
  logic                                  bx_strobe;
  logic                                  bc0;
  logic   [NUM_INSTANCES-1:0]            strobe_plan;
  logic   [NUM_INSTANCES-1:0]            bc0_plan;
  logic   [NUM_INSTANCES-1:0]            rst_n;
  logic   [NUM_INSTANCES-1:0][ NB_W-1:0] low_out;
  logic   [NUM_INSTANCES-1:0][ NB_W-1:0] high_out;
  longint                                ring_start = UNKNOWN;
  longint                                planned        [NUM_INSTANCES];
  longint                                watchdog       [NUM_INSTANCES];

  // Results handed over by each instance
  bit                                    finished       [NUM_INSTANCES] = '{default: 0};
  bit                                    closed         [NUM_INSTANCES] = '{default: 0};
  int                                    failed         [NUM_INSTANCES] = '{default: 0};
  longint                                latency        [NUM_INSTANCES];
  int                                    align_delay    [NUM_INSTANCES];
  int                                    latest_arrival [NUM_INSTANCES];

  string                                 ring_dir;
  bit                                    go = 0;
  bit                                    close_now = 0;
  bit                                    ending = 0;
  int                                    errors = 0;
  int                                    reported = 0;

  function automatic void fail(input string message);
    errors++;
    if (reported < REPORT_LIMIT) $error("ring: %s", message);
    else if (reported == REPORT_LIMIT) $error("ring: further errors not shown");
    reported++;
  endfunction

  tb_clock u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // Every instance takes the strobe and bc0 planned by instance 0
  assign bx_strobe = strobe_plan[0];
  assign bc0 = bc0_plan[0];

  for (genvar k = 0; k < NUM_INSTANCES; k++) begin : g_instance
    localparam int LOW = (k + NUM_INSTANCES - 1) % NUM_INSTANCES;
    localparam int HIGH = (k + 1) % NUM_INSTANCES;

    // Ring wiring: the high output feeds the low input of the next instance, and the low output
    // the high input of the previous one
    tb_harness #(
        .RING(1)
    ) u_harness (
        .clk         (clk),
        .cycle       (cycle),
        .bx_strobe   (bx_strobe),
        .bc0         (bc0),
        .strobe_plan (strobe_plan[k]),
        .bc0_plan    (bc0_plan[k]),
        .rst_n       (rst_n[k]),
        .ring_low_in (high_out[LOW]),
        .ring_high_in(low_out[HIGH]),
        .nb_low_out  (low_out[k]),
        .nb_high_out (high_out[k]),
        .ring_start  (ring_start),
        .ring_planned(planned[k]),
        .ext_link_valid('0),
        .ext_link_start('0),
        .ext_link_data ('0)
    );

    assign watchdog[k] = u_harness.watchdog_limit;

    // Play the instance's own vectors and hand its figures over
    initial begin
      wait (go);
      u_harness.run($sformatf("%s/inst%0d", ring_dir, k), $sformatf("inst%0d", k), k);
      latency[k] = u_harness.u_scoreboard.latency;
      align_delay[k] = u_harness.align_delay;
      latest_arrival[k] = u_harness.latest_arrival;
      finished[k] = 1;
    end

    initial begin
      wait (close_now);
      u_harness.close(failed[k]);
      closed[k] = 1;
    end
  end

  // Start the traffic once every instance has planned its first crossing, or stopped early
  always @(posedge clk) begin
    longint latest;
    bit     ready;
    if (ring_start == UNKNOWN) begin
      ready  = 1;
      latest = cycle + START_MARGIN;
      foreach (planned[k]) begin
        if (planned[k] < 0 && !finished[k]) ready = 0;
        else if (planned[k] > latest) latest = planned[k];
      end
      if (ready) ring_start = latest;
    end
  end

  // Check that the six scripts ask for the same strobe and bc0
  always @(posedge clk) begin
    for (int k = 1; k < NUM_INSTANCES; k++) begin
      if (strobe_plan[k] !== strobe_plan[0] || bc0_plan[k] !== bc0_plan[0]) begin
        fail($sformatf("instance %0d plans strobe %b bc0 %b at cycle %0d, instance 0 strobe %b bc0 %b",
                       k, strobe_plan[k], bc0_plan[k], cycle, strobe_plan[0], bc0_plan[0]));
      end
    end
  end

  // Latency of the ring, counted from the latest link of all six instances
  task automatic check_latency();
    int     ring_arrival;
    longint ring_latency;
    longint from_ring;
    longint slack;
    ring_arrival = 0;
    foreach (align_delay[k]) begin
      if (latest_arrival[k] > ring_arrival) ring_arrival = latest_arrival[k];
    end

    // The latency of a ring is specified for one ALIGN_DELAY only. Each scoreboard has checked
    // its own instance's latency already.
    foreach (align_delay[k]) begin
      if (align_delay[k] != align_delay[0]) begin
        $display("ring: instance %0d runs with ALIGN_DELAY %0d, instance 0 with %0d, so the ring latency is not checked",
                 k, align_delay[k], align_delay[0]);
        return;
      end
    end

    // ALIGN_DELAY above the smallest good value for the ring adds to every latency
    slack = longint'(align_delay[0] - (ring_arrival + ALIGN_DELAY_MIN));
    ring_latency = UNKNOWN;
    foreach (latency[k]) begin
      if (latency[k] == UNKNOWN) begin
        fail($sformatf("the latency of instance %0d was not measured", k));
        continue;
      end
      from_ring = latency[k] - longint'(ring_arrival - latest_arrival[k]);
      if (ring_latency == UNKNOWN) ring_latency = from_ring;
      else if (from_ring != ring_latency) begin
        fail($sformatf("instance %0d has a latency of %0d cycles from the ring's latest link, instance 0 %0d",
                       k, from_ring, ring_latency));
      end
      if (latency[k] - slack > longint'(LATENCY_LIMIT)) begin
        fail($sformatf("instance %0d sees its frames %0d cycles after its own latest link, above %0d",
                       k, latency[k] - slack, LATENCY_LIMIT));
      end
      $display("ring: instance %0d, latest link arrival %0d, latency %0d from its own latest link",
               k, latest_arrival[k], latency[k]);
    end
    if (ring_latency != UNKNOWN && ring_latency - slack != longint'(LATENCY)) begin
      fail($sformatf("latency %0d cycles from the ring's latest link at ALIGN_DELAY %0d, specified %0d at ALIGN_DELAY %0d",
                     ring_latency, align_delay[0], LATENCY, ring_arrival + ALIGN_DELAY_MIN));
    end
    $display("ring: latency %0d cycles from the ring's latest link (arrival %0d, ALIGN_DELAY %0d)",
             ring_latency, ring_arrival, align_delay[0]);
  endtask

  task automatic finish_run();
    int total;
    close_now = 1;
    foreach (closed[k]) wait (closed[k]);
    total = errors;
    foreach (failed[k]) begin
      total += failed[k];
      $display("ring: instance %0d, %0d errors", k, failed[k]);
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("ring: %0d errors", total);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // Watchdog
  always @(posedge clk) begin
    foreach (watchdog[k]) begin
      if (!ending && cycle > watchdog[k]) begin
        ending = 1;
        fail($sformatf("watchdog of instance %0d expired at cycle %0d", k, cycle));
        finish_run();
      end
    end
  end

  initial begin
    if (!$value$plusargs("ring=%s", ring_dir)) begin
      fail("+ring=<dir> missing");
      finish_run();
    end
    $display("ring: case %s", ring_dir);
    go = 1;
    foreach (finished[k]) wait (finished[k]);
    ending = 1;
    check_latency();
    finish_run();
  end

endmodule
