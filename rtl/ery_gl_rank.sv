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
  logic [N-1:0][$clog2(S+1)-1:0] present_count_q;
  logic [RANK_W-1:0] present_total;

  // Store each group as it arrives. The slots are read again when the list is placed, so the
  // next crossing may start no sooner than LATENCY - 1 cycles after this one's last group.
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

  // Count the leading slots of every other input that beat each slot, and add the counts one
  // level per cycle. Since every list is in order these slots form a prefix, and the count is
  // where that prefix ends. A count that reaches K - s already puts slot s out of the list, so
  // later slots are not compared.
  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      for (int s = 0; s < S; s++) begin
        automatic logic [LEVELS-1:0][N-1:0][RANK_W-1:0] operand = '0;

        // Decode the counts
        for (int j = 0; j < N; j++) begin
          automatic logic [S:0] beaten = '0;
          if (j == i) begin
            operand[0][j] = RANK_W'(s);
          end else begin
            for (int t = 0; t < S; t++) begin
              if (s + t < K) begin
                beaten[t] = i < j ? !ahead_q[i][j][s][t] : ahead_q[j][i][t][s];
              end
            end
          end
          for (int t = 0; t < S; t++) begin
            if (beaten[t] && !beaten[t+1]) begin
              operand[0][j] |= RANK_W'(t + 1);
            end
          end
        end

        // Take the sums of the levels below
        for (int l = 1; l < LEVELS; l++) begin
          operand[l] = sum_q[l][i][s];
        end

        // Add pairs
        for (int l = 1; l <= LEVELS; l++) begin
          for (int m = 0; m < N; m++) begin
            if (m < terms(l) && 2 * m + 1 < terms(l - 1)) begin
              sum_q[l][i][s][m] <= operand[l-1][(2*m)%N] + operand[l-1][(2*m+1)%N];
            end else if (m < terms(l)) begin
              sum_q[l][i][s][m] <= operand[l-1][(2*m)%N];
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

  // Count the objects of each input once its last group is in
  always_ff @(posedge clk) begin
    if (stage_q[0]) begin
      for (int i = 0; i < N; i++) begin
        present_count_q[i] <= $countones(present_q[i]);
      end
    end
  end

  // Add the counts of the inputs
  always_comb begin
    present_total = '0;
    for (int i = 0; i < N; i++) begin
      present_total += RANK_W'(present_count_q[i]);
    end
  end

  // Place every object of rank below K at its rank. The count is taken from the objects
  // present, not from the slots filled, so that it stays within K when an input list is out of
  // order and two objects meet in one slot.
  always_ff @(posedge clk) begin
    if (stage_q[LATENCY-2]) begin
      for (int k = 0; k < K; k++) begin
        automatic logic [ITEM_W-1:0] item = '0;
        for (int i = 0; i < N; i++) begin
          for (int s = 0; s < S; s++) begin
            if (s <= k && present_q[i][s] && rank[i][s] == RANK_W'(k)) begin
              item |= item_q[i][s];
            end
          end
        end
        out_item[k] <= item;
      end
      out_count <= present_total >= RANK_W'(K) ? COUNT_W'(K) : COUNT_W'(present_total);
    end
  end

endmodule
