// Global list merge

module ery_gl_rank #(
    parameter int N = 6,
    parameter int S = 12,
    parameter int K = 12,
    parameter int LANES = 4,
    parameter int ET_W = 21,
    parameter int ITEM_W = 34,
    localparam int GROUPS = S / LANES,
    localparam int GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1,
    localparam int COUNT_W = $clog2(K + 1)
) (
    input logic clk,
    input logic rst_n,

    // One group of LANES slots of every input list per cycle
    input logic                                      in_valid,
    input logic [GROUP_W-1:0]                        in_group,
    input logic [      N-1:0][LANES-1:0]             in_present,
    input logic [      N-1:0][LANES-1:0][  ET_W-1:0] in_et,
    input logic [      N-1:0][LANES-1:0][ITEM_W-1:0] in_item,

    // Merged list, held until the next one
    output logic                           out_valid,
    output logic [COUNT_W-1:0]             out_count,
    output logic [      K-1:0][ITEM_W-1:0] out_item
);

  localparam int LEVELS = $clog2(N);
  localparam int LATENCY = LEVELS + 2;
  localparam int RANK_W = $clog2(N * K + 1);

  if (GROUPS * LANES != S || S > K || N < 2) begin : g_bad_size
    $error("S must be a multiple of LANES and at most K, with at least two inputs");
  end

  function automatic int terms(int level);
    int count = N;
    for (int l = 0; l < level; l++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  // Input i is ahead of input j > i on a tie of ET
  function automatic logic ahead(logic low_present, logic [ET_W-1:0] low_et, logic high_present,
                                 logic [ET_W-1:0] high_et);
    return low_present && (!high_present || low_et >= high_et);
  endfunction

  // Slots of the crossing. Keys of slots that no later group is compared with are left for
  // synthesis to remove.
  logic [N-1:0][S-1:0] present_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [N-1:0][S-1:0][ET_W-1:0] et_q;
  // ahead_q[i][j][s][t], i < j: slot s of input i beats slot t of input j. Only pairs with
  // s + t < K are compared. The pair with s + t = K - 1 decides which of the two takes slot
  // K - 1, so it must stay.
  logic [N-1:0][N-1:0][S-1:0][S-1:0] ahead_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [N-1:0][S-1:0][ITEM_W-1:0] item_q;

  // Level l holds terms(l) sums, and the rest stay zero
  // verilator lint_off UNUSEDSIGNAL
  logic [LEVELS:1][N-1:0][S-1:0][N-1:0][RANK_W-1:0] sum_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [LATENCY-1:0] stage_q;
  logic [N-1:0][S-1:0][RANK_W-1:0] rank;

  // Count the leading slots of input j that beat slot s of input i. Since every list is in
  // order these slots form a prefix, and the count is where that prefix ends. A count that
  // reaches K - s already puts slot s out of the list, so later slots are not compared.
  function automatic logic [RANK_W-1:0] tally(int i, int s, int j);
    automatic int width = S < K - s ? S : K - s;
    automatic logic [S:0] beaten = '0;
    automatic logic [RANK_W-1:0] count = '0;
    if (j == i) begin
      return RANK_W'(s);
    end
    for (int t = 0; t < S; t++) begin
      if (t < width) begin
        beaten[t] = i < j ? !ahead_q[i][j][s][t] : ahead_q[j][i][t][s];
      end
    end
    for (int t = 0; t < S; t++) begin
      if (beaten[t] && !beaten[t+1]) begin
        count |= RANK_W'(t + 1);
      end
    end
    return count;
  endfunction

  // Term m of the sums at a level, the counts being level 0
  function automatic logic [RANK_W-1:0] term(int level, int i, int s, int m);
    if (level == 0) begin
      return tally(i, s, m);
    end
    return sum_q[level][i][s][m];
  endfunction

  // Store each group as it arrives
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int i = 0; i < N; i++) begin
        for (int s = 0; s < S; s++) begin
          if (in_group == GROUP_W'(s / LANES)) begin
            present_q[i][s] <= in_present[i][s%LANES];
            et_q[i][s]      <= in_et[i][s%LANES];
            item_q[i][s]    <= in_item[i][s%LANES];
          end
        end
      end
    end
  end

  // Compare each pair once, in the cycle its later slot arrives
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int i = 0; i < N; i++) begin
        for (int j = i + 1; j < N; j++) begin
          for (int s = 0; s < S; s++) begin
            for (int t = 0; t < S; t++) begin
              if (s + t < K) begin
                automatic int last = (s > t ? s : t) / LANES;
                automatic logic low_present;
                automatic logic high_present;
                automatic logic [ET_W-1:0] low_et;
                automatic logic [ET_W-1:0] high_et;
                if (s / LANES == last) begin
                  low_present = in_present[i][s%LANES];
                  low_et = in_et[i][s%LANES];
                end else begin
                  low_present = present_q[i][s];
                  low_et = et_q[i][s];
                end
                if (t / LANES == last) begin
                  high_present = in_present[j][t%LANES];
                  high_et = in_et[j][t%LANES];
                end else begin
                  high_present = present_q[j][t];
                  high_et = et_q[j][t];
                end
                if (in_group == GROUP_W'(last)) begin
                  ahead_q[i][j][s][t] <= ahead(low_present, low_et, high_present, high_et);
                end
              end
            end
          end
        end
      end
    end
  end

  // Add the counts, one level per cycle, the first with the counts' decode
  always_ff @(posedge clk) begin
    for (int l = 1; l <= LEVELS; l++) begin
      for (int i = 0; i < N; i++) begin
        for (int s = 0; s < S; s++) begin
          for (int m = 0; m < N; m++) begin
            if (m < terms(l) && 2 * m + 1 < terms(l - 1)) begin
              sum_q[l][i][s][m] <= term(l - 1, i, s, 2 * m) + term(l - 1, i, s, 2 * m + 1);
            end else if (m < terms(l)) begin
              sum_q[l][i][s][m] <= term(l - 1, i, s, 2 * m);
            end else begin
              sum_q[l][i][s][m] <= '0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int s = 0; s < S; s++) begin
        rank[i][s] = sum_q[LEVELS][i][s][0];
      end
    end
  end

  // Track the crossing through the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[LATENCY-2:0], in_valid && in_group == GROUP_W'(GROUPS - 1)};
    end
  end

  assign out_valid = stage_q[LATENCY-1];

  // Place every object of rank below K at its rank
  always_ff @(posedge clk) begin
    if (stage_q[LATENCY-2]) begin
      automatic logic [K-1:0] occupied = '0;
      automatic logic [COUNT_W-1:0] count = '0;
      for (int k = 0; k < K; k++) begin
        automatic logic [ITEM_W-1:0] item = '0;
        for (int i = 0; i < N; i++) begin
          for (int s = 0; s < S; s++) begin
            if (s <= k && present_q[i][s] && rank[i][s] == RANK_W'(k)) begin
              item |= item_q[i][s];
              occupied[k] = 1'b1;
            end
          end
        end
        out_item[k] <= item;
      end
      for (int k = 0; k < K; k++) begin
        if (occupied[k] && (k + 1 == K || !occupied[(k+1)%K])) begin
          count |= COUNT_W'(k + 1);
        end
      end
      out_count <= count;
    end
  end

endmodule
