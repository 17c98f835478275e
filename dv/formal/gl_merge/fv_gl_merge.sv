// Global merge proof harness

module fv_gl_merge #(
    parameter int N = 3,
    parameter int S = 3,
    parameter int K = 4,
    parameter int LANES = 1,
    parameter int ET_W = 3,
    parameter int DEPTH = 4,
    parameter int GAP = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              start,
    input logic                              pick,
    input logic [N-1:0][LANES-1:0]           present,
    input logic [N-1:0][LANES-1:0][ET_W-1:0] et,
    input logic [N-1:0][LANES-1:0]           extra
);

  localparam int GROUPS = S / LANES;
  localparam int GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;
  localparam int INPUT_W = $clog2(N);
  localparam int SLOT_W = $clog2(S);
  localparam int ITEM_W = INPUT_W + SLOT_W + ET_W + 1;
  localparam int COUNT_W = $clog2(K + 1);
  localparam int GAP_W = $clog2(GAP + 2);
  localparam int WAIT_W = $clog2(DEPTH + 1);
  localparam int TOTAL_W = $clog2(N * S + 1);

  // Item: input, slot, ET and one free bit, so every object is unique and shows its order
  typedef struct packed {
    logic [INPUT_W-1:0] source;
    logic [SLOT_W-1:0]  slot;
    logic [ET_W-1:0]    et;
    logic               extra;
  } item_t;

  // Stream state
  logic busy_q;
  logic [GROUP_W-1:0] group_q;
  logic [GAP_W-1:0] gap_q;
  logic beat;
  logic [GROUP_W-1:0] group;
  logic last;
  logic [N-1:0] tail_present_q;
  logic [N-1:0][ET_W-1:0] tail_et_q;
  item_t [N-1:0][LANES-1:0] lane_item;

  // Reference state
  logic armed_q = 1'b0;
  logic [DEPTH:1] due_q;
  logic tracking_q;
  logic closed_q;
  logic [WAIT_W-1:0] wait_q;
  logic [N-1:0][S-1:0] seen_present_q;
  item_t [N-1:0][S-1:0] seen_item_q;
  logic behind_q;
  logic check;

  logic out_valid;
  logic [COUNT_W-1:0] out_count;
  item_t [K-1:0] out_item;

  // Reference results
  logic [TOTAL_W-1:0] total;
  logic [N-1:0][S-1:0][TOTAL_W-1:0] reference_rank;
  logic count_ok;
  logic ordered;
  logic tail_zero;
  logic kept_once;
  logic known;
  logic tie_listed;

  // Order of two valid objects: higher ET, then lower input, then lower slot
  function automatic logic goes_first(item_t a, item_t b);
    if (a.et != b.et) begin
      return a.et > b.et;
    end
    if (a.source != b.source) begin
      return a.source < b.source;
    end
    return a.slot < b.slot;
  endfunction

  // Start in reset
  always_comb begin
    if (!armed_q) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
    end
  end

  // Send groups 0 to GROUPS-1 on consecutive cycles, then at least GAP idle cycles
  assign beat  = busy_q || (start && gap_q >= GAP_W'(GAP));
  assign group = busy_q ? group_q : '0;
  assign last  = group == GROUP_W'(GROUPS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      group_q <= '0;
      gap_q   <= GAP_W'(GAP);
    end else if (beat) begin
      busy_q  <= !last;
      group_q <= group + 1'b1;
      gap_q   <= '0;
    end else if (gap_q < GAP_W'(GAP)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // Keep every input list in order. Empty slots carry any ET.
  always_ff @(posedge clk) begin
    if (beat) begin
      for (int i = 0; i < N; i++) begin
        tail_present_q[i] <= present[i][LANES-1];
        tail_et_q[i] <= et[i][LANES-1];
      end
    end
  end

  always_comb begin
    if (armed_q && rst_n && beat) begin
      for (int i = 0; i < N; i++) begin
        for (int l = 0; l < LANES; l++) begin
          if (l > 0) begin
            assume (!present[i][l] || present[i][(l+LANES-1)%LANES]);
            assume (!present[i][l] || et[i][l] <= et[i][(l+LANES-1)%LANES]);
          end else if (group != '0) begin
            assume (!present[i][l] || tail_present_q[i]);
            assume (!present[i][l] || et[i][l] <= tail_et_q[i]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int l = 0; l < LANES; l++) begin
        lane_item[i][l] = '{
            source: INPUT_W'(i),
            slot: SLOT_W'(group * LANES + l),
            et: et[i][l],
            extra: extra[i][l]
        };
      end
    end
  end

  ery_gl_rank #(
      .N(N),
      .S(S),
      .K(K),
      .LANES(LANES),
      .ET_W(ET_W),
      .ITEM_W(ITEM_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat),
      .in_group(group),
      .in_present(present),
      .in_et(et),
      .in_item(lane_item),
      .out_valid(out_valid),
      .out_count(out_count),
      .out_item(out_item)
  );

  // Expect a list DEPTH cycles after the last group of every crossing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      due_q <= {due_q[DEPTH-1:1], beat && last};
    end
  end

  // Record one crossing chosen by the solver
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      closed_q   <= 1'b0;
      wait_q     <= '0;
    end else if (!tracking_q) begin
      if (beat && group == '0 && pick) begin
        tracking_q <= 1'b1;
        closed_q   <= last;
        wait_q     <= WAIT_W'(1);
        behind_q   <= |due_q;
      end
    end else if (!closed_q) begin
      closed_q <= beat && last;
    end else if (wait_q == WAIT_W'(DEPTH)) begin
      tracking_q <= 1'b0;
    end else begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat && (tracking_q ? !closed_q : group == '0 && pick)) begin
      for (int i = 0; i < N; i++) begin
        for (int l = 0; l < LANES; l++) begin
          seen_present_q[i][group*LANES+l] <= present[i][l];
          seen_item_q[i][group*LANES+l]    <= lane_item[i][l];
        end
      end
    end
  end

  assign check = tracking_q && closed_q && wait_q == WAIT_W'(DEPTH);

  // Rank every recorded object against all others
  always_comb begin
    total = '0;
    for (int i = 0; i < N; i++) begin
      for (int s = 0; s < S; s++) begin
        total += TOTAL_W'(seen_present_q[i][s]);
        reference_rank[i][s] = '0;
        for (int j = 0; j < N; j++) begin
          for (int t = 0; t < S; t++) begin
            if (seen_present_q[j][t]
                && (seen_item_q[j][t].et > seen_item_q[i][s].et
                    || (seen_item_q[j][t].et == seen_item_q[i][s].et
                        && (j < i || (j == i && t < s))))) begin
              reference_rank[i][s] += 1'b1;
            end
          end
        end
      end
    end
  end

  // Judge the list against the recorded crossing
  always_comb begin
    count_ok = out_count == (total < TOTAL_W'(K) ? COUNT_W'(total) : COUNT_W'(K));
    ordered = 1'b1;
    tail_zero = 1'b1;
    kept_once = 1'b1;
    known = 1'b1;
    tie_listed = 1'b0;
    for (int k = 0; k < K; k++) begin
      if (k + 1 < K && COUNT_W'(k + 1) < out_count) begin
        automatic item_t high = out_item[k];
        automatic item_t low = out_item[(k+1)%K];
        if (!goes_first(high, low)) begin
          ordered = 1'b0;
        end
        if (high.et == low.et && high.source != low.source) begin
          tie_listed = 1'b1;
        end
      end
      if (COUNT_W'(k) >= out_count && out_item[k] != '0) begin
        tail_zero = 1'b0;
      end
      if (COUNT_W'(k) < out_count) begin
        automatic logic found = 1'b0;
        for (int i = 0; i < N; i++) begin
          for (int s = 0; s < S; s++) begin
            if (seen_present_q[i][s] && seen_item_q[i][s] == out_item[k]) begin
              found = 1'b1;
            end
          end
        end
        if (!found) begin
          known = 1'b0;
        end
      end
    end
    for (int i = 0; i < N; i++) begin
      for (int s = 0; s < S; s++) begin
        if (seen_present_q[i][s] && reference_rank[i][s] < TOTAL_W'(K)) begin
          automatic int copies = 0;
          for (int k = 0; k < K; k++) begin
            if (COUNT_W'(k) < out_count && out_item[k] == seen_item_q[i][s]) begin
              copies++;
            end
          end
          if (copies != 1) begin
            kept_once = 1'b0;
          end
        end
      end
    end
  end

  // Check the timing of every list and the content of the recorded one
  always_comb begin
    if (armed_q && rst_n) begin
      assert (out_valid == due_q[DEPTH]);
      assert (!check || out_valid);
      assert (!check || count_ok);
      assert (!check || ordered);
      assert (!check || tail_zero);
      assert (!check || kept_once);
      assert (!check || known);
    end
  end

  // Show full, short and empty lists, a tie across inputs, an ET of 0 beside empty slots, and
  // a crossing that starts while the list of the one before is still in the pipeline
  always_comb begin
    if (armed_q && rst_n) begin
      cover (check && &seen_present_q);
      cover (check && behind_q && out_count == COUNT_W'(K));
      cover (check && out_count == COUNT_W'(K));
      cover (check && out_count != '0 && out_count < COUNT_W'(K));
      cover (check && out_count == '0);
      cover (check && tie_listed);
      cover (check && out_count != '0 && out_count < COUNT_W'(K)
             && out_item[out_count-1'b1].et == '0);
    end
  end

endmodule
