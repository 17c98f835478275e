// Preprocessor registers and the crossing timer that drives their lock status, with plain ports

module ery_pre_regs_timer_ports
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 bx_strobe,
    input  logic                                 bc0,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic [APB_ADDR_W-1:0]                paddr,
    input  logic [APB_DATA_W-1:0]                pwdata,
    input  logic [APB_STRB_W-1:0]                pstrb,
    input  logic [           2:0]                pprot,
    output logic [APB_DATA_W-1:0]                prdata,
    output logic                                 pready,
    output logic                                 pslverr,
    output logic [BCID_W-1:0]                    orbit_length,
    output logic [ADC_DELAY_W-1:0]               adc_delay,
    output logic                                 resync,
    output logic                                 set_armed,
    input  logic                                 set_started,
    input  logic                                 set_load,
    input  logic                                 missing,
    input  logic                                 beat_error,
    output logic                                 tm_start,
    output logic [BCID_W-1:0]                    tm_bcid,
    output logic [SEQ_W-1:0]                     tm_seq,
    output logic [SLOT_W-1:0]                    tm_count,
    output logic                                 tm_bcid_locked,
    output pre_channel_t [PRE_CHANNELS-1:0]      channel,
    output pre_block_t                           block,
    output logic                                 configured,
    input  logic                                 counts_header,
    input  logic [PRE_CHANNELS-1:0]              counts_rate,
    input  logic [PRE_CHANNEL_W:0]               counts_sat_pulses,
    input  logic                                 counts_error_frame,
    output logic                                 spy_arm,
    output logic [BCID_W-1:0]                    spy_bcid,
    input  logic                                 spy_armed,
    input  logic                                 spy_done,
    output logic                                 spy_read,
    output logic [PRE_SPY_ADDR_W-1:0]            spy_read_word,
    output logic [PRE_SPY_PART_W-1:0]            spy_read_part,
    input  logic                                 spy_read_done,
    input  logic [31:0]                          spy_read_data
);

  ery_pre_ctrl_if ctrl ();
  ery_pre_set_if settings ();
  ery_pre_count_if counts ();
  ery_pre_spy_if spy ();

  // Connect the timer as the input unit does
  ery_link_timer u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .bc0(bc0),
      .resync(ctrl.resync),
      .orbit_length(ctrl.orbit_length),
      .phase_locked(ctrl.phase_locked),
      .bcid_locked(ctrl.bcid_locked),
      .tm_start(tm_start),
      .tm_bcid(tm_bcid),
      .tm_seq(tm_seq),
      .tm_count(tm_count),
      .tm_bcid_locked(tm_bcid_locked),
      .strobe_err(ctrl.strobe_err),
      .bc0_err(ctrl.bc0_err)
  );

  // Drive the rest of every interface from the ports
  assign ctrl.set_started = set_started;
  assign ctrl.set_load = set_load;
  assign ctrl.missing = missing;
  assign ctrl.beat_error = beat_error;
  assign orbit_length = ctrl.orbit_length;
  assign adc_delay = ctrl.adc_delay;
  assign resync = ctrl.resync;
  assign set_armed = ctrl.set_armed;

  for (genvar index = 0; index < PRE_CHANNELS; index++) begin : g_channel
    assign channel[index] = settings.channel[index];
  end

  assign block = settings.block;
  assign configured = settings.configured;
  assign counts.header = counts_header;
  assign counts.rate = counts_rate;
  assign counts.sat_pulses = counts_sat_pulses;
  assign counts.error_frame = counts_error_frame;
  assign spy_arm = spy.arm;
  assign spy_bcid = spy.bcid;
  assign spy.armed = spy_armed;
  assign spy.done = spy_done;
  assign spy_read = spy.read;
  assign spy_read_word = spy.read_word;
  assign spy_read_part = spy.read_part;
  assign spy.read_done = spy_read_done;
  assign spy.read_data = spy_read_data;

  ery_pre_regs u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .ctrl    (ctrl),
      .settings(settings),
      .counts  (counts),
      .spy     (spy)
  );

endmodule
