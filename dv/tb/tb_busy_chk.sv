// Derandomizer occupancy and busy at the ports

module tb_busy_chk
  import ery_pkg::*;
  import ery_regs_pkg::*;
#(
    parameter int REPORT_LIMIT = 10
) (
    input logic                  clk,
    input longint                cycle,
    input logic                  rst_n,
    input logic                  bx_strobe,
    input logic                  l1a,
    input logic                  busy,
    input logic                  tvalid,
    input logic                  tready,
    input logic                  tlast,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic                  pslverr
);

  localparam int EVENTS = DERAND_EVENTS;
  localparam longint XING = longint'(XING_CYCLES);
  localparam longint NEVER = -1;

  bit     enabled = 0;
  bit     compare = 1;
  int     occupancy = 0;
  int     threshold = BUSY_THRESHOLD_RESET;
  bit     locked = 0;
  bit     first_cycle = 0;
  bit     taken_in_crossing = 0;
  longint next_start = NEVER;
  bit     expected_before = 1;

  // Figures over the whole run
  longint accepts = 0;
  longint taken = 0;
  longint dropped = 0;
  longint events_sent = 0;
  int     occupancy_max = 0;
  longint cycles_checked = 0;
  longint busy_cycles = 0;
  longint mismatches = 0;
  longint mismatches_one_late = 0;
  int     errors = 0;

  task automatic enable();
    enabled = 1;
    compare = !$test$plusargs("no_busy_compare");
    if (compare) $display("busy check: on, BUSY_THRESHOLD %0d after reset", threshold);
    else $display("busy check: counting accepts and events only, busy is not compared on this run");
  endtask

  function automatic void fail(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) $error("busy check: %s", message);
    else if (errors == REPORT_LIMIT + 1) $error("busy check: further mismatches not shown");
  endfunction

  wire write_done = psel && penable && pready && pwrite && !pslverr;

  always @(posedge clk) begin
    bit expected;
    int change;
    if (!enabled) begin
      // Off
    end else if (rst_n !== 1'b1) begin
      occupancy = 0;
      threshold = BUSY_THRESHOLD_RESET;
      locked = 0;
      first_cycle = 1;
      taken_in_crossing = 0;
      next_start = NEVER;
      expected_before = 1;
    end else begin
      // Compare busy with the occupancy held in this cycle
      expected = first_cycle ? 1'b1 : (EVENTS - occupancy) < threshold;
      if (compare) cycles_checked++;
      if (busy === 1'b1) busy_cycles++;
      if (compare && busy !== expected) begin
        mismatches++;
        if (busy === expected_before) mismatches_one_late++;
        fail($sformatf("busy %b at cycle %0d, expected %b with %0d events held and BUSY_THRESHOLD %0d",
                       busy, cycle, expected, occupancy, threshold));
      end
      expected_before = expected;
      first_cycle = 0;

      // Follow the crossings, which these cases never step or resync. A crossing starts on time
      // without its strobe.
      if (bx_strobe === 1'b1 && locked && cycle != next_start) begin
        fail($sformatf("strobe at cycle %0d off the crossing phase", cycle));
      end
      if ((bx_strobe === 1'b1 && !locked) || (locked && cycle == next_start)) begin
        locked = 1;
        next_start = cycle + XING;
        taken_in_crossing = 0;
      end

      // Apply the accept rule and count the events whose last word is sent
      change = 0;
      if (l1a === 1'b1 && locked) begin
        accepts++;
        if (occupancy < EVENTS && !taken_in_crossing) begin
          taken++;
          taken_in_crossing = 1;
          change++;
        end else begin
          dropped++;
        end
      end
      if (tvalid === 1'b1 && tready === 1'b1 && tlast === 1'b1) begin
        events_sent++;
        change--;
        if (occupancy == 0) fail($sformatf("event ends at cycle %0d with no accept held", cycle));
      end
      occupancy += change;
      if (occupancy > occupancy_max) occupancy_max = occupancy;

      // Follow BUSY_THRESHOLD and refuse a resync, which this check does not model
      if (write_done && paddr[APB_ADDR_W-1:2] == REG_BUSY_THRESHOLD[APB_ADDR_W-1:2]) begin
        threshold = int'(pwdata[3:0]);
      end
      if (write_done && paddr[APB_ADDR_W-1:2] == REG_CTRL[APB_ADDR_W-1:2] && pwdata[CTRL_RESYNC]) begin
        fail($sformatf("resync at cycle %0d, which the busy check does not follow", cycle));
      end
    end
  end

  function automatic void report();
    if (!enabled) return;
    $display("busy check: %0d accepts, %0d taken, %0d dropped, %0d events sent, largest occupancy %0d of %0d",
             accepts, taken, dropped, events_sent, occupancy_max, EVENTS);
    $display("busy check: busy compared on %0d cycles, high on %0d, %0d mismatches (%0d of them match the rule one cycle late)",
             cycles_checked, busy_cycles, mismatches, mismatches_one_late);
    if (occupancy != 0) fail($sformatf("%0d accepts taken but never read out", occupancy));
  endfunction

endmodule
