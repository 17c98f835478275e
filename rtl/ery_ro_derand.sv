// Level-1 accept, derandomizer and readout stream

module ery_ro_derand
  import ery_pkg::*;
#(
    parameter int EVENTS = DERAND_EVENTS,
    parameter int LINES = FRAME_BEATS / 2,
    parameter int XINGS = LATBUF_XINGS,
    parameter int LINE_W = 2 * TRIG_W,
    localparam int EVENT_W = $clog2(EVENTS),
    localparam int PTR_W = EVENT_W + 1,
    localparam int OCC_W = $clog2(EVENTS + 1),
    localparam int LINE_INDEX_W = $clog2(LINES),
    localparam int LAT_SLOT_W = $clog2(XINGS),
    localparam int LAT_ADDR_W = $clog2(XINGS * LINES)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [INSTANCE_W-1:0] instance_id,

    // Accepts against the local crossings
    input logic                    l1a,
    input logic                    phase_locked,
    input logic                    xing_start,
    input logic [       SEQ_W-1:0] xing_seq,
    input logic [L1_LATENCY_W-1:0] l1_latency,
    input logic [       OCC_W-1:0] busy_threshold,
    input logic [   COUNTER_W-1:0] l1a_count,

    // Copy requests to the latency buffer
    output logic                  copy_valid,
    output logic [   EVENT_W-1:0] copy_event,
    output logic [LAT_ADDR_W-1:0] copy_base,
    output logic [LAT_SLOT_W-1:0] copy_slot,
    input  logic                  copy_take,

    // Lines from the latency buffer
    input logic                    line_we,
    input logic [     EVENT_W-1:0] line_event,
    input logic [LINE_INDEX_W-1:0] line_index,
    input logic [      LINE_W-1:0] line_data,

    // Status and counter events
    output logic busy,
    output logic l1a_received,
    output logic l1a_dropped,
    output logic event_sent,
    output logic busy_cycle,

    // Readout stream
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [AXIS_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast
);

  localparam int WORDS_PER_LINE = LINE_W / AXIS_W;
  localparam int SUB_W = $clog2(WORDS_PER_LINE);
  localparam int WORDS = 1 + LINES * WORDS_PER_LINE;
  localparam int WORD_COUNT_W = $clog2(WORDS);
  localparam int HELD_LINES = 2;
  localparam int HELD_W = $clog2(HELD_LINES + 1);
  localparam int RAM_ADDR_W = EVENT_W + LINE_INDEX_W;
  localparam int EVENT_HDR_NUMBER_LSB = 0;
  localparam int EVENT_HDR_BCID_LSB = 32;
  localparam int EVENT_HDR_INSTANCE_LSB = 44;
  localparam int EVENT_HDR_DROPPED = 47;
  localparam logic [LINE_INDEX_W-1:0] LAST_LINE = LINE_INDEX_W'(LINES - 1);
  localparam logic [SUB_W-1:0] LAST_SUB = SUB_W'(WORDS_PER_LINE - 1);
  localparam logic [WORD_COUNT_W-1:0] LAST_WORD = WORD_COUNT_W'(WORDS - 1);

  // Accept stage
  logic l1a_q;
  logic taken;
  logic second;
  logic full;
  logic take;
  logic drop_pending;

  // Event table
  logic alloc;
  logic [LAT_SLOT_W-1:0] alloc_slot;
  logic [COUNTER_W-1:0] alloc_number;
  logic alloc_dropped;
  logic [COUNTER_W-1:0] event_number[EVENTS];
  logic event_dropped[EVENTS];
  logic [LAT_SLOT_W-1:0] event_slot[EVENTS];
  logic [LAT_ADDR_W-1:0] event_base[EVENTS];

  // Event pointers, oldest last
  logic [PTR_W-1:0] queue_ptr;
  logic [PTR_W-1:0] copy_ptr;
  logic [PTR_W-1:0] copied_ptr;
  logic [PTR_W-1:0] fetch_ptr;
  logic [EVENT_W-1:0] out_event;
  logic [OCC_W-1:0] occupancy;
  logic [OCC_W-1:0] occupancy_next;
  logic [OCC_W-1:0] occupancy_taken;
  logic settled;

  // Line fetch and serializer
  logic fetch;
  logic [LINE_INDEX_W-1:0] fetch_line;
  logic read_pending;
  logic [LINE_W-1:0] ram_rdata;
  logic [LINE_W-1:0] held_line[HELD_LINES];
  logic held_wr;
  logic held_rd;
  logic [HELD_W-1:0] held_count;
  logic [LINE_W-1:0] head;
  logic load;
  logic emit;
  logic pop;
  logic [WORD_COUNT_W-1:0] word_count;
  logic [SUB_W-1:0] sub;
  logic [AXIS_W-1:0] header;

  // Register the accept, so it meets the crossing start and sequence of its own cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1a_q <= 1'b0;
    end else begin
      l1a_q <= l1a;
    end
  end

  assign l1a_received = l1a_q && phase_locked;
  assign second = taken && !xing_start;
  assign full = occupancy == OCC_W'(EVENTS);
  assign take = l1a_received && !second && !full;
  assign l1a_dropped = l1a_received && !take;

  // Mark the crossing once an accept fell in it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= 1'b0;
    end else if (xing_start) begin
      taken <= l1a_received;
    end else if (l1a_received) begin
      taken <= 1'b1;
    end
  end

  // Flag the next event after a drop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_pending <= 1'b0;
    end else if (l1a_dropped) begin
      drop_pending <= 1'b1;
    end else if (take) begin
      drop_pending <= 1'b0;
    end
  end

  // Name the accepted crossing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc         <= 1'b0;
      alloc_slot    <= '0;
      alloc_number  <= '0;
      alloc_dropped <= 1'b0;
    end else begin
      alloc         <= take;
      alloc_slot    <= LAT_SLOT_W'(xing_seq - SEQ_W'(l1_latency));
      alloc_number  <= l1a_count;
      alloc_dropped <= drop_pending;
    end
  end

  // Queue the event for the copy engine
  always_ff @(posedge clk) begin
    if (alloc) begin
      event_number[queue_ptr[EVENT_W-1:0]]  <= alloc_number;
      event_dropped[queue_ptr[EVENT_W-1:0]] <= alloc_dropped;
      event_slot[queue_ptr[EVENT_W-1:0]]    <= alloc_slot;
      event_base[queue_ptr[EVENT_W-1:0]]    <= LAT_ADDR_W'(alloc_slot) * LAT_ADDR_W'(LINES);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_ptr  <= '0;
      copy_ptr   <= '0;
      copied_ptr <= '0;
    end else begin
      if (alloc) begin
        queue_ptr <= queue_ptr + 1'b1;
      end
      if (copy_take) begin
        copy_ptr <= copy_ptr + 1'b1;
      end
      if (line_we && line_index == LAST_LINE) begin
        copied_ptr <= copied_ptr + 1'b1;
      end
    end
  end

  assign copy_valid = copy_ptr != queue_ptr;
  assign copy_event = copy_ptr[EVENT_W-1:0];
  assign copy_base = event_base[copy_ptr[EVENT_W-1:0]];
  assign copy_slot = event_slot[copy_ptr[EVENT_W-1:0]];

  // Count the events held, from accept to last word
  assign occupancy_next = occupancy + OCC_W'(take) - OCC_W'(event_sent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
      settled   <= 1'b0;
    end else begin
      occupancy <= occupancy_next;
      settled   <= 1'b1;
    end
  end

  // Flag busy in the cycle after the accept, so the accept taken now counts at once. The
  // taken accept comes from registers only, so busy has no path from an input.
  assign occupancy_taken = occupancy + OCC_W'(take);
  assign busy = !settled || (OCC_W'(EVENTS) - occupancy_taken < busy_threshold);

  // Count busy cycles from the first cycle that follows reset
  assign busy_cycle = busy && settled;

  ery_ram_1r1w #(
      .DEPTH(EVENTS * (2 ** LINE_INDEX_W)),
      .WIDTH(LINE_W)
  ) u_ram (
      .clk(clk),
      .we(line_we),
      .waddr(RAM_ADDR_W'({line_event, line_index})),
      .wdata(line_data),
      .re(fetch),
      .raddr(RAM_ADDR_W'({fetch_ptr[EVENT_W-1:0], fetch_line})),
      .rdata(ram_rdata)
  );

  // Fetch the lines of copied events while there is room
  assign fetch = fetch_ptr != copied_ptr && held_count + HELD_W'(read_pending) < HELD_W'(HELD_LINES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_ptr    <= '0;
      fetch_line   <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= fetch;
      if (fetch) begin
        if (fetch_line == LAST_LINE) begin
          fetch_line <= '0;
          fetch_ptr  <= fetch_ptr + 1'b1;
        end else begin
          fetch_line <= fetch_line + 1'b1;
        end
      end
    end
  end

  // Hold two lines for the serializer
  assign head = held_line[held_rd];
  assign load = !m_axis_tvalid || m_axis_tready;
  assign emit = load && held_count != '0;
  assign pop  = emit && word_count != '0 && sub == LAST_SUB;

  always_ff @(posedge clk) begin
    if (read_pending) begin
      held_line[held_wr] <= ram_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_wr    <= 1'b0;
      held_rd    <= 1'b0;
      held_count <= '0;
    end else begin
      if (read_pending) begin
        held_wr <= !held_wr;
      end
      if (pop) begin
        held_rd <= !held_rd;
      end
      held_count <= held_count + HELD_W'(read_pending) - HELD_W'(pop);
    end
  end

  // Build the header from the event and its frame header
  always_comb begin
    header = '0;
    header[EVENT_HDR_NUMBER_LSB+:COUNTER_W] = event_number[out_event];
    header[EVENT_HDR_BCID_LSB+:BCID_W] = head[BCID_W-1:0];
    header[EVENT_HDR_INSTANCE_LSB+:INSTANCE_W] = instance_id;
    header[EVENT_HDR_DROPPED] = event_dropped[out_event];
  end

  // Drive the stream, words held until taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= '0;
      m_axis_tlast  <= 1'b0;
      word_count    <= '0;
      sub           <= '0;
      out_event     <= '0;
    end else if (load) begin
      m_axis_tvalid <= emit;
      m_axis_tdata  <= '0;
      m_axis_tlast  <= 1'b0;
      if (emit) begin
        if (word_count == '0) begin
          m_axis_tdata <= header;
          word_count   <= WORD_COUNT_W'(1);
        end else begin
          m_axis_tdata <= head[AXIS_W*sub+:AXIS_W];
          sub          <= sub + 1'b1;
          if (word_count == LAST_WORD) begin
            m_axis_tlast <= 1'b1;
            word_count   <= '0;
            out_event    <= out_event + 1'b1;
          end else begin
            word_count <= word_count + 1'b1;
          end
        end
      end
    end
  end

  assign event_sent = m_axis_tvalid && m_axis_tready && m_axis_tlast;

endmodule
