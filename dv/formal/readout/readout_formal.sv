// Readout path loss-free proof harness

module readout_formal
  import ery_pkg::*;
#(
    localparam int FREE_W = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    l1a,
    input logic                    lock_go,
    input logic                    frames_go,
    input logic [L1_LATENCY_W-1:0] l1_latency,
    input logic [             1:0] busy_threshold,
    input logic                    m_axis_tready,
    input logic [      FREE_W-1:0] free_data,
    input logic [       SEQ_W-1:0] pick_xing,
    input logic                    pick_line,
    input logic                    pick_quarter
);

  localparam int EVENTS = 2;
  localparam int LINES = 2;
  localparam int XINGS = 8;
  localparam int LATENCY_MIN = 1;
  localparam int LATENCY_MAX = 5;
  localparam int LINE_W = 2 * AXIS_W;
  localparam int QUARTERS = LINE_W / AXIS_W;
  localparam int WORDS = 1 + LINES * QUARTERS;
  localparam int TAG_W = 4;
  localparam int SLOT_W = $clog2(XINGS);
  localparam int ADDR_W = $clog2(XINGS * LINES);
  localparam int STALL_LIMIT = 12;
  localparam logic [INSTANCE_W-1:0] INSTANCE = 3'd5;

  logic [COUNTER_W-1:0] l1a_count;
  logic phase_locked;
  logic xing_start;
  logic [SEQ_W-1:0] xing_seq;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [LINE_W-1:0] wr_data;
  logic wr_last;
  logic [SLOT_W-1:0] wr_slot;
  logic copy_valid;
  logic copy_event;
  logic [ADDR_W-1:0] copy_base;
  logic [SLOT_W-1:0] copy_slot;
  logic copy_take;
  logic line_we;
  logic line_event;
  logic line_index;
  logic [LINE_W-1:0] line_data;
  logic busy;
  logic l1a_received;
  logic l1a_dropped;
  logic event_sent;
  logic busy_cycle;
  logic m_axis_tvalid;
  logic [AXIS_W-1:0] m_axis_tdata;
  logic m_axis_tlast;

  ery_ro_latbuf #(
      .XINGS (XINGS),
      .LINES (LINES),
      .LINE_W(LINE_W),
      .EVENTS(EVENTS)
  ) u_latbuf (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_last(wr_last),
      .wr_slot(wr_slot),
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

  ery_ro_derand #(
      .EVENTS(EVENTS),
      .LINES (LINES),
      .XINGS (XINGS),
      .LINE_W(LINE_W)
  ) u_derand (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(INSTANCE),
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

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb begin
    if (first) assume (!rst_n);
  end

`ifdef STEADY
  // Lock and write frames at once, one latency, no later reset and a sink that is always ready
  always_comb begin
    if (!first) assume (rst_n);
    assume (lock_go && frames_go && l1_latency == L1_LATENCY_W'(LATENCY_MIN));
    assume (m_axis_tready);
  end
`endif

  // Hold the latency and the picked word for the whole run
  logic [L1_LATENCY_W-1:0] last_latency;
  logic [SEQ_W-1:0] last_pick_xing;
  logic last_pick_line;
  logic last_pick_quarter;
  always_ff @(posedge clk) begin
    last_latency      <= l1_latency;
    last_pick_xing    <= pick_xing;
    last_pick_line    <= pick_line;
    last_pick_quarter <= pick_quarter;
  end
  always_comb begin
    assume (l1_latency >= L1_LATENCY_W'(LATENCY_MIN) && l1_latency <= L1_LATENCY_W'(LATENCY_MAX));
    if (!first) begin
      assume (l1_latency == last_latency);
      assume (pick_xing == last_pick_xing);
      assume (pick_line == last_pick_line);
      assume (pick_quarter == last_pick_quarter);
    end
  end

  // Keep the crossings as the link timer does, its outputs one cycle late
  logic [1:0] phase;
  logic [SEQ_W-1:0] seq;
  logic start;
  logic [SEQ_W-1:0] current_seq;

  assign start = phase_locked ? phase == '0 : lock_go;
  assign current_seq = start ? (phase_locked ? seq + 1'b1 : '0) : seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase        <= '0;
      seq          <= '0;
      phase_locked <= 1'b0;
      xing_start   <= 1'b0;
      xing_seq     <= '0;
    end else begin
      if (phase_locked || lock_go) begin
        phase        <= phase + 1'b1;
        phase_locked <= 1'b1;
      end
      seq        <= current_seq;
      xing_start <= start;
      xing_seq   <= current_seq;
    end
  end

  // Write each crossing's frame once frames have begun, a line in every odd cycle
  logic framing;
  logic framing_now;
  logic [2:0] frame_age;

  assign framing_now = framing || (start && frames_go);
  assign wr_en = framing_now && phase[0];
  assign wr_slot = current_seq[SLOT_W-1:0];
  assign wr_addr = ADDR_W'(wr_slot) * ADDR_W'(LINES) + ADDR_W'(phase[1]);
  assign wr_last = phase[1];

  // Mark the words of the picked crossing, so that any word in the wrong event shows
  function automatic logic [TAG_W-1:0] tag(input logic picked, input logic line, input logic quarter);
    return {1'b1, picked, line, quarter};
  endfunction

  always_comb begin
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      wr_data[AXIS_W*quarter+:AXIS_W] = {
        {(AXIS_W - TAG_W - FREE_W) {1'b0}}, free_data, tag(current_seq == pick_xing, phase[1], quarter[0])
      };
    end
  end

  // Count the crossings since the first frame, up to one past the longest latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framing   <= 1'b0;
      frame_age <= '0;
    end else if (start && framing_now) begin
      framing   <= 1'b1;
      frame_age <= !framing ? '0 : frame_age == 3'(LATENCY_MAX + 1) ? frame_age : frame_age + 1'b1;
    end
  end

  // Remember the picked word's free bits
  logic [FREE_W-1:0] picked_data;
  logic picked_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      picked_valid <= 1'b0;
    end else if (wr_en && current_seq == pick_xing && phase[1] == pick_line) begin
      picked_data  <= free_data;
      picked_valid <= 1'b1;
    end
  end

  // Count accepts as the L1A counter does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1a_count <= '0;
    end else if (l1a_received) begin
      l1a_count <= l1a_count + 1'b1;
    end
  end

  // Work out each accept from the crossing of its cycle
  logic [SEQ_W-1:0] accept_xing;
  logic accept_framing;
  logic [2:0] accept_age;
  logic seen;
  logic [SEQ_W-1:0] seen_xing;
  logic [7:0] taken;
  logic [7:0] sent;
  logic full;
  logic expect_drop;
  logic take;
  logic drop_pending;

  assign full = taken - sent == 8'(EVENTS);
  assign expect_drop = l1a_received && (full || seen && seen_xing == accept_xing);
  assign take = l1a_received && !l1a_dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_xing  <= '0;
      accept_framing <= 1'b0;
      accept_age   <= '0;
      seen         <= 1'b0;
      seen_xing    <= '0;
      drop_pending <= 1'b0;
    end else begin
      accept_xing    <= current_seq;
      accept_framing <= framing_now;
      accept_age     <= start && framing ? frame_age + 1'b1 : start ? '0 : frame_age;
      if (l1a_received) begin
        seen      <= 1'b1;
        seen_xing <= accept_xing;
      end
      if (l1a_dropped) begin
        drop_pending <= 1'b1;
      end else if (take) begin
        drop_pending <= 1'b0;
      end
    end
  end

  // Queue what each taken event must carry
  logic [SEQ_W-1:0] target;
  logic target_written;
  logic [SEQ_W-1:0] event_xing[EVENTS];
  logic event_written[EVENTS];
  logic [COUNTER_W-1:0] event_number[EVENTS];
  logic event_dropped[EVENTS];

  assign target = accept_xing - SEQ_W'(l1_latency);
  assign target_written = accept_framing && accept_age >= 3'(l1_latency);

  always_ff @(posedge clk) begin
    if (take) begin
      event_xing[taken[0]]    <= target;
      event_written[taken[0]] <= target_written;
      event_number[taken[0]]  <= l1a_count;
      event_dropped[taken[0]] <= drop_pending;
    end
  end

  // Follow the copies and the stream
  logic [7:0] copied;
  logic [3:0] word;
  logic line_of_word;
  logic quarter_of_word;
  logic [SEQ_W-1:0] out_xing;
  logic out_written;
  logic [3:0] stall;

  assign line_of_word = word > 4'(QUARTERS);
  assign quarter_of_word = !word[0];
  assign out_xing = event_xing[sent[0]];
  assign out_written = event_written[sent[0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken  <= '0;
      sent   <= '0;
      copied <= '0;
      word   <= '0;
      stall  <= '0;
    end else begin
      if (take) begin
        taken <= taken + 1'b1;
      end
      if (line_we && line_index) begin
        copied <= copied + 1'b1;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        if (m_axis_tlast) begin
          word <= '0;
          sent <= sent + 1'b1;
        end else begin
          word <= word + 1'b1;
        end
      end
      if (taken != sent && !m_axis_tvalid) begin
        stall <= stall + 1'b1;
      end else begin
        stall <= '0;
      end
    end
  end

  // Accept rule, bounds and no stall
  logic checking = 1'b0;
  always_ff @(posedge clk) checking <= rst_n;

  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
`ifdef ACCEPT_RULE
      assert (l1a_dropped == expect_drop);
`else
      assert (!(l1a_received && full) || l1a_dropped);
`endif
      assert (u_derand.occupancy <= EVENTS);
      assert (taken - sent <= EVENTS);
      assert (copied - sent <= taken - sent);
      assert (stall < STALL_LIMIT);
      if (wr_en && u_latbuf.copying) begin
        assert (wr_slot != u_latbuf.copy_addr[ADDR_W-1:1]);
      end
    end
  end

  // Every taken event leaves once, in order, with its own frame
  always_ff @(posedge clk) begin
    if (checking && rst_n && m_axis_tvalid && m_axis_tready) begin
      assert (sent != taken);
      assert (m_axis_tlast == (word == 4'(WORDS - 1)));
      if (word == 0) begin
        assert (m_axis_tdata[63:48] == '0);
        assert (m_axis_tdata[47] == event_dropped[sent[0]]);
        assert (m_axis_tdata[46:44] == INSTANCE);
        if (out_written) begin
          assert (m_axis_tdata[32+:TAG_W] == tag(out_xing == pick_xing, 1'b0, 1'b0));
          assert (m_axis_tdata[43:32+TAG_W+FREE_W] == '0);
        end else begin
          assert (m_axis_tdata[43:32] == '0);
        end
        assert (m_axis_tdata[31:0] == event_number[sent[0]]);
      end else if (!out_written) begin
        assert (m_axis_tdata == '0);
      end else begin
        assert (m_axis_tdata[TAG_W-1:0] == tag(out_xing == pick_xing, line_of_word, quarter_of_word));
        assert (m_axis_tdata[AXIS_W-1:TAG_W+FREE_W] == '0);
        if (out_xing == pick_xing && line_of_word == pick_line && quarter_of_word == pick_quarter) begin
          assert (picked_valid);
          assert (m_axis_tdata[TAG_W+:FREE_W] == picked_data);
        end
      end
    end
  end

  // Count the pairs of written events from consecutive crossings that have left
  logic pair;
  logic [1:0] pairs;

  assign pair = event_sent && sent[0] && event_written[0] && event_written[1]
                && event_xing[1] == event_xing[0] + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pairs <= '0;
    end else if (pair && pairs != '1) begin
      pairs <= pairs + 1'b1;
    end
  end

  // Several whole events, written and not, do leave
  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      cover (event_sent && event_written[sent[0]]);
`ifdef STEADY
      cover (pair);
      cover (pair && pairs == 2'd1);
`endif
      cover (event_sent && sent == 8'd1 && !event_written[0]);
      cover (l1a_dropped && sent == 8'd1);
    end
  end

endmodule
