// Prescale proof harness

module fv_gl_prescale #(
    parameter int PRESCALER_W = 4,
    parameter int PASSES_W = 8,
    parameter int CHECKED = 0
) (
    input logic clk,
    input logic rst_n,
    input ery_gl_pkg::gl_menu_t shadow,
    input ery_gl_pkg::gl_menu_t active,
    input logic miss_valid,
    input logic miss_first,
    input logic miss_new_menu,
    input logic [ery_gl_pkg::GL_TAG_W-1:0] miss_tag
);
  import ery_gl_pkg::*;

  ery_gl_menu_if menu ();
  ery_gl_list_if lists ();
  ery_gl_sum_if sums ();
  ery_gl_trig_if trig ();

  logic armed_q = 1'b0;
  logic word_due_q;
  logic restart_q;
  logic [PRESCALER_W-1:0] menu_prescale_q;
  logic [PRESCALER_W-1:0] selected;
  logic [PRESCALER_W-1:0] prescale_q;
  logic [PASSES_W-1:0] passes_q;
  logic [PASSES_W-1:0] passes_now;
  logic [PRESCALER_W-1:0] left_q;
  logic [PRESCALER_W-1:0] left_now;
  logic [PRESCALER_W-1:0] left_next;
  logic pending_q;
  logic passed;
  logic accepted;
  logic blocked;
  logic expected;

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

  // Bound the factors
  always_comb begin
    for (int k = 0; k < GL_CONDS; k++) begin
      assume (shadow.cond[k].prescale < PRESCALE_W'(1 << PRESCALER_W));
      assume (active.cond[k].prescale < PRESCALE_W'(1 << PRESCALER_W));
    end
  end

  // Mark the first crossing of a switch new, and any other as the stages may
  always_comb begin
    if (miss_first) begin
      assume (miss_new_menu);
    end
  end

  // Drive the unit
  assign menu.shadow = shadow;
  assign menu.active = active;
  assign menu.load = 1'b0;
  assign lists.jet_valid = 1'b0;
  assign lists.jet_tag = '0;
  assign lists.jet_first = 1'b0;
  assign lists.jet_new_menu = 1'b0;
  assign lists.jets = '0;
  assign lists.jet_count = '0;
  assign lists.obj_valid = 1'b0;
  assign lists.obj_tag = '0;
  assign lists.obj_first = 1'b0;
  assign lists.obj_new_menu = 1'b0;
  assign lists.egs = '0;
  assign lists.eg_count = '0;
  assign lists.taus = '0;
  assign lists.tau_count = '0;
  assign lists.lrjs = '0;
  assign lists.lrj_count = '0;
  assign sums.sums_valid = 1'b0;
  assign sums.sums_tag = '0;
  assign sums.sums_first = 1'b0;
  assign sums.sums_new_menu = 1'b0;
  assign sums.et = '0;
  assign sums.et_sat = 1'b0;
  assign sums.ht = '0;
  assign sums.ht_sat = 1'b0;
  assign sums.ex = '0;
  assign sums.ex_sat = 1'b0;
  assign sums.ey = '0;
  assign sums.ey_sat = 1'b0;
  assign sums.score = '0;
  assign sums.anomaly_flag = 1'b0;
  assign sums.miss_valid = miss_valid;
  assign sums.miss_tag = miss_tag;
  assign sums.miss_first = miss_first;
  assign sums.miss_new_menu = miss_new_menu;
  assign sums.met = '0;
  assign sums.met_phi = '0;
  assign sums.met_sat = 1'b0;
  assign sums.mht = '0;
  assign sums.mht_phi = '0;
  assign sums.mht_sat = 1'b0;

  ery_gl_decide #(
      .PRESCALER_W(PRESCALER_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu),
      .lists(lists),
      .sums (sums),
      .trig (trig)
  );

  // Keep the factor of a switch in whichever copy a later crossing reads
  assign selected = miss_new_menu ? PRESCALER_W'(shadow.cond[CHECKED].prescale)
                                  : PRESCALER_W'(active.cond[CHECKED].prescale);

  always_comb begin
    if (armed_q && rst_n && miss_valid && !miss_first) begin
      assume (selected == menu_prescale_q);
    end
  end

  // Take the factor of each crossing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_due_q <= 1'b0;
      menu_prescale_q <= '0;
    end else begin
      word_due_q <= miss_valid;
      if (miss_valid) begin
        automatic logic [PRESCALER_W-1:0] factor = miss_first ?
            PRESCALER_W'(shadow.cond[CHECKED].prescale) : menu_prescale_q;
        restart_q <= miss_first;
        prescale_q <= factor;
        menu_prescale_q <= factor;
      end
    end
  end

  // Count passes since the restart
  assign passed = trig.passed[CHECKED];
  assign accepted = trig.accepted[CHECKED];
  assign passes_now = (restart_q ? '0 : passes_q) + PASSES_W'(passed);
  assign left_now = restart_q ? prescale_q : left_q;
  assign blocked = prescale_q == '0;
  assign expected = passed && !blocked && left_now == PRESCALER_W'(1);

  always_comb begin
    if (expected) begin
      left_next = prescale_q;
    end else if (passed && !blocked) begin
      left_next = left_now - 1'b1;
    end else begin
      left_next = left_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passes_q <= '0;
      left_q <= '0;
      pending_q <= 1'b0;
    end else if (trig.valid) begin
      passes_q <= passes_now;
      left_q <= left_next;
      pending_q <= !blocked && left_next != prescale_q;
    end
  end

  // Check the accepts
  always_comb begin
    if (armed_q && rst_n) begin
      assert (trig.valid == word_due_q);
      assert (!trig.valid || accepted == expected);
      assert (!trig.valid || !(accepted && blocked));
      assert (!trig.valid || !(accepted && !passed));
    end
  end

  // Cover the prescale edges
  always_comb begin
    if (armed_q && rst_n) begin
      cover (trig.valid && accepted && prescale_q == '1
             && passes_now == PASSES_W'(2 * ((1 << PRESCALER_W) - 1)));
      cover (trig.valid && passed && blocked);
      cover (trig.valid && accepted && prescale_q == PRESCALER_W'(1));
      cover (trig.valid && restart_q && pending_q && passed && prescale_q > PRESCALER_W'(1));
    end
  end

endmodule
