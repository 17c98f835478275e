// Alignment-buffer read side and raw stream

module ery_link_read
  import ery_pkg::*;
#(
    localparam int WORD_W = $clog2(PAYLOAD_WORDS),
    localparam int ADDR_W = SLOT_W + WORD_W,
    localparam int TAG_W  = SEQ_W - SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // Crossing starts from the timer
    input logic              tm_start,
    input logic [BCID_W-1:0] tm_bcid,
    input logic [ SEQ_W-1:0] tm_seq,
    input logic              tm_bcid_locked,
    input logic              resync,

    // Settings and menu handshake
    input  logic [ALIGN_DELAY_W-1:0] align_delay,
    input  logic                     menu_armed,
    output logic                     menu_marker_sent,

    // Lanes
    output logic                               rd_start,
    output logic [   SLOT_W-1:0]               rd_slot,
    output logic [    TAG_W-1:0]               rd_tag,
    input  logic [NUM_LINKS-1:0]               rd_good,
    input  logic [NUM_LINKS-1:0][NUM_ROWS-1:0] rd_timing,

    // Alignment buffer read ports
    output logic [NUM_LINKS-1:0]             ram_re,
    output logic [   ADDR_W-1:0]             ram_raddr,
    input  logic [NUM_LINKS-1:0][LINK_W-1:0] ram_rdata,

    // Raw stream
    ery_raw_if.src raw
);

  // Size the queue for resyncs back to back. A resync blocks the crossing start in its own
  // cycle, so starts are at least 2 cycles apart, and each waits ALIGN_DELAY_MAX - 2 cycles.
  localparam int WAITING_MAX = (ALIGN_DELAY_MAX - 1) / 2;
  localparam int QUEUE = 2 ** $clog2(WAITING_MAX);
  localparam int QUEUE_W = $clog2(QUEUE);
  localparam logic [ALIGN_DELAY_W-1:0] AGE_FIRST = ALIGN_DELAY_W'(2);
  localparam logic [ALIGN_DELAY_W-1:0] AGE_LAST = '1;
  localparam logic [PHASE_W-1:0] BUSY_CYCLES = PHASE_W'(XING_CYCLES - 1);
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(PAYLOAD_WORDS - 1);

  // Crossing queue
  logic [        QUEUE-1:0]                                     entry_valid_q;
  logic [ALIGN_DELAY_W-1:0]                                     entry_age_q         [QUEUE];
  logic [        SEQ_W-1:0]                                     entry_seq_q         [QUEUE];
  logic [       BCID_W-1:0]                                     entry_bcid_q        [QUEUE];
  logic [        QUEUE-1:0]                                     entry_bcid_locked_q;
  logic [        QUEUE-1:0]                                     entry_stale_q;
  logic [      QUEUE_W-1:0]                                     alloc_q;
  logic [ALIGN_DELAY_W-1:0]                                     match_age_q;
  logic [        QUEUE-1:0]                                     match;

  // Read start, one cycle after the match
  logic                                                         go_q;
  logic [        SEQ_W-1:0]                                     go_seq_q;
  logic [       BCID_W-1:0]                                     go_bcid_q;
  logic                                                         go_bcid_locked_q;
  logic                                                         go_stale_q;
  logic [    NUM_LINKS-1:0]                                     go_good;

  // Read sequence state
  logic [      PHASE_W-1:0]                                     busy_q;
  logic                                                         accept;
  logic                                                         reading_q;
  logic [       WORD_W-1:0]                                     word_q;
  logic [       SLOT_W-1:0]                                     slot_q;
  logic [    NUM_LINKS-1:0]                                     good_q;
  logic [    NUM_LINKS-1:0][NUM_GROUPS-1:0][ROWS_PER_GROUP-1:0] timing_q;
  logic [        SEQ_W-1:0]                                     xing_seq_q;
  logic [       BCID_W-1:0]                                     xing_bcid_q;
  logic                                                         marker_q;
  logic                                                         xing_bcid_locked_q;

  // Data stage
  logic                                                         data_valid_q;
  logic [      GROUP_W-1:0]                                     data_group_q;

  // Age the waiting crossings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_age_q <= '0;
    end else begin
      match_age_q <= align_delay - 1'b1;
    end
  end

  always_comb begin
    for (int entry = 0; entry < QUEUE; entry++) begin
      match[entry] = entry_valid_q[entry] && entry_age_q[entry] == match_age_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      alloc_q <= '0;
    end else begin
      if (tm_start) begin
        alloc_q <= alloc_q + 1'b1;
      end
      for (int entry = 0; entry < QUEUE; entry++) begin
        if (tm_start && alloc_q == QUEUE_W'(entry)) begin
          entry_valid_q[entry] <= 1'b1;
        end else if (entry_valid_q[entry] && (match[entry] || entry_age_q[entry] == AGE_LAST)) begin
          entry_valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < QUEUE; entry++) begin
      if (tm_start && alloc_q == QUEUE_W'(entry)) begin
        entry_age_q[entry] <= AGE_FIRST;
        entry_seq_q[entry] <= tm_seq;
        entry_bcid_q[entry] <= tm_bcid;
        entry_bcid_locked_q[entry] <= tm_bcid_locked;
        entry_stale_q[entry] <= resync;
      end else if (entry_valid_q[entry]) begin
        entry_age_q[entry] <= entry_age_q[entry] + 1'b1;
        entry_stale_q[entry] <= entry_stale_q[entry] || resync;
      end
    end
  end

  // Select the crossing that is due
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      go_q <= 1'b0;
      go_seq_q <= '0;
      go_bcid_q <= '0;
      go_bcid_locked_q <= 1'b0;
      go_stale_q <= 1'b0;
    end else begin
      go_q <= |match;
      go_seq_q <= '0;
      go_bcid_q <= '0;
      go_bcid_locked_q <= 1'b0;
      go_stale_q <= resync;
      for (int entry = 0; entry < QUEUE; entry++) begin
        if (match[entry]) begin
          go_seq_q <= entry_seq_q[entry];
          go_bcid_q <= entry_bcid_q[entry];
          go_bcid_locked_q <= entry_bcid_locked_q[entry];
          go_stale_q <= entry_stale_q[entry] || resync;
        end
      end
    end
  end

  // Refuse a read that would overlap the previous crossing's groups
  assign accept = go_q && busy_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if (accept) begin
      busy_q <= BUSY_CYCLES;
    end else if (busy_q != '0) begin
      busy_q <= busy_q - 1'b1;
    end
  end

  // Release the slot in every lane. A crossing that started before the last resync belongs
  // to an old lock, and its slot number may already hold a frame of the new lock, so its read
  // releases nothing and takes no link as good.
  assign rd_start = go_q && !go_stale_q;
  assign rd_slot = go_seq_q[SLOT_W-1:0];
  assign rd_tag = go_seq_q[SEQ_W-1:SLOT_W];
  assign go_good = go_stale_q ? '0 : rd_good;

  assign menu_marker_sent = accept && menu_armed && go_bcid_locked_q && go_bcid_q == '0;

  // Read the payload words of good links
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      word_q <= '0;
      slot_q <= '0;
      good_q <= '0;
      xing_seq_q <= '0;
      xing_bcid_q <= '0;
      marker_q <= 1'b0;
      xing_bcid_locked_q <= 1'b0;
    end else if (accept) begin
      reading_q <= 1'b1;
      word_q <= WORD_W'(1);
      slot_q <= rd_slot;
      good_q <= go_good;
      xing_seq_q <= go_seq_q;
      xing_bcid_q <= go_bcid_q;
      marker_q <= menu_marker_sent;
      xing_bcid_locked_q <= go_bcid_locked_q;
    end else if (reading_q) begin
      word_q <= word_q + 1'b1;
      if (word_q == LAST_WORD) begin
        reading_q <= 1'b0;
      end
    end
  end

  // Copy the timing bits at the read start, when the lanes release the slot
  always_ff @(posedge clk) begin
    if (accept) begin
      timing_q <= rd_timing;
    end
  end

  assign ram_re = accept ? go_good : reading_q ? good_q : '0;
  assign ram_raddr = accept ? {rd_slot, WORD_W'(0)} : {slot_q, word_q};

  // Track the word whose data the buffers return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
      data_group_q <= '0;
    end else begin
      data_valid_q <= accept || reading_q;
      data_group_q <= accept ? '0 : GROUP_W'(word_q);
    end
  end

  // Drive the raw stream with bad links zeroed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw.sb <= '0;
    end else if (data_valid_q) begin
      raw.sb.valid <= 1'b1;
      raw.sb.group <= data_group_q;
      raw.sb.bcid <= xing_bcid_q;
      raw.sb.seq <= xing_seq_q;
      raw.sb.bad_links <= ~good_q;
      raw.sb.menu_switch <= marker_q && data_group_q == '0;
      raw.sb.bcid_locked <= xing_bcid_locked_q;
    end else begin
      raw.sb <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw.rows   <= '0;
      raw.timing <= '0;
    end else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        for (int row = 0; row < ROWS_PER_GROUP; row++) begin
          raw.rows[row][link] <= data_valid_q && good_q[link]
                               ? ram_rdata[link][row*RAW_W+:RAW_W]
                               : '0;
          raw.timing[row][link] <= data_valid_q && good_q[link]
                                 ? timing_q[link][data_group_q][row]
                                 : 1'b0;
        end
      end
    end
  end

endmodule
