// Link lane: framing, checks, lock and alignment-buffer write

module ery_link_lane
  import ery_pkg::*;
#(
    parameter int LINK_INDEX = 0,
    localparam int WORD_W = $clog2(PAYLOAD_WORDS),
    localparam int ADDR_W = SLOT_W + WORD_W,
    localparam int TAG_W = SEQ_W - SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // Link input
    input logic              link_valid,
    input logic              link_start,
    input logic [LINK_W-1:0] link_data,

    // Settings and commands
    input logic              link_enable,
    input logic              resync,
    input logic              realign,
    input logic [BCID_W-1:0] orbit_length,

    // Timing of the word in the first stage
    input logic              tm_bcid_locked,
    input logic [BCID_W-1:0] tm_bcid,
    input logic [ SEQ_W-1:0] tm_seq,
    input logic [SLOT_W-1:0] tm_count,

    // Read side
    input  logic                rd_start,
    input  logic [  SLOT_W-1:0] rd_slot,
    input  logic [   TAG_W-1:0] rd_tag,
    output logic                rd_good,
    output logic [NUM_ROWS-1:0] rd_timing,

    // Alignment buffer write port
    output logic              wr_en,
    output logic [ADDR_W-1:0] wr_addr,
    output logic [LINK_W-1:0] wr_data,

    // Status and error pulses
    output logic                      locked,
    output logic [LINK_ERR_KINDS-1:0] err
);

  localparam int DIFF_W = BCID_W + 1;
  localparam logic [PHASE_W-1:0] LAST_POS = PHASE_W'(FRAME_WORDS - 1);
  localparam logic [LINK_ID_W-1:0] OWN_ID = LINK_ID_W'(LINK_INDEX);
  localparam logic [SLOT_W-1:0] LAG_MAX = SLOT_W'(LINK_LAG_MAX);

  // Input registers
  logic                      in_valid_q;
  logic                      in_start_q;
  logic [        LINK_W-1:0] in_data_q;
  logic                      enable_q;

  // Frame state
  logic                      locked_q;
  logic                      attempt_q;
  logic [       PHASE_W-1:0] pos_q;
  logic                      frame_q;
  logic                      framing_q;
  logic                      stray_q;
  logic [        SLOT_W-1:0] lag_q;
  logic [         CRC_W-1:0] crc_q;

  // Header checks, second stage
  logic                      s2_valid_q;
  logic                      s2_locked_q;
  logic [        DIFF_W-1:0] s2_diff_q;
  logic [        DIFF_W-1:0] s2_wrapped_q;
  logic                      s2_in_range_q;
  logic                      s2_link_id_ok_q;
  logic                      s2_source_q;
  logic                      s2_overflow_q;
  logic [         SEQ_W-1:0] s2_seq_q;
  logic [        SLOT_W-1:0] s2_count_q;
  logic [      NUM_ROWS-1:0] s2_timing_q;

  // Header checks, third stage
  logic [         SEQ_W-1:0] s3_target_q;
  logic                      s3_store_ok_q;
  logic                      s3_write_ok_q;
  logic                      s3_cand_ok_q;
  logic [        SLOT_W-1:0] s3_lag_q;
  logic                      s3_bcid_err_q;
  logic                      s3_link_id_err_q;
  logic                      s3_source_err_q;
  logic                      s3_overflow_q;

  // Write stage
  logic                      wr_word_valid_q;
  logic [        WORD_W-1:0] wr_word_q;
  logic [        LINK_W-1:0] wr_data_q;

  // Slot flags
  logic [         SLOTS-1:0] good_q;
  logic [         SLOTS-1:0] unread_q;
  logic [         TAG_W-1:0] tag_q            [SLOTS];
  logic [      NUM_ROWS-1:0] timing_q         [SLOTS];

  logic                      header;
  logic                      bad_word;
  logic                      unlock;
  logic                      payload_pos;
  logic                      trailer_pos;
  logic                      attempt_start;
  logic                      frame_header;
  logic                      header_check;
  logic                      in_frame;
  logic [         CRC_W-1:0] crc_seed;
  logic [         CRC_W-1:0] crc_next;
  logic                      crc_match;
  logic [        SLOT_W-1:0] header_slot;
  logic                      header_store;
  logic                      overflow;
  logic                      attempt_end;
  logic                      attempt_pass;
  logic                      period_end;
  logic                      missing_now;
  logic                      stray_now;
  logic [LINK_ERR_KINDS-1:0] frame_err;
  logic                      frame_good;
  logic                      flag_set;

  logic [        BCID_W-1:0] header_bcid;
  logic [     LINK_ID_W-1:0] header_link_id;
  logic                      header_source;
  logic [      NUM_ROWS-1:0] header_timing;

  logic [        DIFF_W-1:0] lag_full;
  logic                      lag_small;
  logic [        SLOT_W-1:0] lag_used;

  // Register the link input
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_start_q <= 1'b0;
      enable_q   <= 1'b0;
    end else begin
      in_valid_q <= link_valid;
      in_start_q <= link_start;
      enable_q   <= link_enable;
    end
  end

  always_ff @(posedge clk) begin
    in_data_q <= link_data;
  end

  // Classify the word in the first stage
  assign header = in_valid_q && in_start_q;
  assign bad_word = !in_valid_q || in_start_q;
  assign unlock = resync || realign || !enable_q;
  assign payload_pos = pos_q != '0 && pos_q != LAST_POS;
  assign trailer_pos = pos_q == LAST_POS;
  assign attempt_start = !locked_q && header && tm_bcid_locked && enable_q;
  assign frame_header = locked_q && pos_q == '0 && header;
  assign header_check = attempt_start || frame_header;
  assign in_frame = locked_q ? frame_q : attempt_q && !header;

  // Run the CRC over header and payload
  assign crc_seed = header_check ? CRC_INIT : crc_q;

  ery_link_crc u_crc (
      .crc_in(crc_seed),
      .data(in_data_q),
      .crc_out(crc_next)
  );

  assign crc_match = crc_q == in_data_q[CRC_W-1:0];

  // Extract the header fields
  assign header_bcid = in_data_q[HDR_BCID_LSB+:BCID_W];
  assign header_link_id = in_data_q[HDR_LINK_ID_LSB+:LINK_ID_W];
  assign header_source = in_data_q[HDR_FLAGS_LSB+HDR_FLAG_SOURCE_ERROR];
  assign header_timing = in_data_q[HDR_TIMING_LSB+:NUM_ROWS];

  // Check the slot of a locked header for an unread frame
  assign header_slot = tm_seq[SLOT_W-1:0] - lag_q;
  assign header_store = lag_q <= tm_count;
  assign overflow = frame_header && header_store && unread_q[header_slot];

  // Subtract the header ID, first stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= header_check && !unlock;
    end
  end

  always_ff @(posedge clk) begin
    if (header_check) begin
      s2_locked_q <= locked_q;
      s2_diff_q <= {1'b0, tm_bcid} - {1'b0, header_bcid};
      s2_wrapped_q <= {1'b0, tm_bcid} - {1'b0, header_bcid} + {1'b0, orbit_length};
      s2_in_range_q <= header_bcid < orbit_length;
      s2_link_id_ok_q <= header_link_id == OWN_ID;
      s2_source_q <= header_source;
      s2_overflow_q <= overflow;
      s2_seq_q <= tm_seq;
      s2_count_q <= tm_count;
      s2_timing_q <= header_timing;
    end
  end

  // Wrap the lag and pick the slot, second stage
  assign lag_full  = s2_diff_q[DIFF_W-1] ? s2_wrapped_q : s2_diff_q;
  assign lag_small = lag_full[DIFF_W-1:SLOT_W] == '0 && lag_full[SLOT_W-1:0] <= LAG_MAX;
  assign lag_used  = s2_locked_q ? lag_q : lag_full[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_target_q <= '0;
      s3_store_ok_q <= 1'b0;
      s3_write_ok_q <= 1'b0;
      s3_cand_ok_q <= 1'b0;
      s3_lag_q <= '0;
      s3_bcid_err_q <= 1'b0;
      s3_link_id_err_q <= 1'b0;
      s3_source_err_q <= 1'b0;
      s3_overflow_q <= 1'b0;
    end else if (s2_valid_q) begin
      s3_target_q <= s2_seq_q - SEQ_W'(lag_used);
      s3_store_ok_q <= lag_used <= s2_count_q;
      s3_write_ok_q <= (lag_used <= s2_count_q) && (s2_locked_q
                     ? !s2_overflow_q
                     : s2_in_range_q && lag_small && s2_link_id_ok_q && !s2_source_q);
      s3_cand_ok_q <= s2_in_range_q && lag_small && s2_link_id_ok_q && !s2_source_q;
      s3_lag_q <= lag_full[SLOT_W-1:0];
      s3_bcid_err_q <= !(s2_in_range_q && lag_small && lag_full[SLOT_W-1:0] == lag_q);
      s3_link_id_err_q <= !s2_link_id_ok_q;
      s3_source_err_q <= s2_source_q;
      s3_overflow_q <= s2_overflow_q;
    end
  end

  // Judge an attempt or a locked frame period
  assign attempt_end  = !locked_q && attempt_q && !header && trailer_pos;
  assign attempt_pass = attempt_end && s3_cand_ok_q && !framing_q && in_valid_q && crc_match;
  assign period_end   = locked_q && trailer_pos;

  // Count a missing header and a stray start as they happen, so a resync loses neither
  assign missing_now  = locked_q && pos_q == '0 && !header;
  assign stray_now    = locked_q && pos_q != '0 && !frame_q && header && !stray_q;

  always_comb begin
    frame_err = '0;
    frame_err[LINK_ERR_CRC] = frame_q && in_valid_q && !crc_match;
    frame_err[LINK_ERR_BCID] = frame_q && s3_bcid_err_q;
    frame_err[LINK_ERR_LINK_ID] = frame_q && s3_link_id_err_q;
    frame_err[LINK_ERR_SOURCE] = frame_q && s3_source_err_q;
    frame_err[LINK_ERR_FRAMING] = frame_q && (framing_q || bad_word);
    frame_err[LINK_ERR_OVERFLOW] = frame_q && s3_overflow_q;
  end

  assign frame_good = period_end && frame_q && frame_err == '0 && s3_store_ok_q;
  assign flag_set   = frame_good || (attempt_pass && s3_store_ok_q);

  // Advance the frame state
  always_ff @(posedge clk) begin
    if (!rst_n || unlock) begin
      locked_q <= 1'b0;
      attempt_q <= 1'b0;
      pos_q <= '0;
      frame_q <= 1'b0;
      framing_q <= 1'b0;
      stray_q <= 1'b0;
      lag_q <= '0;
    end else if (locked_q) begin
      pos_q <= trailer_pos ? '0 : pos_q + 1'b1;
      if (pos_q == '0) begin
        frame_q   <= header;
        framing_q <= 1'b0;
        stray_q   <= 1'b0;
      end else begin
        framing_q <= framing_q || (frame_q && bad_word);
        stray_q   <= stray_q || stray_now;
      end
    end else if (attempt_start) begin
      attempt_q <= 1'b1;
      pos_q <= PHASE_W'(1);
      framing_q <= 1'b0;
    end else if (attempt_q) begin
      if (trailer_pos) begin
        attempt_q <= 1'b0;
        pos_q <= '0;
        if (attempt_pass) begin
          locked_q <= 1'b1;
          lag_q <= s3_lag_q;
        end
      end else begin
        pos_q <= pos_q + 1'b1;
        framing_q <= framing_q || bad_word;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (header_check || (payload_pos && in_frame)) begin
      crc_q <= crc_next;
    end
  end

  // Pulse each error kind once per frame period
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err <= '0;
      if (enable_q) begin
        if (period_end) begin
          err <= frame_err;
        end
        err[LINK_ERR_MISSING] <= missing_now;
        err[LINK_ERR_FRAMING] <= stray_now || (period_end && frame_err[LINK_ERR_FRAMING]);
      end
    end
  end

  // Write the payload one stage after the checks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_word_valid_q <= 1'b0;
    end else begin
      wr_word_valid_q <= payload_pos && in_frame && !unlock;
    end
  end

  always_ff @(posedge clk) begin
    wr_word_q <= WORD_W'(pos_q - 1'b1);
    wr_data_q <= in_data_q;
  end

  assign wr_en   = wr_word_valid_q && s3_write_ok_q;
  assign wr_addr = {s3_target_q[SLOT_W-1:0], wr_word_q};
  assign wr_data = wr_data_q;

  // Update the slot flags
  always_ff @(posedge clk) begin
    if (!rst_n || unlock) begin
      good_q   <= '0;
      unread_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (flag_set && s3_target_q[SLOT_W-1:0] == SLOT_W'(slot)) begin
          good_q[slot]   <= 1'b1;
          unread_q[slot] <= 1'b1;
        end else begin
          if (rd_start && rd_slot == SLOT_W'(slot)) begin
            good_q[slot]   <= 1'b0;
            unread_q[slot] <= 1'b0;
          end
          if (frame_header && header_store && header_slot == SLOT_W'(slot)) begin
            good_q[slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Store the tag and timing bits of a good frame
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (flag_set && s3_target_q[SLOT_W-1:0] == SLOT_W'(slot)) begin
        tag_q[slot] <= s3_target_q[SEQ_W-1:SLOT_W];
        timing_q[slot] <= s2_timing_q;
      end
    end
  end

  // Decide the link for the crossing whose read starts now
  assign rd_good = locked_q && link_enable && good_q[rd_slot] && tag_q[rd_slot] == rd_tag;
  assign rd_timing = timing_q[rd_slot];

  assign locked = locked_q;

endmodule
