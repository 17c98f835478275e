// Readout checker

module ery_readout_chk
  import ery_pkg::*;
  import ery_regs_pkg::*;
#(
    localparam int LAT_ADDR_W = $clog2(LATBUF_XINGS * FRAME_BEATS / 2),
    localparam int LINE_INDEX_W = $clog2(FRAME_BEATS / 2),
    localparam int OCC_W = $clog2(DERAND_EVENTS + 1),
    localparam int HOLD_INDEX_W = $clog2(TAU_HOLD_DEPTH),
    localparam int SCORE_INDEX_W = $clog2(ANOMALY_HOLD_DEPTH),
    localparam int BEAT_W = $clog2(FRAME_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic                  psel,
    input logic                  penable,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    // Trigger output
    input logic              trig_valid,
    input logic              trig_sof,
    input logic [TRIG_W-1:0] trig_data,

    // Readout stream
    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [AXIS_W-1:0] m_axis_tdata,
    input logic              m_axis_tlast,
    input logic              busy,

    // Derandomizer and latency buffer
    input logic [       OCC_W-1:0] occupancy,
    input logic                    accept_taken,
    input logic [       OCC_W-1:0] busy_threshold,
    input logic                    lat_we,
    input logic [  LAT_ADDR_W-1:0] lat_addr,
    input logic                    copy_take,
    input logic                    copying,
    input logic [  LAT_ADDR_W-1:0] copy_addr,
    input logic [LINE_INDEX_W-1:0] copy_line,
    input logic                    line_we,
    input logic [LINE_INDEX_W-1:0] line_index,

    // Accepts
    input logic [  INSTANCE_W-1:0] instance_id,
    input logic                    phase_locked,
    input logic                    xing_start,
    input logic [       SEQ_W-1:0] xing_seq,
    input logic [L1_LATENCY_W-1:0] l1_latency,
    input logic                    l1a_received,
    input logic                    l1a_dropped,

    // Counters
    input logic                 counter_clear,
    input logic [COUNTER_W-1:0] l1a_count,
    input logic [COUNTER_W-1:0] l1a_dropped_count,
    input logic [COUNTER_W-1:0] event_count,
    input logic [COUNTER_W-1:0] busy_cycle_count,
    input logic [COUNTER_W-1:0] strobe_err_count,
    input logic [COUNTER_W-1:0] bc0_err_count,
    input logic [COUNTER_W-1:0] oot_rejected_count,
    input logic [COUNTER_W-1:0] merge_low_absent_count,
    input logic [COUNTER_W-1:0] merge_high_absent_count,
    input logic [COUNTER_W-1:0] anomaly_count,

    // Out-of-time counts delivered with the sums
    input logic                sums_valid,
    input logic [   SEQ_W-1:0] sums_seq,
    input oot_counts_t         sums_oot,

    // Objects and sums as they arrive and as they leave the wait
    input sideband_t                  arrive_objects_sb,
    input jet_t      [OUT_JETS-1:0]   arrive_jets,
    input eg_t       [ OUT_EGS-1:0]   arrive_egs,
    input sideband_t                  arrive_sums_sb,
    input sums_t                      arrive_sums,
    input oot_counts_t                arrive_oot,
    input sideband_t                  wait_objects_sb,
    input jet_t      [OUT_JETS-1:0]   wait_jets,
    input eg_t       [ OUT_EGS-1:0]   wait_egs,
    input sideband_t                  wait_sums_sb,
    input sums_t                      wait_sums,
    input oot_counts_t                wait_oot,

    // Tau lists and the frame builder
    input logic                                 taus_valid,
    input logic [         SEQ_W-1:0]            taus_seq,
    input tau_t [      OUT_TAUS-1:0]            taus_items,
    input logic                                 objects_valid,
    input logic [         SEQ_W-1:0]            objects_seq,
    input logic                                 objects_switch,
    input logic [TAU_HOLD_DEPTH-1:0]            hold_valid,
    input logic [TAU_HOLD_DEPTH-1:0][SEQ_W-1:0] hold_tag,
    input logic [  HOLD_INDEX_W-1:0]            written_index,
    input logic [  HOLD_INDEX_W-1:0]            taken_index,
    input tau_t [      OUT_TAUS-1:0]            taken_list,
    input logic [   OBJ_COUNT_W-1:0]            tau_count,

    // Large-radius lists and beat 8
    input logic                     lrj_valid,
    input logic   [      SEQ_W-1:0] lrj_seq,
    input lrjet_t [ OUT_LRJETS-1:0] lrj_items,
    input logic   [  LRM_SIDES-1:0] lrj_absent,
    input logic   [OBJ_COUNT_W-1:0] shadow_lrj_count,
    input logic                     frame_building,
    input logic   [     BEAT_W-1:0] frame_beat_index,
    input logic   [      SEQ_W-1:0] lrj_tag,

    // Anomaly scores and their hold
    input logic                                         score_valid,
    input logic     [                     SEQ_W-1:0]    score_seq,
    input anomaly_t                                     score_result,
    input logic     [        ANOMALY_HOLD_DEPTH-1:0]    score_hold_valid,
    input logic     [ANOMALY_HOLD_DEPTH-1:0][SEQ_W-1:0] score_hold_tag,
    input logic     [             SCORE_INDEX_W-1:0]    score_written_index,
    input logic     [             SCORE_INDEX_W-1:0]    score_taken_index,
    input anomaly_t                                     score_taken,
    input logic                                         score_found
);

  localparam int LAST_LINE = FRAME_BEATS / 2 - 1;
  localparam int LAT_SLOT_W = $clog2(LATBUF_XINGS);
  localparam int EVENT_W = $clog2(DERAND_EVENTS);
  localparam int STALL_LIMIT = 2 * XING_CYCLES;
  localparam int COPY_START = 3;
  localparam int FRAMES_KEPT = 4;
  localparam int FRAME_INDEX_W = $clog2(FRAMES_KEPT);
  localparam int SUMS_KEPT = 8;
  localparam int SUMS_INDEX_W = $clog2(SUMS_KEPT);
  localparam int FRAME_SEQ_LSB = 72;
  localparam int FRAME_HEADER_USED = 84;
  localparam int FRAME_OOT_FLAGGED_LSB = 0;
  localparam int FRAME_OOT_REJECTED_LSB = 16;
  localparam int FRAME_OOT_ET_LSB = 32;
  localparam int FRAME_ABSENT_LSB = 96;
  localparam int FRAME_ANOMALY_FLAG = 58;
  localparam int FRAME_NO_SCORE = 59;
  localparam int FRAME_SCORE_LSB = 64;
  localparam int FRAME_SCORE_FLAG = FRAME_SCORE_LSB + ANOMALY_SCORE_W;
  localparam logic [TRIG_W-1:0] MONITOR_FIELDS = (TRIG_W'({OOT_COUNT_W{1'b1}}) << FRAME_OOT_FLAGGED_LSB)
      | (TRIG_W'({OOT_COUNT_W{1'b1}}) << FRAME_OOT_REJECTED_LSB)
      | (TRIG_W'({OOT_ET_W{1'b1}}) << FRAME_OOT_ET_LSB)
      | (TRIG_W'({LRM_SIDES{1'b1}}) << FRAME_ABSENT_LSB)
      | (TRIG_W'({ANOMALY_T_W{1'b1}}) << FRAME_SCORE_LSB);
  localparam int COUNTS = 9;
  localparam int OWED_W = 4;
  localparam int REGISTER_WAITS = 0;
  localparam int SPY_WAITS = 4;
  localparam logic [APB_ADDR_W-1:0] DETA_END = APB_ADDR_W'(REG_DETA_BASE + 2 * REG_DETA_BANK_STRIDE);
  localparam logic [APB_ADDR_W-1:0] SPY_END = APB_ADDR_W'(REG_SPY_BASE + 4 * SPY_WORDS);
  localparam logic [APB_ADDR_W-1:0] WEIGHT_END = APB_ADDR_W'(REG_ANOMALY_W_BASE
                                                             + 2 * REG_ANOMALY_W_BANK_STRIDE);

  // Delta-eta table and weight RAM transfers share one limit of wait states
  localparam int RAM_ACCESS_WAITS = 24;

  logic started;
  int waits;
  int wait_limit;
  logic setup_seen;
  int beat;
  logic [COUNTER_W-1:0] counts[COUNTS];
  logic [COUNTER_W-1:0] last_counts[COUNTS];
  logic last_clear;
  logic counts_valid;

  // Frames kept as the latency buffer keeps them, with the slots whose frame is still leaving
  logic [TRIG_W-1:0] frame_store[LATBUF_XINGS][FRAME_BEATS];
  logic [LATBUF_XINGS-1:0] frame_written;
  logic [LATBUF_XINGS-1:0] frame_open;
  logic [LAT_SLOT_W-1:0] frame_slot;
  logic [TRIG_W-1:0] even_beat;
  int beat_index;

  // Accepts and the events they must send
  logic [LAT_SLOT_W-1:0] target_slot;
  logic full;
  logic take;
  logic seen;
  logic [COUNTER_W-1:0] xing_number;
  logic [COUNTER_W-1:0] accept_xing;
  logic [COUNTER_W-1:0] seen_xing;
  logic second;
  logic drop_pending;
  logic [COUNTER_W-1:0] events_taken;
  logic [COUNTER_W-1:0] events_sent;
  logic [COUNTER_W-1:0] events_copied;
  logic [TRIG_W-1:0] event_beats[DERAND_EVENTS][FRAME_BEATS];
  logic [LAT_SLOT_W-1:0] event_slot[DERAND_EVENTS];
  longint event_ready[DERAND_EVENTS];
  longint event_due[DERAND_EVENTS];
  logic [DERAND_EVENTS-1:0] event_follow;
  logic copy_cycle;
  logic [COUNTER_W-1:0] model_event;
  int model_lines;
  logic [EVENT_W-1:0] model_index;
  logic model_copy;
  logic copy_write;
  logic copy_write_read;
  logic copy_written;
  logic copy_written_read;
  logic [COUNTER_W-1:0] event_number[DERAND_EVENTS];
  logic event_dropped[DERAND_EVENTS];
  logic [BCID_W-1:0] event_bcid[DERAND_EVENTS];
  logic [EVENT_W-1:0] out_event;
  int word;
  int stall;
  logic [AXIS_W-1:0] expected_word;

  // Tau lists stored and not yet taken
  logic [TAU_HOLD_DEPTH-1:0] list_waiting;
  tau_t [TAU_HOLD_DEPTH-1:0][OUT_TAUS-1:0] stored_list;
  logic [TAU_HOLD_DEPTH-1:0][SEQ_W-1:0] stored_tag;
  logic [TAU_HOLD_DEPTH-1:0][SEQ_W-1:0] stored_number;
  logic [SEQ_W-1:0] list_number;
  logic [TAU_HOLD_DEPTH-1:0] stored_match;
  logic list_found;
  tau_t [OUT_TAUS-1:0] found_list;
  logic [OBJ_COUNT_W-1:0] last_tau_count;
  logic last_marker;

  // Frames in the order their objects reach the frame builder, and the frame on the output
  logic [COUNTER_W-1:0] frames_in;
  logic [COUNTER_W-1:0] frames_out;
  logic [FRAME_INDEX_W-1:0] frame_in_index;
  logic [FRAME_INDEX_W-1:0] frame_out_index;
  logic [FRAME_INDEX_W-1:0] monitor_index;

  // Large-radius lists owed to recent frames and the list of the frame in progress
  logic [FRAMES_KEPT-1:0] list_owed;
  logic [FRAMES_KEPT-1:0][SEQ_W-1:0] owed_tag;
  logic [FRAMES_KEPT-1:0][COUNTER_W-1:0] owed_number;
  logic list_match;
  logic [COUNTER_W-1:0] list_frame;
  logic [FRAMES_KEPT-1:0] owed_done;
  logic own_list;
  logic [OWED_W-1:0] lists_for_frame;
  logic [OWED_W-1:0] strays_for_frame;
  logic [SEQ_W-1:0] lrj_frame_seq;
  logic [OBJ_COUNT_W-1:0] lrj_active_count;
  logic [OBJ_COUNT_W-1:0] lrj_frame_count;
  lrjet_t [OUT_LRJETS-1:0] lrj_frame_list;
  logic lrj_shown;
  logic [OBJ_COUNT_W-1:0] lrj_shown_count;
  lrjet_t [OUT_LRJETS-1:0] lrj_shown_list;
  logic lrj_beat_selected;

  // Out-of-time counts as delivered, those each frame took, and the checker's own
  // rejected-tower counter
  logic [SUMS_KEPT-1:0] sums_waiting;
  logic [SUMS_KEPT-1:0][SEQ_W-1:0] sums_tag;
  logic [SUMS_KEPT-1:0][COUNTER_W-1:0] sums_number;
  oot_counts_t sums_kept[SUMS_KEPT];
  logic [COUNTER_W-1:0] sums_count;
  logic sums_match;
  oot_counts_t sums_found;
  logic [SUMS_KEPT-1:0] sums_done;
  oot_counts_t frame_oot[FRAMES_KEPT];
  logic [FRAMES_KEPT-1:0] frame_oot_valid;
  logic [SEQ_W-1:0] monitor_seq;
  logic monitor_beat;
  oot_counts_t monitor_expected;
  logic [COUNTER_W:0] oot_total;
  logic [COUNTER_W-1:0] oot_model;

  // Absent sides of each frame's own list, and the checker's own merge counters
  logic [LRM_SIDES-1:0] frame_absent[FRAMES_KEPT];
  logic [LRM_SIDES-1:0] monitor_absent;
  logic [LRM_SIDES-1:0] monitor_absent_expected;
  logic [LRM_SIDES-1:0][COUNTER_W-1:0] absent_model;

  // Scores stored and not yet taken, the score each crossing took, and the checker's own
  // ANOMALY_COUNT
  logic [ANOMALY_HOLD_DEPTH-1:0] score_waiting;
  anomaly_t [ANOMALY_HOLD_DEPTH-1:0] stored_score;
  logic [ANOMALY_HOLD_DEPTH-1:0][SEQ_W-1:0] stored_score_tag;
  logic [ANOMALY_HOLD_DEPTH-1:0][SEQ_W-1:0] stored_score_number;
  longint stored_score_cycle[ANOMALY_HOLD_DEPTH];
  logic [SEQ_W-1:0] score_number;
  logic [ANOMALY_HOLD_DEPTH-1:0] score_match;
  logic expect_found;
  anomaly_t expect_score;
  anomaly_t frame_score[FRAMES_KEPT];
  logic frame_found[FRAMES_KEPT];
  logic [SEQ_W-1:0] header_seq;
  logic [COUNTER_W-1:0] anomaly_model;
  longint cycle;

  // Objects and sums FRAME_WAIT cycles back, and the crossing of the sums the frame takes
  sideband_t objects_sb_line[FRAME_WAIT];
  jet_t [OUT_JETS-1:0] jets_line[FRAME_WAIT];
  eg_t [OUT_EGS-1:0] egs_line[FRAME_WAIT];
  sideband_t sums_sb_line[FRAME_WAIT];
  sums_t sums_line[FRAME_WAIT];
  oot_counts_t oot_line[FRAME_WAIT];
  logic [SEQ_W-1:0] last_sums_seq;
  logic [SEQ_W-1:0] frame_sums_seq;

  // Mark the cycles after the first, which have a past to compare
  // Clear the flag in an initial block, not by reset, so that a two-state run also skips the
  // first cycle. It is set in a plain always block, because always_ff allows no other writer.
  initial begin
    started = 1'b0;
  end

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Count the wait states of the transfer
  always_ff @(posedge clk) begin
    if (!rst_n || !(psel && penable) || pready) begin
      waits <= 0;
    end else begin
      waits <= waits + 1;
    end
  end

  // Track a setup phase since reset, because an access phase without one waits one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_seen <= 1'b0;
    end else if (psel && !penable) begin
      setup_seen <= 1'b1;
    end
  end

  always_comb begin
    if (paddr >= REG_DETA_BASE && paddr < DETA_END) begin
      wait_limit = RAM_ACCESS_WAITS;
    end else if (paddr >= REG_SPY_BASE && paddr < SPY_END) begin
      wait_limit = SPY_WAITS;
    end else if (paddr >= REG_ANOMALY_W_BASE && paddr < WEIGHT_END) begin
      wait_limit = RAM_ACCESS_WAITS;
    end else begin
      wait_limit = REGISTER_WAITS;
    end
  end

  // Count the beats of the frame on the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= FRAME_BEATS;
    end else if (trig_sof) begin
      beat <= 1;
    end else if (trig_valid) begin
      beat <= beat + 1;
    end
  end

  // Store each line of the frame as it is written
  assign beat_index = trig_sof ? 0 : beat;

  always_ff @(posedge clk) begin
    if (trig_valid && !beat_index[0]) begin
      even_beat <= trig_data;
    end
    if (trig_valid && beat_index[0]) begin
      frame_store[frame_slot][beat_index-1] <= even_beat;
      frame_store[frame_slot][beat_index]   <= trig_data;
    end
    if (trig_sof) begin
      frame_slot <= trig_data[FRAME_SEQ_LSB+:LAT_SLOT_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_written <= '0;
      frame_open    <= '0;
    end else begin
      if (trig_valid && beat_index == FRAME_BEATS - 1) begin
        frame_written[frame_slot] <= 1'b1;
        frame_open[frame_slot]    <= 1'b0;
      end
      if (trig_sof) begin
        frame_open[trig_data[FRAME_SEQ_LSB+:LAT_SLOT_W]] <= 1'b1;
      end
    end
  end

  // Decide each accept from its crossing and the free events
  assign target_slot = LAT_SLOT_W'(xing_seq - SEQ_W'(l1_latency));
  assign full = events_taken - events_sent == COUNTER_W'(DERAND_EVENTS);
  assign accept_xing = xing_number + COUNTER_W'(xing_start);
  assign second = seen && seen_xing == accept_xing;
  assign take = l1a_received && !l1a_dropped;

  // Number the crossings in the order they start, since the sequence number repeats after a
  // resync and every 256 crossings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xing_number <= '0;
    end else begin
      xing_number <= accept_xing;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !phase_locked) begin
      seen <= 1'b0;
    end else if (l1a_received) begin
      seen <= 1'b1;
    end
    if (l1a_received) begin
      seen_xing <= accept_xing;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_pending <= 1'b0;
    end else if (l1a_dropped) begin
      drop_pending <= 1'b1;
    end else if (take) begin
      drop_pending <= 1'b0;
    end
  end

  // Queue the slot, number and flag of each taken accept
  always_ff @(posedge clk) begin
    if (take) begin
      event_slot[events_taken[EVENT_W-1:0]]    <= target_slot;
      event_ready[events_taken[EVENT_W-1:0]]   <= cycle + longint'(COPY_START);
      event_number[events_taken[EVENT_W-1:0]]  <= l1a_count;
      event_dropped[events_taken[EVENT_W-1:0]] <= drop_pending;
    end
  end

  // Copy the events in order, five copy cycles each, from COPY_START cycles after the take
  assign copy_cycle = !(trig_valid && !beat_index[0]);
  assign model_index = model_event[EVENT_W-1:0];
  assign model_copy = model_lines != 0
      || model_event != events_taken && cycle >= event_ready[model_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_event <= '0;
      model_lines <= 0;
    end else if (model_copy && copy_cycle) begin
      if (model_lines == LAST_LINE) begin
        model_event <= model_event + 1'b1;
        model_lines <= 0;
      end else begin
        model_lines <= model_lines + 1;
      end
    end
  end

  // Take the frame at the first copy cycle: one still leaving is taken once whole, any other
  // at once, and a slot never written gives zeros
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_follow <= '0;
    end else begin
      if (model_copy && copy_cycle && model_lines == 0) begin
        event_follow[model_index] <= frame_open[event_slot[model_index]];
        event_due[model_index] <= cycle + longint'(XING_CYCLES);
        for (int index = 0; index < FRAME_BEATS; index++) begin
          event_beats[model_index][index] <= frame_written[event_slot[model_index]]
              ? frame_store[event_slot[model_index]][index] : '0;
        end
      end
      for (int entry = 0; entry < DERAND_EVENTS; entry++) begin
        if (event_follow[entry] && cycle == event_due[entry]) begin
          event_follow[entry] <= 1'b0;
          for (int index = 0; index < FRAME_BEATS; index++) begin
            event_beats[entry][index] <= frame_store[event_slot[entry]][index];
          end
        end
      end
    end
  end

  // Note each write into the slot being copied, and whether it lands on a line already read
  assign copy_write = lat_we && copying && lat_addr >= copy_addr - LAT_ADDR_W'(copy_line)
      && lat_addr <= copy_addr - LAT_ADDR_W'(copy_line) + LAT_ADDR_W'(LAST_LINE);
  assign copy_write_read = lat_addr < copy_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || copy_take) begin
      copy_written      <= 1'b0;
      copy_written_read <= 1'b0;
    end else if (copy_write) begin
      copy_written      <= 1'b1;
      copy_written_read <= copy_write_read;
    end
  end

  // Follow the events on the stream
  assign out_event = events_sent[EVENT_W-1:0];

  always_comb begin
    if (word == 0) begin
      expected_word = '0;
      expected_word[31:0] = event_number[out_event];
      expected_word[32+:BCID_W] = event_beats[out_event][0][BCID_W-1:0];
      expected_word[44+:INSTANCE_W] = instance_id;
      expected_word[47] = event_dropped[out_event];
    end else begin
      expected_word = event_beats[out_event][(word-1)/2][AXIS_W*((word-1)%2)+:AXIS_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_taken  <= '0;
      events_sent   <= '0;
      events_copied <= '0;
      word          <= 0;
      stall         <= 0;
    end else begin
      if (take) begin
        events_taken <= events_taken + 1'b1;
      end
      if (line_we && line_index == LINE_INDEX_W'(LAST_LINE)) begin
        events_copied <= events_copied + 1'b1;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        if (m_axis_tlast) begin
          events_sent <= events_sent + 1'b1;
          word        <= 0;
        end else begin
          word <= word + 1;
        end
      end
      if (events_taken != events_sent && !m_axis_tvalid) begin
        stall <= stall + 1;
      end else begin
        stall <= 0;
      end
    end
  end

  // Keep the counters of the last cycle
  assign counts[0] = l1a_count;
  assign counts[1] = l1a_dropped_count;
  assign counts[2] = event_count;
  assign counts[3] = busy_cycle_count;
  assign counts[4] = strobe_err_count;
  assign counts[5] = bc0_err_count;
  assign counts[6] = merge_low_absent_count;
  assign counts[7] = merge_high_absent_count;
  assign counts[8] = anomaly_count;

  always_ff @(posedge clk) begin
    last_counts  <= counts;
    last_clear   <= counter_clear;
    counts_valid <= rst_n;
  end

  // Follow the tau lists from the sorter to the frame builder. Crossings take their lists in the
  // order they were sorted, so when two waiting lists share a sequence number after a resync,
  // the one sent first is owed to the crossing that comes first.
  always_comb begin
    logic [SEQ_W-1:0] oldest_age;
    list_found   = 1'b0;
    found_list   = '0;
    stored_match = '0;
    oldest_age   = '0;
    for (int entry = 0; entry < TAU_HOLD_DEPTH; entry++) begin
      logic [SEQ_W-1:0] age;
      age = list_number - stored_number[entry];
      if (list_waiting[entry] && stored_tag[entry] == objects_seq
          && (!list_found || age > oldest_age)) begin
        list_found = 1'b1;
        found_list = stored_list[entry];
        stored_match = '0;
        stored_match[entry] = 1'b1;
        oldest_age = age;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_number <= '0;
    end else if (taus_valid) begin
      list_number <= list_number + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_waiting <= '0;
    end else begin
      if (objects_valid) begin
        list_waiting <= list_waiting & ~stored_match;
      end
      if (taus_valid) begin
        list_waiting[written_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (taus_valid) begin
      stored_list[written_index] <= taus_items;
      stored_tag[written_index] <= taus_seq;
      stored_number[written_index] <= list_number;
    end
  end

  always_ff @(posedge clk) begin
    last_tau_count <= tau_count;
    last_marker    <= objects_valid && objects_switch;
  end

  // Follow the scores as the tau lists, the oldest waiting score of the crossing first
  always_comb begin
    logic [SEQ_W-1:0] oldest_age;
    expect_found = 1'b0;
    expect_score = '0;
    score_match  = '0;
    oldest_age   = '0;
    for (int entry = 0; entry < ANOMALY_HOLD_DEPTH; entry++) begin
      logic [SEQ_W-1:0] age;
      age = score_number - stored_score_number[entry];
      if (score_waiting[entry] && stored_score_tag[entry] == objects_seq
          && (!expect_found || age > oldest_age)) begin
        expect_found = 1'b1;
        expect_score = stored_score[entry];
        score_match = '0;
        score_match[entry] = 1'b1;
        oldest_age = age;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle         <= 0;
      score_number  <= '0;
      score_waiting <= '0;
    end else begin
      cycle <= cycle + 1;
      if (score_valid) begin
        score_number <= score_number + 1'b1;
      end
      if (objects_valid) begin
        score_waiting <= score_waiting & ~score_match;
      end
      if (score_valid) begin
        score_waiting[score_written_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (score_valid) begin
      stored_score[score_written_index] <= score_result;
      stored_score_tag[score_written_index] <= score_seq;
      stored_score_number[score_written_index] <= score_number;
      stored_score_cycle[score_written_index] <= cycle;
    end
  end

  // Keep the score each crossing took until its beats leave
  assign header_seq = trig_data[FRAME_SEQ_LSB+:SEQ_W];

  always_ff @(posedge clk) begin
    if (objects_valid) begin
      frame_score[frame_in_index] <= expect_found ? expect_score : '0;
      frame_found[frame_in_index] <= expect_found;
    end
  end

  // Number the frames as their objects come and as their beat 0 leaves. Every objects strobe
  // starts a frame two cycles later, so both counts follow the same frames.
  assign frame_in_index  = frames_in[FRAME_INDEX_W-1:0];
  assign frame_out_index = frames_out[FRAME_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_in     <= '0;
      frames_out    <= '0;
      monitor_index <= '0;
    end else begin
      if (objects_valid) begin
        frames_in <= frames_in + 1'b1;
      end
      if (trig_sof) begin
        frames_out    <= frames_out + 1'b1;
        monitor_index <= frame_out_index;
      end
    end
  end

  // Count each beat 9 with the flag set, losing it in a clearing cycle
  always_ff @(posedge clk) begin
    if (!rst_n || counter_clear) begin
      anomaly_model <= '0;
    end else if (monitor_beat && trig_data[FRAME_SCORE_FLAG] && anomaly_model != '1) begin
      anomaly_model <= anomaly_model + 1'b1;
    end
  end

  // Match each list to the oldest recent frame with its tag whose list has not come
  // Lists come in frame order, so a list also settles every older frame, whose own list can
  // no longer come. A tag seen again after a resync or a wrap then finds only its own frame.
  always_comb begin
    logic [COUNTER_W-1:0] oldest_age;
    list_match = 1'b0;
    list_frame = '0;
    oldest_age = '0;
    for (int entry = 0; entry < FRAMES_KEPT; entry++) begin
      logic [COUNTER_W-1:0] age;
      age = frames_in - owed_number[entry];
      if (list_owed[entry] && owed_tag[entry] == lrj_seq && (!list_match || age > oldest_age)) begin
        list_match = 1'b1;
        list_frame = owed_number[entry];
        oldest_age = age;
      end
    end
    owed_done = '0;
    for (int entry = 0; entry < FRAMES_KEPT; entry++) begin
      owed_done[entry] = list_match && frames_in - owed_number[entry] >= oldest_age;
    end
  end

  assign own_list = lrj_valid && list_match && list_frame == frames_in - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_owed <= '0;
    end else begin
      if (lrj_valid) begin
        list_owed <= list_owed & ~owed_done;
      end
      if (objects_valid) begin
        list_owed[frame_in_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (objects_valid) begin
      owed_tag[frame_in_index]    <= objects_seq;
      owed_number[frame_in_index] <= frames_in;
    end
  end

  // Take the list of the frame's own crossing and count any other list that comes
  // A list in the cycle of new objects belongs to an earlier crossing, and the frame builder
  // does not hold it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lists_for_frame  <= '0;
      strays_for_frame <= '0;
      lrj_active_count <= MENU_RESET.lrj_count;
      lrj_frame_count  <= MENU_RESET.lrj_count;
      lrj_frame_seq    <= '0;
      lrj_frame_list   <= '0;
    end else if (objects_valid) begin
      lists_for_frame  <= '0;
      strays_for_frame <= '0;
      lrj_frame_seq    <= objects_seq;
      lrj_frame_list   <= '0;
      if (objects_switch) begin
        lrj_active_count <= shadow_lrj_count;
        lrj_frame_count  <= shadow_lrj_count;
      end else begin
        lrj_frame_count <= lrj_active_count;
      end
    end else if (own_list) begin
      lists_for_frame <= lists_for_frame + 1'b1;
      lrj_frame_list  <= lrj_items;
    end else if (lrj_valid) begin
      strays_for_frame <= strays_for_frame + 1'b1;
    end
  end

  // Keep the frame's list and count for beat 8 on the output
  assign lrj_beat_selected = frame_building && frame_beat_index == BEAT_W'(BEAT_LRJETS);

  always_ff @(posedge clk) begin
    lrj_shown <= rst_n && lrj_beat_selected;
    if (lrj_beat_selected) begin
      lrj_shown_count <= lrj_frame_count;
      lrj_shown_list  <= lrj_frame_list;
    end
  end

  // Keep the counts of each crossing until beat 9 of its frame
  assign monitor_beat = trig_valid && !trig_sof && beat_index == BEAT_MONITOR;
  assign monitor_expected = frame_oot[monitor_index];

  always_ff @(posedge clk) begin
    if (trig_sof) begin
      monitor_seq <= trig_data[FRAME_SEQ_LSB+:SEQ_W];
    end
  end

  // Give each frame the oldest waiting counts delivered with its tag, as for the lists
  always_comb begin
    logic [COUNTER_W-1:0] oldest_age;
    sums_match = 1'b0;
    sums_found = '0;
    oldest_age = '0;
    for (int entry = 0; entry < SUMS_KEPT; entry++) begin
      logic [COUNTER_W-1:0] age;
      age = sums_count - sums_number[entry];
      if (sums_waiting[entry] && sums_tag[entry] == objects_seq
          && (!sums_match || age > oldest_age)) begin
        sums_match = 1'b1;
        sums_found = sums_kept[entry];
        oldest_age = age;
      end
    end
    sums_done = '0;
    for (int entry = 0; entry < SUMS_KEPT; entry++) begin
      sums_done[entry] = sums_match && sums_count - sums_number[entry] >= oldest_age;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sums_waiting    <= '0;
      sums_count      <= '0;
      frame_oot_valid <= '0;
    end else begin
      if (objects_valid) begin
        sums_waiting <= sums_waiting & ~sums_done;
        frame_oot_valid[frame_in_index] <= sums_match;
      end
      if (sums_valid) begin
        sums_waiting[sums_count[SUMS_INDEX_W-1:0]] <= 1'b1;
        sums_count <= sums_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sums_valid) begin
      sums_tag[sums_count[SUMS_INDEX_W-1:0]]    <= sums_seq;
      sums_number[sums_count[SUMS_INDEX_W-1:0]] <= sums_count;
      sums_kept[sums_count[SUMS_INDEX_W-1:0]]   <= sums_oot;
    end
    if (objects_valid) begin
      frame_oot[frame_in_index] <= sums_found;
    end
  end

  // Add each beat 9's rejected count, losing one in a clearing cycle
  assign oot_total = {1'b0, oot_model}
      + (COUNTER_W + 1)'(trig_data[FRAME_OOT_REJECTED_LSB+:OOT_COUNT_W]);

  always_ff @(posedge clk) begin
    if (!rst_n || counter_clear) begin
      oot_model <= '0;
    end else if (monitor_beat) begin
      oot_model <= oot_total[COUNTER_W] ? '1 : oot_total[COUNTER_W-1:0];
    end
  end

  // Keep the absent sides of each crossing's list until beat 9 of its frame
  // A frame whose list never came has no absent side.
  assign monitor_absent = trig_data[FRAME_ABSENT_LSB+:LRM_SIDES];
  assign monitor_absent_expected = frame_absent[monitor_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < FRAMES_KEPT; entry++) begin
        frame_absent[entry] <= '0;
      end
    end else if (objects_valid) begin
      frame_absent[frame_in_index] <= '0;
    end else if (own_list) begin
      frame_absent[frame_in_index-1'b1] <= lrj_absent;
    end
  end

  // Count each beat 9's absent sides, losing them in a clearing cycle
  always_ff @(posedge clk) begin
    if (!rst_n || counter_clear) begin
      absent_model <= '0;
    end else if (monitor_beat) begin
      for (int side = 0; side < LRM_SIDES; side++) begin
        if (monitor_absent[side] && absent_model[side] != '1) begin
          absent_model[side] <= absent_model[side] + 1'b1;
        end
      end
    end
  end

  // Follow the objects and sums through the wait
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < FRAME_WAIT; stage++) begin
        objects_sb_line[stage] <= '0;
        sums_sb_line[stage] <= '0;
      end
    end else begin
      objects_sb_line[0] <= arrive_objects_sb;
      sums_sb_line[0] <= arrive_sums_sb;
      for (int stage = 1; stage < FRAME_WAIT; stage++) begin
        objects_sb_line[stage] <= objects_sb_line[stage-1];
        sums_sb_line[stage] <= sums_sb_line[stage-1];
      end
    end
    jets_line[0] <= arrive_jets;
    egs_line[0]  <= arrive_egs;
    sums_line[0] <= arrive_sums;
    oot_line[0]  <= arrive_oot;
    for (int stage = 1; stage < FRAME_WAIT; stage++) begin
      jets_line[stage] <= jets_line[stage-1];
      egs_line[stage]  <= egs_line[stage-1];
      sums_line[stage] <= sums_line[stage-1];
      oot_line[stage]  <= oot_line[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_sums_seq <= '0;
    end else if (wait_sums_sb.valid) begin
      last_sums_seq <= wait_sums_sb.seq;
    end
  end

  assign frame_sums_seq = wait_sums_sb.valid ? wait_sums_sb.seq : last_sums_seq;

  // APB4
  a_reset_outputs :
  assert property (@(posedge clk) started && $past(!rst_n) |-> !pready && !pslverr && prdata == '0)
  else $error("APB outputs not low in reset");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_quiet_unless_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> !pslverr && prdata == '0)
  else $error("pslverr or prdata without pready");

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready && setup_seen |-> waits < wait_limit)
  else $error("transfer to %h waits more than %0d states", paddr, wait_limit);

  // Readout stream
  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("stream word changed before it was taken");

  a_stream_reset :
  assert property (@(posedge clk) started && $past(
      !rst_n
  ) |-> !m_axis_tvalid && !m_axis_tlast && m_axis_tdata == '0 && busy)
  else $error("stream or busy wrong in reset");

  // Trigger frame framing
  a_trigger_reset :
  assert property (@(posedge clk) started && $past(
      !rst_n
  ) |-> !trig_valid && !trig_sof && trig_data == '0)
  else $error("trigger output not low in reset");

  a_sof_valid :
  assert property (@(posedge clk) disable iff (!rst_n) trig_sof |-> trig_valid)
  else $error("trig_sof without trig_valid");

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !trig_valid |-> trig_data == '0)
  else $error("trig_data not zero while trig_valid is low");

  a_frame_starts_with_sof :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid && beat >= FRAME_BEATS |-> trig_sof)
  else $error("beat after the end of a frame without trig_sof");

  a_frame_complete :
  assert property (@(posedge clk) disable iff (!rst_n) beat < FRAME_BEATS |-> trig_valid)
  else $error("frame ended before its last beat");

  // Derandomizer
  a_never_over_full :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= OCC_W'(DERAND_EVENTS))
  else $error("derandomizer holds more than %0d events", DERAND_EVENTS);

  a_busy_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> busy == (OCC_W'(DERAND_EVENTS) - occupancy - OCC_W'(accept_taken) < busy_threshold))
  else $error("busy does not follow the free events");

  // Accepts
  a_accept_full :
  assert property (@(posedge clk) disable iff (!rst_n) l1a_received && full |-> l1a_dropped)
  else $error("accept taken at a full derandomizer");

  a_accept_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1a_received |-> l1a_dropped == (full || second))
  else
    $error("accept in crossing %0d dropped=%b, expected %b", xing_seq, l1a_dropped, full || second);

  // Events
  a_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid |-> events_taken != events_sent)
  else $error("stream word with no accept waiting");

  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   events_taken - events_sent <= COUNTER_W'(DERAND_EVENTS)
                   && events_copied - events_sent <= events_taken - events_sent)
  else $error("%0d events taken, %0d copied, %0d sent", events_taken, events_copied, events_sent);

  a_event_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && m_axis_tready |-> m_axis_tlast == (word == EVENT_WORDS - 1))
  else $error("m_axis_tlast wrong at word %0d", word);

  a_event_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && m_axis_tready |-> m_axis_tdata == expected_word)
  else
    $error("event %0d word %0d is %h, expected %h", events_sent, word, m_axis_tdata, expected_word);

  a_event_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall < STALL_LIMIT)
  else $error("no stream word for %0d cycles with an event waiting", stall);

  // Latency buffer
  a_copy_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
                   copy_write && copy_written |-> copy_write_read == copy_written_read)
  else $error("latency buffer writes on both sides of the copy of their slot");

  // Tau list hold
  a_tau_list_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   objects_valid |-> hold_valid[taken_index] && hold_tag[taken_index] == objects_seq)
  else
    $error(
        "crossing %0d took tau entry %0d, valid %b, of crossing %0d",
        objects_seq,
        taken_index,
        hold_valid[taken_index],
        hold_tag[taken_index]
    );

  a_tau_list_items :
  assert property (@(posedge clk) disable iff (!rst_n)
                   objects_valid && list_found |-> taken_list == found_list)
  else $error("crossing %0d took tau items not sent for it", objects_seq);

  a_tau_list_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   taus_valid && list_waiting[written_index]
                   |-> objects_valid && stored_match[written_index])
  else $error("tau list of crossing %0d written over a list not yet taken", taus_seq);

  a_tau_count_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
                   counts_valid && tau_count != last_tau_count |-> last_marker)
  else $error("active tau count changed off the marker");

  // Anomaly score hold and its beats
  a_score_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   objects_valid && score_found
                   |-> score_hold_valid[score_taken_index]
                   && score_hold_tag[score_taken_index] == objects_seq)
  else
    $error(
        "crossing %0d took score entry %0d, valid %b, of crossing %0d",
        objects_seq,
        score_taken_index,
        score_hold_valid[score_taken_index],
        score_hold_tag[score_taken_index]
    );

  a_score_found :
  assert property (@(posedge clk) disable iff (!rst_n)
                   objects_valid |-> score_found == expect_found)
  else
    $error(
        "crossing %0d found a score %b, but a score of it waits %b",
        objects_seq,
        score_found,
        expect_found
    );

  a_score_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   objects_valid && expect_found |-> score_taken == expect_score)
  else $error("crossing %0d took score %h, sent %h", objects_seq, score_taken, expect_score);

  a_score_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   counts_valid |-> $countones(score_hold_valid & ~$past(score_hold_valid))
                   <= int'($past(score_valid))
                   && $countones($past(score_hold_valid) & ~score_hold_valid)
                   <= int'($past(objects_valid && score_found)) + int'($past(score_valid)))
  else $error("score hold entries changed by more than one store and one take");

  a_score_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   score_valid && score_waiting[score_written_index]
                   && !(objects_valid && score_match[score_written_index])
                   |-> cycle - stored_score_cycle[score_written_index] > longint'(ANOMALY_WAIT))
  else
    $error(
        "score of crossing %0d written over the score of crossing %0d before its frame",
        score_seq,
        stored_score_tag[score_written_index]
    );

  a_score_header :
  assert property (@(posedge clk) disable iff (!rst_n)
                   trig_sof
                   |-> trig_data[FRAME_NO_SCORE] == !frame_found[frame_out_index]
                   && trig_data[FRAME_ANOMALY_FLAG] == frame_score[frame_out_index].flag)
  else
    $error(
        "beat 0 of crossing %0d has flag %b and no-score %b, its score %h found %b",
        header_seq,
        trig_data[FRAME_ANOMALY_FLAG],
        trig_data[FRAME_NO_SCORE],
        frame_score[frame_out_index],
        frame_found[frame_out_index]
    );

  a_score_monitor :
  assert property (@(posedge clk) disable iff (!rst_n)
                   monitor_beat
                   |-> trig_data[FRAME_SCORE_LSB+:ANOMALY_T_W] == frame_score[monitor_index])
  else
    $error(
        "beat %0d of crossing %0d has score %h, expected %h",
        BEAT_MONITOR,
        $sampled(monitor_seq),
        $sampled(trig_data[FRAME_SCORE_LSB+:ANOMALY_T_W]),
        $sampled(frame_score[monitor_index])
    );

  a_anomaly_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   counts_valid |-> anomaly_count == anomaly_model)
  else
    $error("ANOMALY_COUNT is %0d, expected %0d", $sampled(anomaly_count), $sampled(anomaly_model));

  // Large-radius lists and beat 8
  a_lrj_list_owed :
  assert property (@(posedge clk) disable iff (!rst_n) lrj_valid |-> list_match)
  else
    $error("large-radius list of crossing %0d with no objects before it, or a second one",
           lrj_seq);

  a_lrj_list_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lrj_beat_selected |-> lists_for_frame <= OWED_W'(1) && strays_for_frame == '0)
  else
    $error(
        "beat 8 of crossing %0d after %0d lists of its own and %0d of other crossings",
        lrj_frame_seq,
        lists_for_frame,
        strays_for_frame
    );

  a_lrj_list_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lrj_beat_selected && lists_for_frame != '0 |-> lrj_tag == lrj_frame_seq)
  else $error("beat 8 of crossing %0d holds the list of crossing %0d", lrj_frame_seq, lrj_tag);

  a_lrj_beat_position :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lrj_shown |-> trig_valid && !trig_sof && beat_index == BEAT_LRJETS)
  else $error("large-radius list not on beat %0d", BEAT_LRJETS);

  a_header_spare_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   trig_sof |-> trig_data[TRIG_W-1:FRAME_HEADER_USED] == '0)
  else
    $error(
        "beat 0 bits %0d and up are %h", FRAME_HEADER_USED, trig_data[TRIG_W-1:FRAME_HEADER_USED]
    );

  // Beat 9
  a_monitor_spare_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   monitor_beat |-> (trig_data & ~MONITOR_FIELDS) == '0)
  else
    $error(
        "beat %0d bits outside its fields are %h",
        BEAT_MONITOR,
        $sampled(trig_data) & ~MONITOR_FIELDS
    );

  a_monitor_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   monitor_beat && frame_oot_valid[monitor_index]
                   |-> trig_data[FRAME_OOT_FLAGGED_LSB+:OOT_COUNT_W] == monitor_expected.flagged
                   && trig_data[FRAME_OOT_REJECTED_LSB+:OOT_COUNT_W] == monitor_expected.rejected
                   && trig_data[FRAME_OOT_ET_LSB+:OOT_ET_W] == monitor_expected.rejected_et)
  else
    $error(
        "beat %0d of crossing %0d is %h, expected flagged %0d, rejected %0d, rejected ET %0d",
        BEAT_MONITOR,
        $sampled(monitor_seq),
        $sampled(trig_data),
        $sampled(monitor_expected.flagged),
        $sampled(monitor_expected.rejected),
        $sampled(monitor_expected.rejected_et)
    );

  a_absent_sides :
  assert property (@(posedge clk) disable iff (!rst_n)
                   monitor_beat |-> monitor_absent == monitor_absent_expected)
  else
    $error(
        "beat %0d of crossing %0d has absent sides %b, expected %b",
        BEAT_MONITOR,
        $sampled(monitor_seq),
        $sampled(monitor_absent),
        $sampled(monitor_absent_expected)
    );

  a_merge_low_absent_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   counts_valid |-> merge_low_absent_count == absent_model[SIDE_LOW])
  else
    $error(
        "MERGE_LOW_ABSENT is %0d, expected %0d",
        $sampled(merge_low_absent_count),
        $sampled(absent_model[SIDE_LOW])
    );

  a_merge_high_absent_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   counts_valid |-> merge_high_absent_count == absent_model[SIDE_HIGH])
  else
    $error(
        "MERGE_HIGH_ABSENT is %0d, expected %0d",
        $sampled(merge_high_absent_count),
        $sampled(absent_model[SIDE_HIGH])
    );

  // Objects and sums after the wait
  a_wait_objects :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wait_objects_sb.valid == objects_sb_line[FRAME_WAIT-1].valid
                   && (!wait_objects_sb.valid
                       || wait_objects_sb == objects_sb_line[FRAME_WAIT-1]
                       && wait_jets == jets_line[FRAME_WAIT-1]
                       && wait_egs == egs_line[FRAME_WAIT-1]))
  else
    $error(
        "objects of crossing %0d after the wait differ from those of crossing %0d %0d cycles before",
        $sampled(wait_objects_sb.seq),
        $sampled(objects_sb_line[FRAME_WAIT-1].seq),
        FRAME_WAIT
    );

  a_wait_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wait_sums_sb.valid == sums_sb_line[FRAME_WAIT-1].valid
                   && (!wait_sums_sb.valid
                       || wait_sums_sb == sums_sb_line[FRAME_WAIT-1]
                       && wait_sums == sums_line[FRAME_WAIT-1]
                       && wait_oot == oot_line[FRAME_WAIT-1]))
  else
    $error(
        "sums of crossing %0d after the wait differ from those of crossing %0d %0d cycles before",
        $sampled(wait_sums_sb.seq),
        $sampled(sums_sb_line[FRAME_WAIT-1].seq),
        FRAME_WAIT
    );

  a_wait_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wait_objects_sb.valid |-> frame_sums_seq == wait_objects_sb.seq)
  else
    $error(
        "frame of crossing %0d takes the sums of crossing %0d",
        $sampled(wait_objects_sb.seq),
        $sampled(frame_sums_seq)
    );

  a_oot_rejected_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   counts_valid |-> oot_rejected_count == oot_model)
  else
    $error(
        "OOT_REJECTED is %0d, expected %0d", $sampled(oot_rejected_count), $sampled(oot_model)
    );

  for (genvar lane = 0; lane < OUT_LRJETS; lane++) begin : g_lrj_lane
    a_lrj_lane_cut :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lrj_shown && OBJ_COUNT_W'(lane) >= lrj_shown_count
                     |-> trig_data[OBJ_SLOT_W*lane+:OBJ_SLOT_W] == '0)
    else $error("beat 8 lane %0d not zero with a count of %0d", lane, lrj_shown_count);

    a_lrj_lane_item :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lrj_shown && OBJ_COUNT_W'(lane) < lrj_shown_count
                     |-> trig_data[OBJ_SLOT_W*lane+:OBJ_SLOT_W] == OBJ_SLOT_W'(lrj_shown_list[lane]))
    else $error("beat 8 lane %0d is not slot %0d of the crossing's list", lane, lane);
  end

  // Counters step by one, saturate, and clear
  for (genvar index = 0; index < COUNTS; index++) begin : g_counter
    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n)
                     counts_valid |-> counts[index] == last_counts[index]
                     || (counts[index] == last_counts[index] + 1'b1 && last_counts[index] != '1)
                     || (counts[index] == '0 && last_clear))
    else $error("counter %0d stepped from %h to %h", index, last_counts[index], counts[index]);
  end

endmodule

bind ery_readout ery_readout_chk u_readout_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .paddr(paddr),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .trig_valid(trig_valid),
    .trig_sof(trig_sof),
    .trig_data(trig_data),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .busy(busy),
    .occupancy(u_derand.occupancy),
    .accept_taken(u_derand.take),
    .busy_threshold(busy_threshold),
    .lat_we(lat_we),
    .lat_addr(lat_addr),
    .copy_take(copy_take),
    .copying(u_latbuf.copying),
    .copy_addr(u_latbuf.copy_addr),
    .copy_line(u_latbuf.copy_line),
    .line_we(line_we),
    .line_index(line_index),
    .instance_id(instance_id),
    .phase_locked(ctrl.phase_locked),
    .xing_start(ctrl.xing_start),
    .xing_seq(ctrl.xing_seq),
    .l1_latency(l1_latency),
    .l1a_received(l1a_received),
    .l1a_dropped(l1a_dropped),
    .counter_clear(counter_clear),
    .l1a_count(l1a_count),
    .l1a_dropped_count(l1a_dropped_count),
    .event_count(event_count),
    .busy_cycle_count(busy_cycle_count),
    .strobe_err_count(strobe_err_count),
    .bc0_err_count(bc0_err_count),
    .oot_rejected_count(oot_rejected_count),
    .merge_low_absent_count(merge_low_absent_count),
    .merge_high_absent_count(merge_high_absent_count),
    .anomaly_count(anomaly_count),
    .sums_valid(sums.sb.valid),
    .sums_seq(sums.sb.seq),
    .sums_oot(sums.oot),
    .arrive_objects_sb(objects.sb),
    .arrive_jets(objects.jets),
    .arrive_egs(objects.egs),
    .arrive_sums_sb(sums.sb),
    .arrive_sums(sums.sums),
    .arrive_oot(sums.oot),
    .wait_objects_sb(objects_wait.sb),
    .wait_jets(objects_wait.jets),
    .wait_egs(objects_wait.egs),
    .wait_sums_sb(sums_wait.sb),
    .wait_sums(sums_wait.sums),
    .wait_oot(sums_wait.oot),
    .taus_valid(taus.sb.valid),
    .taus_seq(taus.sb.seq),
    .taus_items(taus.item),
    .objects_valid(objects_wait.sb.valid),
    .objects_seq(objects_wait.sb.seq),
    .objects_switch(objects_wait.sb.menu_switch),
    .hold_valid(u_tau_hold.entry_valid),
    .hold_tag(u_tau_hold.entry_tag),
    .written_index(u_tau_hold.write_index),
    .taken_index(u_tau_hold.take_index),
    .taken_list(u_tau_hold.data),
    .tau_count(u_frame.tau_count),
    .lrj_valid(lrjets.sb.valid),
    .lrj_seq(lrjets.sb.seq),
    .lrj_items(lrjets.jets),
    .lrj_absent(lrjets.absent),
    .shadow_lrj_count(shadow.lrj_count),
    .frame_building(u_frame.building),
    .frame_beat_index(u_frame.beat_index),
    .lrj_tag(u_frame.hold_lrj_tag),
    .score_valid(score.sb.valid),
    .score_seq(score.sb.seq),
    .score_result(score.result),
    .score_hold_valid(u_score_hold.entry_valid),
    .score_hold_tag(u_score_hold.entry_tag),
    .score_written_index(u_score_hold.write_index),
    .score_taken_index(u_score_hold.take_index),
    .score_taken(u_score_hold.data),
    .score_found(u_score_hold.found)
);
