// Global register checker

module ery_gl_regs_chk
  import ery_pkg::*;
  import ery_gl_pkg::*;
  import ery_gl_regs_pkg::*;
#(
    localparam int COUNTERS = 4 + GL_INPUTS + 2 * GL_CONDS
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
    input gl_menu_t                     shadow,
    input logic     [       BCID_W-1:0] orbit_length,
    input logic     [FRAME_DELAY_W-1:0] frame_delay,
    input logic                         resync,

    // Menu switch
    input logic        menu_armed,
    input logic        menu_in_flight,
    input logic        menu_started,
    input logic        menu_done,
    input gl_menu_t    active,
    input logic        menu_load,
    input logic [15:0] active_menu_id,

    // Events and counters
    input logic                                phase_locked,
    input logic                                bcid_locked,
    input logic                                strobe_err,
    input logic                                bc0_err,
    input logic                                skipped,
    input logic [GL_INPUTS-1:0]                missed,
    input logic                                sent,
    input logic                                request,
    input logic [ GL_CONDS-1:0]                passed,
    input logic [ GL_CONDS-1:0]                accepted,
    input logic [ COUNTERS-1:0][COUNTER_W-1:0] count
);

  // Counter slots, in the order of the unit's counter array
  localparam int SLOT_REQUEST = 0;
  localparam int SLOT_SKIPPED = 1;
  localparam int SLOT_STROBE_ERR = 2;
  localparam int SLOT_BC0_ERR = 3;
  localparam int SLOT_MISSED = 4;
  localparam int SLOT_PASSED = SLOT_MISSED + GL_INPUTS;
  localparam int SLOT_ACCEPTED = SLOT_PASSED + GL_CONDS;
  localparam logic [APB_STRB_W-1:0] FULL_STRB = '1;

  logic [APB_ADDR_W-1:0] addr;
  logic setup;
  logic busy;
  logic menu_address;
  logic ctrl_write_done;
  logic clear;
  logic settings_written;
  logic [COUNTERS-1:0] increment;
  int read_slot;

  assign addr = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign setup = psel && !penable;
  assign busy = menu_armed || (menu_in_flight && !menu_done);
  assign menu_address = addr >= GL_MENU_FIRST && addr <= GL_MENU_LAST;
  assign ctrl_write_done = pready && !pslverr && pwrite && addr == GL_REG_CTRL;
  assign clear = ctrl_write_done && pwdata[GL_CTRL_COUNTER_CLEAR];
  assign settings_written = pready && !pslverr && pwrite;

  // Derive each counter's event from the unit's inputs
  always_comb begin
    increment = '0;
    increment[SLOT_REQUEST] = sent && request;
    increment[SLOT_SKIPPED] = skipped;
    increment[SLOT_STROBE_ERR] = strobe_err;
    increment[SLOT_BC0_ERR] = bc0_err;
    for (int input_index = 0; input_index < GL_INPUTS; input_index++) begin
      increment[SLOT_MISSED+input_index] = missed[input_index];
    end
    for (int cond = 0; cond < GL_CONDS; cond++) begin
      increment[SLOT_PASSED+cond]   = sent && passed[cond];
      increment[SLOT_ACCEPTED+cond] = sent && accepted[cond];
    end
  end

  // Find the counter a read addresses
  always_comb begin
    read_slot = -1;
    if (addr == GL_REG_REQUEST_COUNT) read_slot = SLOT_REQUEST;
    if (addr == GL_REG_FRAMES_SKIPPED) read_slot = SLOT_SKIPPED;
    if (addr == GL_REG_STROBE_ERRORS) read_slot = SLOT_STROBE_ERR;
    if (addr == GL_REG_BC0_ERRORS) read_slot = SLOT_BC0_ERR;
    for (int index = 0; index < GL_CONDS; index++) begin
      if (index < GL_INPUTS && addr == GL_REG_INPUT_MISSED_BASE + APB_ADDR_W'(4 * index)) begin
        read_slot = SLOT_MISSED + index;
      end
      if (addr == GL_REG_COND_PASSED_BASE + APB_ADDR_W'(4 * index)) begin
        read_slot = SLOT_PASSED + index;
      end
      if (addr == GL_REG_COND_ACCEPTED_BASE + APB_ADDR_W'(4 * index)) begin
        read_slot = SLOT_ACCEPTED + index;
      end
    end
  end

  // Handshake
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && prdata == '0)
  else $error("transfer completed in reset");

  a_no_wait_state :
  assert property (@(posedge clk) rst_n && setup |=> pready)
  else $error("register transfer took a wait state");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> !pslverr && prdata == '0);

  a_read_data_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) pready && (pwrite || pslverr) |-> prdata == '0)
  else $error("write or refused transfer returned %h", $sampled(prdata));

  // Refusals the map requires
  a_busy_shadow_write :
  assert property (@(posedge clk) rst_n && setup && pwrite && menu_address && busy |=> pslverr)
  else $error("shadow write at %h accepted during a switch", $past(addr));

  a_busy_arm :
  assert property (@(posedge clk)
                   rst_n && setup && pwrite && addr == GL_REG_CTRL && pwdata[GL_CTRL_MENU_ARM] && busy
                   |=> pslverr)
  else $error("MENU_ARM accepted during a switch");

  a_partial_write :
  assert property (@(posedge clk) rst_n && setup && pwrite && pstrb != FULL_STRB |=> pslverr)
  else $error("write with pstrb %b accepted", $past(pstrb));

  // Settings stay in their legal ranges
  a_orbit_length_legal :
  assert property (@(posedge clk) rst_n |-> orbit_length >= BCID_W'(ORBIT_LENGTH_MIN));

  a_frame_delay_legal :
  assert property (@(posedge clk)
                   rst_n |-> frame_delay >= FRAME_DELAY_W'(FRAME_DELAY_MIN)
                   && frame_delay <= FRAME_DELAY_W'(FRAME_DELAY_MAX));

  for (genvar cond = 0; cond < GL_CONDS; cond++) begin : g_cond
    a_type_legal :
    assert property (@(posedge clk) rst_n |-> int'(shadow.cond[cond].cfg.kind) < COND_TYPES)
    else $error("condition %0d has type %0d", cond, shadow.cond[cond].cfg.kind);
  end

  // A refused transfer changes nothing
  a_refused_holds_settings :
  assert property (@(posedge clk)
                   rst_n && pready && pslverr
                   |=> $stable(shadow) && $stable(orbit_length) && $stable(frame_delay))
  else $error("refused transfer changed a setting");

  a_refused_no_command :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pslverr |-> !resync && !clear);

  a_refused_no_arm :
  assert property (@(posedge clk) rst_n && pready && pslverr && !menu_armed |=> !menu_armed);

  // Only an accepted write changes a setting or starts a command
  a_settings_by_write :
  assert property (@(posedge clk)
                   rst_n && !settings_written
                   |=> $stable(shadow) && $stable(orbit_length) && $stable(frame_delay))
  else $error("setting changed without a write");

  a_resync_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resync == (ctrl_write_done && pwdata[GL_CTRL_RESYNC]))
  else $error("resync is %b for the CTRL write seen", $sampled(resync));

  // Menu switch
  a_switch_states :
  assert property (@(posedge clk) disable iff (!rst_n) !(menu_armed && menu_in_flight))
  else $error("switch both armed and in flight");

  a_shadow_held_in_switch :
  assert property (@(posedge clk) rst_n && busy |=> $stable(shadow))
  else $error("shadow menu changed during a switch");

  a_armed_by_write :
  assert property (@(posedge clk)
                   rst_n && !menu_armed && !(ctrl_write_done && pwdata[GL_CTRL_MENU_ARM])
                   |=> !menu_armed);

  a_arm_sets_armed :
  assert property (@(posedge clk) rst_n && ctrl_write_done && pwdata[GL_CTRL_MENU_ARM] |=> menu_armed);

  a_armed_held :
  assert property (@(posedge clk) rst_n && menu_armed && !menu_started |=> menu_armed);

  a_start_in_flight :
  assert property (@(posedge clk) rst_n && menu_armed && menu_started |=> !menu_armed && menu_in_flight);

  a_flight_held :
  assert property (@(posedge clk) rst_n && menu_in_flight && !menu_done |=> menu_in_flight);

  a_flight_from_armed :
  assert property (@(posedge clk) rst_n && !menu_in_flight && !menu_armed |=> !menu_in_flight);

  a_flight_ends :
  assert property (@(posedge clk) rst_n && menu_in_flight && menu_done |=> !menu_in_flight);

  a_active_menu_id :
  assert property (@(posedge clk)
                   rst_n |=> active_menu_id == ($past(menu_done) ? $past(shadow.menu_id) : $past(active_menu_id)))
  else $error("ACTIVE_MENU_ID is %h", $sampled(active_menu_id));

  // Load the active menu from the shadow exactly at the end of a switch
  a_active_menu :
  assert property (@(posedge clk)
                   rst_n |=> active == ($past(menu_done) ? $past(shadow) : $past(active)))
  else $error("active menu changed outside the end of a switch");

  a_menu_load :
  assert property (@(posedge clk) disable iff (!rst_n) menu_load == menu_done)
  else $error("active menu load %0b at menu_done %0b", $sampled(menu_load), $sampled(menu_done));

  // Reads return the value held in the setup phase
  a_read_status :
  assert property (@(posedge clk)
                   rst_n && setup && !pwrite && addr == GL_REG_STATUS
                   |=> prdata == APB_DATA_W'($past({menu_in_flight, menu_armed, bcid_locked, phase_locked})));

  a_read_active_menu_id :
  assert property (@(posedge clk)
                   rst_n && setup && !pwrite && addr == GL_REG_ACTIVE_MENU_ID
                   |=> prdata == APB_DATA_W'($past(active_menu_id)));

  a_read_counter :
  assert property (@(posedge clk)
                   rst_n && setup && !pwrite && read_slot >= 0 |=> prdata == $past(count[read_slot]))
  else $error("counter read at %h returned %h", $past(addr), $sampled(prdata));

  // Counters step by one on their event, saturate, and clear
  for (genvar slot = 0; slot < COUNTERS; slot++) begin : g_counter
    a_counter_reset :
    assert property (@(posedge clk) !rst_n |=> count[slot] == '0);

    a_counter_clear :
    assert property (@(posedge clk) rst_n && clear |=> count[slot] == '0)
    else $error("counter %0d not cleared", slot);

    a_counter_step :
    assert property (@(posedge clk)
                     rst_n && !clear
                     |=> count[slot] == $past(count[slot])
                     || (count[slot] == $past(count[slot]) + 1'b1 && $past(count[slot]) != '1))
    else $error("counter %0d stepped from %h to %h", slot, $past(count[slot]), $sampled(count[slot]));

    a_counter_counts :
    assert property (@(posedge clk)
                     rst_n && !clear
                     |=> count[slot] == ($past(increment[slot]) && $past(count[slot]) != '1
                                         ? $past(count[slot]) + 1'b1 : $past(count[slot])))
    else $error("counter %0d is %h after %h and event %b", slot, $sampled(count[slot]),
                $past(count[slot]), $past(increment[slot]));
  end

  // Cases worth reaching
  c_shadow_refused_armed :
  cover property (@(posedge clk) rst_n && pready && pslverr && pwrite && menu_address && menu_armed);

  c_shadow_refused_in_flight :
  cover property (@(posedge clk)
                  rst_n && pready && pslverr && pwrite && menu_address && menu_in_flight);

  c_clear_with_increment :
  cover property (@(posedge clk) rst_n && clear && |increment);

  c_switch_done :
  cover property (@(posedge clk) rst_n && menu_in_flight && menu_done);

endmodule

bind ery_gl_regs ery_gl_regs_chk u_gl_regs_chk (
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
    .shadow(shadow),
    .orbit_length(orbit_length),
    .frame_delay(frame_delay),
    .resync(ctrl.resync),
    .menu_armed(menu_armed),
    .menu_in_flight(menu_in_flight),
    .menu_started(ctrl.menu_started),
    .menu_done(counts.menu_done),
    .active(active),
    .menu_load(menu.load),
    .active_menu_id(active_menu_id),
    .phase_locked(ctrl.phase_locked),
    .bcid_locked(ctrl.bcid_locked),
    .strobe_err(ctrl.strobe_err),
    .bc0_err(ctrl.bc0_err),
    .skipped(ctrl.skipped),
    .missed(ctrl.missed),
    .sent(counts.sent),
    .request(counts.request),
    .passed(counts.passed),
    .accepted(counts.accepted),
    .count(count)
);
