// Ring sums and missing energy

module ery_gl_sums
  import ery_pkg::*;
  import ery_gl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ery_gl_menu_if.unit menu,
    ery_gl_beat_if.sink beats,
    ery_gl_list_if.sink lists,
    ery_gl_sum_if.source sums
);

  // Locate the fields of beat 6
  localparam int ET_LSB = 0;
  localparam int ET_SAT_BIT = 31;
  localparam int HT_LSB = 32;
  localparam int HT_SAT_BIT = 63;
  localparam int EX_LSB = 64;
  localparam int EX_SAT_BIT = 95;
  localparam int EY_LSB = 96;
  localparam int EY_SAT_BIT = 127;

  localparam int PAIRS = GL_INPUTS / 2;
  localparam int AXES = 2;
  localparam int COEF_ROWS = TRIG_COEF_W;
  localparam int ACC_W = GL_MHT_W + TRIG_COEF_FRAC;
  localparam int SIDE_W = GL_TAG_W + 1;

  // Keep the crossing's context from beat 0
  logic [GL_TAG_W-1:0] crossing_tag;
  logic crossing_first;
  logic crossing_flag;
  logic beat_first;
  logic beat_sums;
  logic beat_score;

  assign beat_first = beats.valid && beats.beat == GL_BEAT_IDX_W'(0);
  assign beat_sums  = beats.valid && beats.beat == GL_BEAT_IDX_W'(IN_SUMS_BEAT);
  assign beat_score = beats.valid && beats.beat == GL_BEAT_IDX_W'(IN_SCORE_BEAT);

  always_ff @(posedge clk) begin
    if (beat_first) begin
      logic flag;
      flag = 1'b0;
      for (int input_index = 0; input_index < GL_INPUTS; input_index++) begin
        flag |= beats.data[input_index][IN_ANOMALY_FLAG_BIT];
      end
      crossing_tag   <= beats.tag;
      crossing_first <= beats.first;
      crossing_flag  <= flag;
    end
  end

  // Delay the new menu mark of the beats by one cycle, so that it is the mark of beat 9 when
  // the sums read it, cleared if the active menu loads in that beat's cycle
  logic score_new_menu;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      score_new_menu <= 1'b0;
    end else begin
      score_new_menu <= beats.new_menu && !menu.load;
    end
  end

  // Add pairs of inputs
  logic pair_valid;
  logic [PAIRS-1:0][GL_ET_W-1:0] pair_et;
  logic [PAIRS-1:0][GL_HT_W-1:0] pair_ht;
  logic signed [GL_EXY_W-1:0] pair_ex[PAIRS];
  logic signed [GL_EXY_W-1:0] pair_ey[PAIRS];
  logic pair_et_sat;
  logic pair_ht_sat;
  logic pair_ex_sat;
  logic pair_ey_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= beat_sums;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_sums) begin
      logic [GL_INPUTS-1:0] et_sat;
      logic [GL_INPUTS-1:0] ht_sat;
      logic [GL_INPUTS-1:0] ex_sat;
      logic [GL_INPUTS-1:0] ey_sat;
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_et[pair] <= GL_ET_W'(beats.data[2*pair][ET_LSB+:IN_ET_W])
                       + GL_ET_W'(beats.data[2*pair+1][ET_LSB+:IN_ET_W]);
        pair_ht[pair] <= GL_HT_W'(beats.data[2*pair][HT_LSB+:IN_HT_W])
                       + GL_HT_W'(beats.data[2*pair+1][HT_LSB+:IN_HT_W]);
        pair_ex[pair] <= GL_EXY_W'(signed'(beats.data[2*pair][EX_LSB+:IN_EXY_W]))
                       + GL_EXY_W'(signed'(beats.data[2*pair+1][EX_LSB+:IN_EXY_W]));
        pair_ey[pair] <= GL_EXY_W'(signed'(beats.data[2*pair][EY_LSB+:IN_EXY_W]))
                       + GL_EXY_W'(signed'(beats.data[2*pair+1][EY_LSB+:IN_EXY_W]));
      end
      for (int input_index = 0; input_index < GL_INPUTS; input_index++) begin
        et_sat[input_index] = beats.data[input_index][ET_SAT_BIT];
        ht_sat[input_index] = beats.data[input_index][HT_SAT_BIT];
        ex_sat[input_index] = beats.data[input_index][EX_SAT_BIT];
        ey_sat[input_index] = beats.data[input_index][EY_SAT_BIT];
      end
      pair_et_sat <= |et_sat;
      pair_ht_sat <= |ht_sat;
      pair_ex_sat <= |ex_sat;
      pair_ey_sat <= |ey_sat;
    end
  end

  // Add the three pairs
  logic total_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_valid <= 1'b0;
    end else begin
      total_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid) begin
      sums.et <= pair_et[0] + pair_et[1] + pair_et[2];
      sums.ht <= pair_ht[0] + pair_ht[1] + pair_ht[2];
      sums.ex <= pair_ex[0] + pair_ex[1] + pair_ex[2];
      sums.ey <= pair_ey[0] + pair_ey[1] + pair_ey[2];
      sums.et_sat <= pair_et_sat;
      sums.ht_sat <= pair_ht_sat;
      sums.ex_sat <= pair_ex_sat;
      sums.ey_sat <= pair_ey_sat;
    end
  end

  // Hold the MET vector
  logic signed [GL_MET_W-1:0] met_x;
  logic signed [GL_MET_W-1:0] met_y;
  logic met_sat;

  always_ff @(posedge clk) begin
    if (total_valid) begin
      met_x   <= -sums.ex;
      met_y   <= -sums.ey;
      met_sat <= sums.ex_sat || sums.ey_sat;
    end
  end

  // Take the largest score of each pair
  logic score_valid;
  logic [PAIRS-1:0][ANOMALY_SCORE_W-1:0] pair_score;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      score_valid <= 1'b0;
      sums.sums_valid <= 1'b0;
    end else begin
      score_valid <= beat_score;
      sums.sums_valid <= score_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_score) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        logic [ANOMALY_SCORE_W-1:0] low;
        logic [ANOMALY_SCORE_W-1:0] high;
        low = beats.data[2*pair][IN_SCORE_LSB+:ANOMALY_SCORE_W];
        high = beats.data[2*pair+1][IN_SCORE_LSB+:ANOMALY_SCORE_W];
        pair_score[pair] <= high > low ? high : low;
      end
    end
  end

  // Take the largest of the three and send the ring sums
  always_ff @(posedge clk) begin
    if (score_valid) begin
      logic [ANOMALY_SCORE_W-1:0] largest;
      largest = pair_score[0];
      for (int pair = 1; pair < PAIRS; pair++) begin
        if (pair_score[pair] > largest) begin
          largest = pair_score[pair];
        end
      end
      sums.score <= largest;
      sums.anomaly_flag <= crossing_flag;
      sums.sums_tag <= crossing_tag;
      sums.sums_first <= crossing_first;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sums.sums_new_menu <= 1'b0;
    end else if (score_valid) begin
      sums.sums_new_menu <= score_new_menu && !menu.load;
    end else if (menu.load) begin
      sums.sums_new_menu <= 1'b0;
    end
  end

  // Read the MHT jet threshold of the crossing's menu
  logic [WSUM_W-1:0] mht_thr_now;

  assign mht_thr_now = lists.jet_new_menu ? menu.shadow.mht_jet_thr : menu.active.mht_jet_thr;

  // Select the jets of MHT and look up their coefficients
  // The list is held from its cycle, at the latest E(n) + 12, and read in E(n) + 13. The next
  // crossing's list cannot come before E(n) + 16, because its jets are on beats 1 to 3.
  logic [GL_JETS-1:0][WSUM_W-1:0] lookup_et;
  logic signed [TRIG_COEF_W-1:0] lookup_coef[AXES][GL_JETS];
  logic lookup_sat;
  logic [SIDE_W-1:0] lookup_side;
  logic signed [TRIG_COEF_W-1:0] rom_cos[GL_JETS];
  logic signed [TRIG_COEF_W-1:0] rom_sin[GL_JETS];

  for (genvar slot = 0; slot < GL_JETS; slot++) begin : g_rom
    ery_trig_rom u_rom (
        .index(lists.jets[slot].phi),
        .cos_value(rom_cos[slot]),
        .sin_value(rom_sin[slot])
    );
  end

  always_ff @(posedge clk) begin
    if (lists.jet_valid) begin
      logic [GL_JETS-1:0] used_sat;
      for (int slot = 0; slot < GL_JETS; slot++) begin
        logic used;
        used = GL_JET_COUNT_W'(slot) < lists.jet_count && lists.jets[slot].et >= mht_thr_now;
        lookup_et[slot] <= used ? lists.jets[slot].et : '0;
        lookup_coef[0][slot] <= rom_cos[slot];
        lookup_coef[1][slot] <= rom_sin[slot];
        used_sat[slot] = used && lists.jets[slot].sat;
      end
      lookup_sat  <= |used_sat;
      lookup_side <= {lists.jet_tag, lists.jet_first};
    end
  end

  // Reduce each product to a sum and a carry
  // The coefficient's sign bit weighs -2^15, so its row is the inverted shifted ET, and the 1 that
  // completes the negation goes into bit 0 of row 1, which is always zero.
  logic product_valid;
  logic [ACC_W-1:0] product_sum[AXES][GL_JETS];
  logic [ACC_W-1:0] product_carry[AXES][GL_JETS];
  logic product_sat;
  logic [SIDE_W-1:0] product_side;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= sums.sums_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int slot = 0; slot < GL_JETS; slot++) begin
        logic [ACC_W-1:0] multiplicand;
        logic [TRIG_COEF_W-1:0] coefficient;
        logic [ACC_W-1:0] row;
        logic [ACC_W-1:0] sum;
        logic [ACC_W-1:0] carry;
        logic [ACC_W-1:0] next_carry;
        multiplicand = ACC_W'(lookup_et[slot]);
        coefficient = lookup_coef[axis][slot];
        sum = '0;
        carry = '0;
        for (int position = 0; position < COEF_ROWS; position++) begin
          if (position == COEF_ROWS - 1) begin
            row = coefficient[position] ? ~(multiplicand << position) : '0;
          end else begin
            row = coefficient[position] ? multiplicand << position : '0;
          end
          if (position == 1) begin
            row[0] = coefficient[COEF_ROWS-1];
          end
          next_carry = ((sum & carry) | (sum & row) | (carry & row)) << 1;
          sum = sum ^ carry ^ row;
          carry = next_carry;
        end
        product_sum[axis][slot]   <= sum;
        product_carry[axis][slot] <= carry;
      end
    end
    product_sat  <= lookup_sat;
    product_side <= lookup_side;
  end

  // Reduce 2^14 - AX to a sum and a carry
  // Each product enters inverted, and the constant adds the two 1s that complete the negation of
  // every sum and carry.
  localparam int TOTAL_ROWS = 2 * GL_JETS + 1;
  localparam logic [ACC_W-1:0] TOTAL_CONSTANT =
      ACC_W'(2 * GL_JETS) + (ACC_W'(1) << (TRIG_COEF_FRAC - 1));

  // Count the rows left after some 3:2 levels
  function automatic int rows_after(input int levels);
    int count;
    count = TOTAL_ROWS;
    for (int level = 0; level < levels; level++) begin
      count -= count / 3;
    end
    return count;
  endfunction

  function automatic int tree_depth();
    int levels;
    levels = 0;
    while (rows_after(levels) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int TREE_DEPTH = tree_depth();

  logic mht_total_valid;
  logic [ACC_W-1:0] mht_total_sum[AXES];
  logic [ACC_W-1:0] mht_total_carry[AXES];
  logic mht_total_sat;
  logic [SIDE_W-1:0] mht_total_side;

  for (genvar axis = 0; axis < AXES; axis++) begin : g_axis
    for (genvar level = 0; level <= TREE_DEPTH; level++) begin : g_level
      logic [ACC_W-1:0] row[rows_after(level)];

      if (level == 0) begin : g_rows
        for (genvar slot = 0; slot < GL_JETS; slot++) begin : g_slot
          assign row[2*slot]   = ~product_sum[axis][slot];
          assign row[2*slot+1] = ~product_carry[axis][slot];
        end
        assign row[TOTAL_ROWS-1] = TOTAL_CONSTANT;
      end else begin : g_compress
        localparam int INPUTS = rows_after(level - 1);
        localparam int TRIPLES = INPUTS / 3;

        // Compress each triple to a sum and a carry
        for (genvar triple = 0; triple < TRIPLES; triple++) begin : g_triple
          logic [ACC_W-1:0] a;
          logic [ACC_W-1:0] b;
          logic [ACC_W-1:0] c;
          assign a = g_level[level-1].row[3*triple];
          assign b = g_level[level-1].row[3*triple+1];
          assign c = g_level[level-1].row[3*triple+2];
          assign row[2*triple] = a ^ b ^ c;
          assign row[2*triple+1] = ((a & b) | (a & c) | (b & c)) << 1;
        end

        // Pass the rest down
        for (genvar rest = 3 * TRIPLES; rest < INPUTS; rest++) begin : g_rest
          assign row[rest-TRIPLES] = g_level[level-1].row[rest];
        end
      end
    end

    always_ff @(posedge clk) begin
      mht_total_sum[axis]   <= g_level[TREE_DEPTH].row[0];
      mht_total_carry[axis] <= g_level[TREE_DEPTH].row[1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mht_total_valid <= 1'b0;
    end else begin
      mht_total_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    mht_total_sat  <= product_sat;
    mht_total_side <= product_side;
  end

  // Add and shift to HX and HY
  logic vector_valid;
  logic signed [GL_MHT_W-1:0] mht_x;
  logic signed [GL_MHT_W-1:0] mht_y;
  logic mht_sat;
  logic [SIDE_W-1:0] mht_side;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vector_valid <= 1'b0;
    end else begin
      vector_valid <= mht_total_valid;
    end
  end

  always_ff @(posedge clk) begin
    mht_x <= GL_MHT_W'((mht_total_sum[0] + mht_total_carry[0]) >> TRIG_COEF_FRAC);
    mht_y <= GL_MHT_W'((mht_total_sum[1] + mht_total_carry[1]) >> TRIG_COEF_FRAC);
    mht_sat <= mht_total_sat;
    mht_side <= mht_total_side;
  end

  // Take magnitude and phi of both vectors together
  // The MET copy carries the crossing's tag and first mark from the beats, the MHT copy those of
  // the jet list. The MHT copy's valid and side only repeat the MET copy's, and the bound
  // checker compares them.
  logic [SIDE_W-1:0] miss_side;
  // verilator lint_off UNUSEDSIGNAL
  logic mht_out_valid;
  logic [SIDE_W-1:0] mht_out_side;
  logic mht_out_mark;
  // verilator lint_on UNUSEDSIGNAL

  ery_gl_cordic #(
      .W(GL_MET_W),
      .SIDE_W(SIDE_W)
  ) u_met_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(vector_valid),
      .in_side({sums.sums_tag, sums.sums_first}),
      .in_x(met_x),
      .in_y(met_y),
      .in_sat(met_sat),
      .in_mark(sums.sums_new_menu),
      .mark_clear(menu.load),
      .out_valid(sums.miss_valid),
      .out_side(miss_side),
      .mag(sums.met),
      .phi(sums.met_phi),
      .sat(sums.met_sat),
      .out_mark(sums.miss_new_menu)
  );

  ery_gl_cordic #(
      .W(GL_MHT_W),
      .SIDE_W(SIDE_W)
  ) u_mht_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(vector_valid),
      .in_side(mht_side),
      .in_x(mht_x),
      .in_y(mht_y),
      .in_sat(mht_sat),
      .in_mark(1'b0),
      .mark_clear(1'b0),
      .out_valid(mht_out_valid),
      .out_side(mht_out_side),
      .mag(sums.mht),
      .phi(sums.mht_phi),
      .sat(sums.mht_sat),
      .out_mark(mht_out_mark)
  );

  assign sums.miss_tag   = miss_side[SIDE_W-1:1];
  assign sums.miss_first = miss_side[0];

endmodule
