// Latency buffer and derandomizer with plain ports

module ery_ro_latbuf_derand_ports
  import ery_pkg::*;
#(
    localparam int LINES = FRAME_BEATS / 2,
    localparam int LAT_SLOT_W = $clog2(LATBUF_XINGS),
    localparam int LAT_ADDR_W = $clog2(LATBUF_XINGS * LINES),
    localparam int BUSY_THR_W = $clog2(DERAND_EVENTS + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [  INSTANCE_W-1:0] instance_id,
    input  logic                    lat_we,
    input  logic [  LAT_ADDR_W-1:0] lat_addr,
    input  logic [    2*TRIG_W-1:0] lat_wdata,
    input  logic                    lat_last,
    input  logic [  LAT_SLOT_W-1:0] lat_slot,
    input  logic                    l1a,
    input  logic                    phase_locked,
    input  logic                    xing_start,
    input  logic [       SEQ_W-1:0] xing_seq,
    input  logic [L1_LATENCY_W-1:0] l1_latency,
    input  logic [  BUSY_THR_W-1:0] busy_threshold,
    input  logic [   COUNTER_W-1:0] l1a_count,
    output logic                    busy,
    output logic                    l1a_received,
    output logic                    l1a_dropped,
    output logic                    event_sent,
    output logic                    busy_cycle,
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready,
    output logic [      AXIS_W-1:0] m_axis_tdata,
    output logic                    m_axis_tlast
);

  localparam int EVENT_W = $clog2(DERAND_EVENTS);
  localparam int LINE_INDEX_W = $clog2(LINES);

  logic copy_valid;
  logic [EVENT_W-1:0] copy_event;
  logic [LAT_ADDR_W-1:0] copy_base;
  logic [LAT_SLOT_W-1:0] copy_slot;
  logic copy_take;
  logic line_we;
  logic [EVENT_W-1:0] line_event;
  logic [LINE_INDEX_W-1:0] line_index;
  logic [2*TRIG_W-1:0] line_data;

  ery_ro_latbuf u_latbuf (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(lat_we),
      .wr_addr(lat_addr),
      .wr_data(lat_wdata),
      .wr_last(lat_last),
      .wr_slot(lat_slot),
      .copy_valid(copy_valid),
      .copy_event(copy_event),
      .copy_base(copy_base),
      .copy_slot(copy_slot),
      .copy_take(copy_take),
      .line_we(line_we),
      .line_event(line_event),
      .line_index(line_index),
      .line_data(line_data)
  );

  ery_ro_derand u_derand (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .l1a(l1a),
      .phase_locked(phase_locked),
      .xing_start(xing_start),
      .xing_seq(xing_seq),
      .l1_latency(l1_latency),
      .busy_threshold(busy_threshold),
      .l1a_count(l1a_count),
      .copy_valid(copy_valid),
      .copy_event(copy_event),
      .copy_base(copy_base),
      .copy_slot(copy_slot),
      .copy_take(copy_take),
      .line_we(line_we),
      .line_event(line_event),
      .line_index(line_index),
      .line_data(line_data),
      .busy(busy),
      .l1a_received(l1a_received),
      .l1a_dropped(l1a_dropped),
      .event_sent(event_sent),
      .busy_cycle(busy_cycle),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast)
  );

endmodule
