// Port protocol assertions of the top

module tb_port_chk
  import ery_pkg::*;
  import ery_regs_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  trig_valid,
    input logic                  trig_sof,
    input logic [    TRIG_W-1:0] trig_data,
    input logic                  busy,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [    AXIS_W-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr
);

  // Wait states allowed by the address window
  localparam int TABLE_WAIT_MAX = 24;
  localparam int SPY_WAIT_MAX = 4;

  int   failures = 0;
  logic held_in_reset = 1'b0;
  logic setup_seen = 1'b0;

  // Set from the second cycle of a reset on, when the outputs must show reset values
  always @(posedge clk) held_in_reset <= !rst_n;

  // Set by the first setup phase after a reset
  always @(posedge clk) setup_seen <= rst_n && (setup_seen || (psel && !penable));

  function automatic void report(input string rule);
    failures++;
    $error("port check: %s", rule);
  endfunction

  wire access = psel && penable;
  wire register_window = paddr < REG_DETA_BASE;
  wire spy_window = paddr >= REG_SPY_BASE && paddr < REG_ANOMALY_W_BASE;

  // Reset values
  a_reset_values :
  assert property (@(posedge clk)
    held_in_reset && !rst_n |-> !trig_valid && !trig_sof && trig_data == '0 && !m_axis_tvalid
                                && !m_axis_tlast && m_axis_tdata == '0 && !pready && !pslverr
                                && prdata == '0 && busy)
  else report("outputs not at their reset values during reset");

  // Busy stays high for the first cycle after reset, then follows the empty derandomizer and
  // the reset BUSY_THRESHOLD, which no APB write can change before the third cycle
  a_busy_after_reset :
  assert property (@(posedge clk) rst_n && held_in_reset |-> busy ##1 (!rst_n || !busy))
  else report("busy not high for exactly the first cycle after reset");

  // No unknown control outputs
  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {trig_valid, trig_sof, busy, m_axis_tvalid}
  ))
  else report("unknown value on trig_valid, trig_sof, busy or m_axis_tvalid");

  a_known_trig_data :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid |-> !$isunknown(trig_data))
  else report("unknown value on trig_data while trig_valid");

  a_known_axis :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tlast}
  ))
  else report("unknown value on m_axis_tdata or m_axis_tlast while m_axis_tvalid");

  a_known_apb :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> !$isunknown(
      pready
  ) && (!pready || !$isunknown(
      pslverr
  )))
  else report("unknown value on pready or pslverr in an access phase");

  a_known_prdata :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready && !pwrite |-> !$isunknown(
      prdata
  ))
  else report("unknown value on prdata when a read completes");

  // APB4 sequence
  a_apb_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else report("APB setup phase not followed by an access phase");

  a_apb_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else report("penable without psel");

  a_apb_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else report("APB address or data changed between setup and access");

  a_apb_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else report("APB transfer changed or ended before pready");

  a_apb_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable)
  else report("penable still high after the transfer completed");

  // APB wait states
  a_apb_register_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && register_window && setup_seen |-> pready)
  else report("register access took a wait state");

  // An access phase held through a reset is refused in the cycle after the reset
  a_apb_held_refused :
  assert property (@(posedge clk) rst_n && access && !setup_seen && !pready |=> pready && pslverr
                                                                             && prdata == '0)
  else report("access phase without a setup phase since reset not refused in the next cycle");

  a_apb_table_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable && !register_window && !spy_window |=> ##[0:TABLE_WAIT_MAX] pready)
  else
    report($sformatf(
           "delta-eta table or weight RAM access took more than %0d wait states", TABLE_WAIT_MAX));

  a_apb_spy_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable && spy_window |=> ##[0:SPY_WAIT_MAX] pready)
  else report($sformatf("spy RAM access took more than %0d wait states", SPY_WAIT_MAX));

  // AXI4-Stream
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else report("m_axis_tvalid, tdata or tlast changed while waiting for tready");

  // Trigger framing. A beat 0 in the first cycle of a reset is sent alone, and the sampled
  // reset keeps it out, because a reset of one cycle has ended before the disable is seen.
  a_trig_sof_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trig_sof |-> trig_valid [* FRAME_BEATS])
  else report("trigger frame shorter than 10 beats");

  a_trig_sof_once :
  assert property (@(posedge clk) disable iff (!rst_n) trig_sof |=> !trig_sof [* FRAME_BEATS - 1])
  else report("trig_sof inside a frame");

  a_trig_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_sof ##(FRAME_BEATS - 1) 1'b1 |=> !trig_valid || trig_sof)
  else report("trigger frame longer than 10 beats");

  a_trig_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(trig_valid) |-> trig_sof)
  else report("trigger frame without trig_sof on its first beat");

  a_trig_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !trig_valid |-> !trig_sof && trig_data == '0)
  else report("trig_sof or trig_data not zero while trig_valid is low");

endmodule
