// Link receiver

module ery_link_rx
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Crossing timing
    input logic bx_strobe,
    input logic bc0,

    // Tower links
    input logic [NUM_LINKS-1:0]             link_valid,
    input logic [NUM_LINKS-1:0]             link_start,
    input logic [NUM_LINKS-1:0][LINK_W-1:0] link_data,

    // Control and raw stream
    ery_ctrl_if.rx ctrl,
    ery_raw_if.src raw
);

  localparam int BUFFER_WORDS = SLOTS * PAYLOAD_WORDS;
  localparam int WORD_W = $clog2(PAYLOAD_WORDS);
  localparam int ADDR_W = SLOT_W + WORD_W;
  localparam int TAG_W = SEQ_W - SLOT_W;

  logic                               tm_start;
  logic [   BCID_W-1:0]               tm_bcid;
  logic [    SEQ_W-1:0]               tm_seq;
  logic [   SLOT_W-1:0]               tm_count;
  logic                               tm_bcid_locked;

  logic                               rd_start;
  logic [   SLOT_W-1:0]               rd_slot;
  logic [    TAG_W-1:0]               rd_tag;
  logic [NUM_LINKS-1:0]               rd_good;
  logic [NUM_LINKS-1:0][NUM_ROWS-1:0] rd_timing;

  logic [NUM_LINKS-1:0]               wr_en;
  logic [NUM_LINKS-1:0][  ADDR_W-1:0] wr_addr;
  logic [NUM_LINKS-1:0][  LINK_W-1:0] wr_data;
  logic [NUM_LINKS-1:0]               ram_re;
  logic [   ADDR_W-1:0]               ram_raddr;
  logic [NUM_LINKS-1:0][  LINK_W-1:0] ram_rdata;

  // Keep the local crossing timing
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

  assign ctrl.xing_start = tm_start;
  assign ctrl.xing_seq   = tm_seq;
  assign ctrl.xing_bcid  = tm_bcid;

  // Receive each link into its alignment buffer
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    ery_link_lane #(
        .LINK_INDEX(link)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .link_valid(link_valid[link]),
        .link_start(link_start[link]),
        .link_data(link_data[link]),
        .link_enable(ctrl.link_enable[link]),
        .resync(ctrl.resync),
        .realign(ctrl.realign),
        .orbit_length(ctrl.orbit_length),
        .tm_bcid_locked(tm_bcid_locked),
        .tm_bcid(tm_bcid),
        .tm_seq(tm_seq),
        .tm_count(tm_count),
        .rd_start(rd_start),
        .rd_slot(rd_slot),
        .rd_tag(rd_tag),
        .rd_good(rd_good[link]),
        .rd_timing(rd_timing[link]),
        .wr_en(wr_en[link]),
        .wr_addr(wr_addr[link]),
        .wr_data(wr_data[link]),
        .locked(ctrl.link_locked[link]),
        .err(ctrl.link_err[link])
    );

    ery_ram_1r1w #(
        .DEPTH(BUFFER_WORDS),
        .WIDTH(LINK_W)
    ) u_buffer (
        .clk(clk),
        .we(wr_en[link]),
        .waddr(wr_addr[link]),
        .wdata(wr_data[link]),
        .re(ram_re[link]),
        .raddr(ram_raddr),
        .rdata(ram_rdata[link])
    );
  end

  // Read all buffers together
  ery_link_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .tm_start(tm_start),
      .tm_bcid(tm_bcid),
      .tm_seq(tm_seq),
      .tm_bcid_locked(tm_bcid_locked),
      .resync(ctrl.resync),
      .align_delay(ctrl.align_delay),
      .menu_armed(ctrl.menu_armed),
      .menu_marker_sent(ctrl.menu_marker_sent),
      .rd_start(rd_start),
      .rd_slot(rd_slot),
      .rd_tag(rd_tag),
      .rd_good(rd_good),
      .rd_timing(rd_timing),
      .ram_re(ram_re),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .raw(raw)
  );

endmodule
