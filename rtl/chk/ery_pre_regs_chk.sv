// Preprocessor register checker

module ery_pre_regs_chk
  import ery_pkg::*;
  import ery_pre_pkg::*;
  import ery_pre_regs_pkg::*;
#(
    localparam int BLOCK_COUNTERS = 5
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    // Settings and commands
    input pre_channel_t [PRE_CHANNELS-1:0] shadow_channel,
    input pre_block_t                      shadow_block,
    input pre_channel_t [PRE_CHANNELS-1:0] active_channel,
    input pre_block_t                     active_block,
    input logic                           configured,
    input logic         [     BCID_W-1:0] orbit_length,
    input logic         [ADC_DELAY_W-1:0] adc_delay,
    input logic                           resync,
    input logic                           clear,

    // Settings switch
    input logic set_armed,
    input logic set_in_flight,
    input logic set_started,
    input logic set_load,

    // Status and spy
    input logic phase_locked,
    input logic bcid_locked,
    input logic spy_armed,
    input logic spy_done,
    input logic spy_arm,

    // Events and counters
    input logic                                            missing,
    input logic                                            beat_error,
    input logic                                            strobe_err,
    input logic                                            bc0_err,
    input logic                                            header,
    input logic [   PRE_CHANNELS-1:0]                      rate,
    input logic [  PRE_CHANNEL_W:0]                        sat_pulses,
    input logic                                            error_frame,
    input logic [ BLOCK_COUNTERS-1:0][COUNTER_W-1:0]       count,
    input logic [      COUNTER_W-1:0]                      sat_count,
    input logic [   PRE_CHANNELS-1:0][COUNTER_W-1:0]       rate_count
);

  // Register spans of the map
  localparam logic [APB_ADDR_W-1:0] CHANNEL_LAST = 16'h13FF;
  localparam logic [APB_ADDR_W-1:0] SPY_LAST = 16'h47FF;
  localparam logic [APB_STRB_W-1:0] FULL_STRB = '1;
  localparam int MAX_SPY_WAIT = 12;

  logic [APB_ADDR_W-1:0] addr;
  logic setup;
  logic busy;
  logic shadow_address;
  logic spy_read;
  logic write_done;
  logic [BLOCK_COUNTERS-1:0] increment;
  logic [APB_DATA_W-1:0] status;
  logic in_run_q;
  logic write_done_q;
  logic busy_q;
  logic set_load_q;
  logic clear_q;
  logic [PRE_CHANNELS-1:0] rate_event_q;
  pre_channel_t [PRE_CHANNELS-1:0] shadow_q;
  pre_channel_t [PRE_CHANNELS-1:0] active_q;
  logic [PRE_CHANNELS-1:0][COUNTER_W-1:0] rate_count_q;

  assign addr = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign setup = psel && !penable;
  assign busy = set_armed || set_in_flight;
  assign shadow_address = (addr >= PRE_REG_SAT_HIGH && addr <= PRE_REG_LINK_CFG)
                       || (addr >= PRE_REG_CHANNEL_BASE && addr <= CHANNEL_LAST && addr[3:2] != 2'd3);
  assign spy_read = !pwrite && addr >= PRE_REG_SPY_BASE && addr <= SPY_LAST && addr[3:2] != 2'd3;
  assign write_done = pready && !pslverr && pwrite;

  // Events of the block counters, in the unit's slot order
  assign increment = {bc0_err, strobe_err, header && error_frame, beat_error, missing};

  always_comb begin
    status = '0;
    status[PRE_STATUS_PHASE_LOCKED] = phase_locked;
    status[PRE_STATUS_BCID_LOCKED] = bcid_locked;
    status[PRE_STATUS_SET_ARMED] = set_armed;
    status[PRE_STATUS_SET_IN_FLIGHT] = set_in_flight;
    status[PRE_STATUS_CONFIGURED] = configured;
    status[PRE_STATUS_SPY_ARMED] = spy_armed;
    status[PRE_STATUS_SPY_DONE] = spy_done;
  end

  // Handshake
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && prdata == '0)
  else $error("transfer completed in reset");

  a_no_wait_state :
  assert property (@(posedge clk) rst_n && setup && !spy_read |=> pready)
  else $error("register transfer at %h took a wait state", $past(addr));

  a_spy_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   setup && spy_read |=> ##[0:MAX_SPY_WAIT] pready)
  else $error("spy read took more than %0d wait states", MAX_SPY_WAIT);

  a_quiet_without_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> !pslverr && prdata == '0);

  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pready && (pwrite || pslverr) |-> prdata == '0)
  else $error("write or refused transfer returned %h", $sampled(prdata));

  // Refusals the map requires
  a_busy_shadow_write :
  assert property (@(posedge clk) rst_n && setup && pwrite && shadow_address && busy |=> pslverr)
  else $error("shadow write at %h accepted during a switch", $past(addr));

  a_busy_arm :
  assert property (@(posedge clk)
                   rst_n && setup && pwrite && addr == PRE_REG_CTRL && pwdata[PRE_CTRL_SET_ARM] && busy
                   |=> pslverr)
  else $error("SET_ARM accepted during a switch");

  a_partial_write :
  assert property (@(posedge clk) rst_n && setup && pwrite && pstrb != FULL_STRB |=> pslverr)
  else $error("write with pstrb %b accepted", $past(pstrb));

  a_orbit_length_range :
  assert property (@(posedge clk)
                   rst_n && setup && pwrite && addr == PRE_REG_ORBIT_LENGTH
                   && pwdata[BCID_W-1:0] < BCID_W'(ORBIT_LENGTH_MIN) |=> pslverr);

  a_adc_delay_range :
  assert property (@(posedge clk)
                   rst_n && setup && pwrite && addr == PRE_REG_ADC_DELAY
                   && pwdata[ADC_DELAY_W-1:0] > ADC_DELAY_W'(ADC_DELAY_MAX) |=> pslverr);

  a_spy_write :
  assert property (@(posedge clk)
                   rst_n && setup && pwrite && addr >= PRE_REG_SPY_BASE && addr <= SPY_LAST |=> pslverr);

  // Settings stay in their legal ranges
  a_orbit_length_legal :
  assert property (@(posedge clk) rst_n |-> orbit_length >= BCID_W'(ORBIT_LENGTH_MIN));

  a_adc_delay_legal :
  assert property (@(posedge clk) rst_n |-> adc_delay <= ADC_DELAY_W'(ADC_DELAY_MAX));

  // A refused transfer starts no command
  a_refused_no_command :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pslverr |-> !resync && !clear);

  a_refused_no_arm :
  assert property (@(posedge clk) rst_n && pready && pslverr && !set_armed |=> !set_armed);

  a_command_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) resync || clear |-> write_done)
  else $error("command outside the access phase of a write");

  // Settings switch
  a_switch_states :
  assert property (@(posedge clk) disable iff (!rst_n) !(set_armed && set_in_flight))
  else $error("switch both armed and in flight");

  a_started_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) set_started |-> set_armed)
  else $error("switch start without an armed switch");

  a_load_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) set_load |-> set_in_flight)
  else $error("settings load without a switch in flight");

  a_armed_held :
  assert property (@(posedge clk) rst_n && set_armed && !set_started |=> set_armed);

  a_start_in_flight :
  assert property (@(posedge clk) rst_n && set_armed && set_started |=> !set_armed && set_in_flight);

  a_flight_held :
  assert property (@(posedge clk) rst_n && set_in_flight && !set_load |=> set_in_flight);

  a_flight_ends :
  assert property (@(posedge clk) rst_n && set_load |=> !set_in_flight && configured);

  a_flight_from_armed :
  assert property (@(posedge clk) rst_n && !set_in_flight && !set_armed |=> !set_in_flight);

  a_configured_by_load :
  assert property (@(posedge clk) rst_n |=> configured == ($past(configured) || $past(set_load)))
  else $error("CONFIGURED changed without a load");

  a_shadow_block_held :
  assert property (@(posedge clk) rst_n && busy |=> $stable(shadow_block))
  else $error("shadow block settings changed during a switch");

  a_shadow_block_by_write :
  assert property (@(posedge clk) rst_n && !write_done |=> $stable(shadow_block))
  else $error("shadow block settings changed without a write");

  a_active_block :
  assert property (@(posedge clk)
                   rst_n |=> active_block == ($past(set_load) ? $past(shadow_block) : $past(active_block)))
  else $error("active block settings changed outside a load");

  a_block_reset :
  assert property (@(posedge clk) !rst_n |=> active_block == PRE_BLOCK_RESET && shadow_block == PRE_BLOCK_RESET);

  // Keep the last cycle of the channel arrays
  // The channel and rate assertions compare with these copies instead of sampled-value
  // functions, which one simulator gets wrong for signals inside a generate loop.
  always_ff @(posedge clk) begin
    in_run_q      <= rst_n;
    write_done_q  <= write_done;
    busy_q        <= busy;
    set_load_q    <= set_load;
    clear_q       <= clear;
    rate_event_q  <= header ? rate : '0;
    shadow_q      <= shadow_channel;
    active_q      <= active_channel;
    rate_count_q  <= rate_count;
  end

  for (genvar channel = 0; channel < PRE_CHANNELS; channel++) begin : g_channel
    a_shadow_held :
    assert property (@(posedge clk)
                     in_run_q && rst_n && busy_q |-> shadow_channel[channel] == shadow_q[channel])
    else $error("shadow channel %0d changed during a switch", channel);

    a_shadow_by_write :
    assert property (@(posedge clk)
                     in_run_q && rst_n && !write_done_q |-> shadow_channel[channel] == shadow_q[channel])
    else $error("shadow channel %0d changed without a write", channel);

    a_active :
    assert property (@(posedge clk)
                     in_run_q && rst_n
                     |-> active_channel[channel] == (set_load_q ? shadow_q[channel] : active_q[channel]))
    else $error("active channel %0d changed outside a load", channel);

    a_channel_reset :
    assert property (@(posedge clk)
                     !rst_n |=> active_channel[channel] == PRE_CHANNEL_RESET
                     && shadow_channel[channel] == PRE_CHANNEL_RESET);
  end

  // Reads return the value of the setup cycle
  a_read_status :
  assert property (@(posedge clk)
                   rst_n && setup && !pwrite && addr == PRE_REG_STATUS |=> prdata == $past(status))
  else $error("STATUS read returned %h", $sampled(prdata));

  a_read_missing :
  assert property (@(posedge clk)
                   rst_n && setup && !pwrite && addr == PRE_REG_MISSING_FRAMES |=> prdata == $past(count[0]));

  a_read_sat_pulses :
  assert property (@(posedge clk)
                   rst_n && setup && !pwrite && addr == PRE_REG_SAT_PULSES |=> prdata == $past(sat_count));

  // Counters step by their events, saturate and clear
  for (genvar slot = 0; slot < BLOCK_COUNTERS; slot++) begin : g_counter
    a_counter_reset :
    assert property (@(posedge clk) !rst_n |=> count[slot] == '0);

    a_counter_clear :
    assert property (@(posedge clk) rst_n && clear |=> count[slot] == '0)
    else $error("counter %0d not cleared", slot);

    a_counter_counts :
    assert property (@(posedge clk)
                     rst_n && !clear
                     |=> count[slot] == ($past(increment[slot]) && $past(count[slot]) != '1
                                         ? $past(count[slot]) + 1'b1 : $past(count[slot])))
    else $error("counter %0d is %h after %h and event %b", slot, $sampled(count[slot]),
                $past(count[slot]), $past(increment[slot]));
  end

  a_sat_clear :
  assert property (@(posedge clk) rst_n && clear |=> sat_count == '0);

  a_sat_counts :
  assert property (@(posedge clk)
                   rst_n && !clear && header
                   |=> sat_count == (33'($past(sat_count)) + 33'($past(sat_pulses)) > 33'(32'hFFFF_FFFF)
                                     ? '1 : $past(sat_count) + COUNTER_W'($past(sat_pulses))))
  else $error("SAT_PULSES is %h after %h and %0d", $sampled(sat_count), $past(sat_count),
              $past(sat_pulses));

  a_sat_still :
  assert property (@(posedge clk) rst_n && !clear && !header |=> $stable(sat_count));

  for (genvar channel = 0; channel < PRE_CHANNELS; channel++) begin : g_rate
    a_rate_clear :
    assert property (@(posedge clk) in_run_q && rst_n && clear_q |-> rate_count[channel] == '0);

    a_rate_counts :
    assert property (@(posedge clk)
                     in_run_q && rst_n && !clear_q
                     |-> rate_count[channel] == (rate_event_q[channel] && rate_count_q[channel] != '1
                                                 ? rate_count_q[channel] + 1'b1 : rate_count_q[channel]))
    else $error("RATE[%0d] is %h after %h", channel, rate_count[channel], rate_count_q[channel]);
  end

  // Spy status follows its arm
  a_spy_arm_status :
  assert property (@(posedge clk) rst_n && spy_arm |=> spy_armed && !spy_done);

  // Cases worth reaching
  c_shadow_refused_armed :
  cover property (@(posedge clk) rst_n && pready && pslverr && pwrite && set_armed);

  c_shadow_refused_in_flight :
  cover property (@(posedge clk) rst_n && setup && pwrite && shadow_address && set_in_flight);

  c_clear_with_increment :
  cover property (@(posedge clk) rst_n && clear && (|increment || (header && |rate)));

  c_switch_done :
  cover property (@(posedge clk) rst_n && set_in_flight && set_load);

  c_spy_read_waits :
  cover property (@(posedge clk) rst_n && setup && spy_read ##1 !pready [* 8]);

endmodule

bind ery_pre_regs ery_pre_regs_chk u_pre_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .shadow_channel(shadow_channel),
    .shadow_block(shadow_block),
    .active_channel(active_channel),
    .active_block(active_block),
    .configured(configured),
    .orbit_length(orbit_length),
    .adc_delay(adc_delay),
    .resync(ctrl.resync),
    .clear(clear_now),
    .set_armed(set_armed),
    .set_in_flight(set_in_flight),
    .set_started(ctrl.set_started),
    .set_load(ctrl.set_load),
    .phase_locked(ctrl.phase_locked),
    .bcid_locked(ctrl.bcid_locked),
    .spy_armed(spy.armed),
    .spy_done(spy.done),
    .spy_arm(spy_arm_now),
    .missing(ctrl.missing),
    .beat_error(ctrl.beat_error),
    .strobe_err(ctrl.strobe_err),
    .bc0_err(ctrl.bc0_err),
    .header(counts.header),
    .rate(counts.rate),
    .sat_pulses(counts.sat_pulses),
    .error_frame(counts.error_frame),
    .count(count),
    .sat_count(sat_count),
    .rate_count(rate_count)
);
