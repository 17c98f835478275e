// Link receiver checker

module ery_link_rx_chk
  import ery_pkg::*;
#(
    localparam int WORD_W = $clog2(PAYLOAD_WORDS),
    localparam int ADDR_W = SLOT_W + WORD_W
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic          [     NUM_LINKS-1:0]               link_valid,
    input logic          [     NUM_LINKS-1:0]               link_start,
    input logic          [     NUM_LINKS-1:0][  LINK_W-1:0] link_data,
    input logic          [     NUM_LINKS-1:0]               link_locked,
    input logic          [     NUM_LINKS-1:0]               wr_en,
    input logic          [     NUM_LINKS-1:0][  ADDR_W-1:0] wr_addr,
    input logic          [     NUM_LINKS-1:0]               ram_re,
    input logic          [        ADDR_W-1:0]               ram_raddr,
    input logic                                             read_word,
    input logic                                             queue_taken,
    input sideband_t                                        sb,
    input raw_tower_t    [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows,
    input group_timing_t                                    timing
);

  localparam logic [GROUP_W-1:0] FIRST_GROUP = '0;
  localparam logic [WORD_W-1:0] FIRST_WORD = '0;

  // Count cycles since reset
  int unsigned settled;
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 0;
      reset_seen <= 1'b1;
    end else if (settled <= XING_CYCLES) begin
      settled <= settled + 1;
    end
  end

  // Check the raw stream's group order, idle gap and crossing fields
  ery_stream_chk u_raw_stream (
      .clk(clk),
      .rst_n(rst_n),
      .sb(sb)
  );

  a_marker_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    sb.menu_switch |-> sb.valid && sb.group == FIRST_GROUP)
  else $error("menu marker outside group 0");

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    reset_seen && !sb.valid |-> sb == '0 && rows == '0 && timing == '0)
  else $error("raw stream not zero between crossings");

  // Read depth
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled > LINK_RX_READ_DEPTH && sb.valid
    |-> $past(
      read_word, LINK_RX_READ_DEPTH
  ) && GROUP_W'($past(
      ram_raddr[WORD_W-1:0], LINK_RX_READ_DEPTH
  )) == sb.group)
  else $error("raw group %0d is not %0d cycles after its read", sb.group, LINK_RX_READ_DEPTH);

  // Read queue
  a_queue_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    !queue_taken)
  else $error("crossing start takes the queue entry of a crossing that waits for its read");

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    logic [WORD_W-1:0] write_word;
    logic [SLOT_W-1:0] write_slot;
    logic frame_write;
    logic [WORD_W-1:0] read_word_index;
    logic [SLOT_W-1:0] read_slot;
    logic read_first;
    logic slot_whole;

    assign write_word  = wr_addr[link][WORD_W-1:0];
    assign write_slot  = wr_addr[link][ADDR_W-1:WORD_W];
    assign frame_write = wr_en[link] && write_word == FIRST_WORD;
    assign read_word_index = ram_raddr[WORD_W-1:0];
    assign read_slot = ram_raddr[ADDR_W-1:WORD_W];
    assign read_first = ram_re[link] && read_word_index == FIRST_WORD;

    // Number every frame write of the link, and keep which frame wrote each word. The number
    // never repeats, unlike a sequence number, which restarts at every lock and wraps. These
    // are two-state and not reset, because the buffer keeps its words across a reset.
    int unsigned frames_written_q;
    int unsigned slot_frame_q[SLOTS];
    int unsigned word_frame_q[SLOTS][PAYLOAD_WORDS];
    int unsigned read_frame_q;

    always_ff @(posedge clk) begin
      if (frame_write) begin
        frames_written_q <= frames_written_q + 1;
        slot_frame_q[write_slot] <= frames_written_q + 1;
        word_frame_q[write_slot][write_word] <= frames_written_q + 1;
      end else if (wr_en[link]) begin
        word_frame_q[write_slot][write_word] <= slot_frame_q[write_slot];
      end
      if (read_first) begin
        read_frame_q <= slot_frame_q[read_slot];
      end
    end

    always_comb begin
      slot_whole = 1'b1;
      for (int word = 0; word < PAYLOAD_WORDS; word++) begin
        slot_whole &= word_frame_q[read_slot][word] == slot_frame_q[read_slot];
      end
    end

    // A used read starts on a whole frame, and every later word it reads is still that frame's.
    // A frame of a new lock can be written into a slot that an old crossing is still reading,
    // behind its read.
    a_read_while_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      ram_re[link] |-> !(wr_en[link] && wr_addr[link] == ram_raddr)
                       && (read_first ? slot_whole
                                      : word_frame_q[read_slot][read_word_index] == read_frame_q))
    else
      $error(
          "link %0d reads slot %0d word %0d while its frame is written", link, read_slot,
          read_word_index
      );

    // Track the last frame write and how long the link has been locked
    logic [PHASE_W:0] since_frame_q;
    logic [PHASE_W:0] locked_run_q;
    logic [SLOT_W-1:0] last_slot_q;
    logic steady;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_frame_q <= '1;
        locked_run_q  <= '0;
        last_slot_q   <= '0;
      end else begin
        if (frame_write) begin
          since_frame_q <= (PHASE_W + 1)'(1);
          last_slot_q   <= write_slot;
        end else if (since_frame_q != '1) begin
          since_frame_q <= since_frame_q + 1'b1;
        end
        if (!link_locked[link]) begin
          locked_run_q <= '0;
        end else if (locked_run_q != '1) begin
          locked_run_q <= locked_run_q + 1'b1;
        end
      end
    end

    assign steady = link_locked[link] && locked_run_q >= (PHASE_W + 1)'(XING_CYCLES);

    // One frame per period while locked
    a_write_period :
    assert property (@(posedge clk) disable iff (!rst_n)
      frame_write && steady |-> since_frame_q >= (PHASE_W + 1)'(XING_CYCLES))
    else $error("link %0d starts two frames within one period", link);

    a_write_advance :
    assert property (@(posedge clk) disable iff (!rst_n)
      frame_write && steady && since_frame_q == (PHASE_W + 1)'(XING_CYCLES)
      |-> write_slot == last_slot_q + 1'b1)
    else $error("link %0d write slot does not advance by one", link);

    // Bad links carry zero towers
    a_bad_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb.valid && sb.bad_links[link]
      |-> rows[0][link] == '0 && rows[1][link] == '0 && rows[2][link] == '0
          && rows[3][link] == '0)
    else $error("bad link %0d carries towers", link);

    // Keep the header timing bits of the frame written to each slot
    logic [NUM_ROWS-1:0] header_timing_q;
    logic [NUM_ROWS-1:0] slot_timing_q[SLOTS];
    logic [NUM_ROWS-1:0] read_timing_q;
    logic [ROWS_PER_GROUP-1:0] group_timing;
    logic [ROWS_PER_GROUP-1:0] stored_timing;

    always_ff @(posedge clk) begin
      if (link_valid[link] && link_start[link]) begin
        header_timing_q <= link_data[link][HDR_TIMING_LSB+:NUM_ROWS];
      end
      if (frame_write) begin
        slot_timing_q[write_slot] <= header_timing_q;
      end
      if (read_word && ram_raddr[WORD_W-1:0] == FIRST_WORD) begin
        read_timing_q <= slot_timing_q[ram_raddr[ADDR_W-1:WORD_W]];
      end
    end

    always_comb begin
      for (int row = 0; row < ROWS_PER_GROUP; row++) begin
        group_timing[row] = timing[row][link];
      end
    end

    assign stored_timing = read_timing_q[ROWS_PER_GROUP*sb.group+:ROWS_PER_GROUP];

    a_bad_timing_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb.valid && sb.bad_links[link] |-> group_timing == '0)
    else $error("bad link %0d carries timing bits", link);

    a_good_timing :
    assert property (@(posedge clk) disable iff (!rst_n)
      sb.valid && !sb.bad_links[link] |-> group_timing == stored_timing)
    else
      $error(
          "link %0d group %0d timing bits %b, header of its stored frame %b",
          link,
          sb.group,
          group_timing,
          stored_timing
      );
  end

endmodule

bind ery_link_rx ery_link_rx_chk u_link_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .link_valid(link_valid),
    .link_start(link_start),
    .link_data(link_data),
    .link_locked(ctrl.link_locked),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .ram_re(ram_re),
    .ram_raddr(ram_raddr),
    .read_word(u_read.accept || u_read.reading_q),
    .queue_taken(u_read.tm_start && u_read.entry_valid_q[u_read.alloc_q]
                 && !u_read.match[u_read.alloc_q] && u_read.entry_age_q[u_read.alloc_q] != '1),
    .sb(raw.sb),
    .rows(raw.rows),
    .timing(raw.timing)
);
