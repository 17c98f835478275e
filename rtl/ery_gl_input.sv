// Global input taking

module ery_gl_input
  import ery_pkg::*;
  import ery_gl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Crossing timing
    input logic bx_strobe,
    input logic bc0,

    // Trigger frames of the six instances
    input logic [GL_INPUTS-1:0]                in_valid,
    input logic [GL_INPUTS-1:0]                in_sof,
    input logic [GL_INPUTS-1:0][GL_BEAT_W-1:0] in_data,

    // Control, menu and crossing outputs
    ery_gl_ctrl_if.unit   ctrl,
    ery_gl_menu_if.unit   menu,
    ery_gl_beat_if.source beats,
    ery_gl_xing_if.source xing
);

  localparam int QUEUE_PTR_W = $clog2(GL_QUEUE_DEPTH);
  localparam int STAMP_W = FRAME_DELAY_W;
  localparam int WAIT_W = FRAME_DELAY_W + 1;
  localparam int MENU_ID_W = 16;
  localparam int IN_BCID_LSB = 0;
  localparam int IN_INSTANCE_LSB = 12;
  localparam int IN_MENU_ID_LSB = 16;
  localparam logic [GL_BEAT_IDX_W-1:0] LAST_BEAT = GL_BEAT_IDX_W'(GL_BEATS - 1);

  // The wait counter is loaded in S(n) + 1 and first read in S(n) + 2
  localparam logic [WAIT_W-1:0] SEND_GAP = WAIT_W'(GL_BEATS - 2);

  typedef struct packed {
    logic [STAMP_W-1:0] due;
    logic [BCID_W-1:0]  bcid;
    logic               bcid_locked;
    logic               first;
  } entry_t;

  // Crossing timer
  logic                                      tm_start;
  logic   [       BCID_W-1:0]                tm_bcid;
  // verilator lint_off UNUSEDSIGNAL
  // The global stage carries no crossing sequence
  logic   [        SEQ_W-1:0]                tm_seq;
  logic   [       SLOT_W-1:0]                tm_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                      tm_bcid_locked;

  // Send or skip
  logic   [FRAME_DELAY_W-1:0]                delay_q;
  logic                                      armed_q;
  logic   [       WAIT_W-1:0]                wait_q;
  logic                                      send;
  logic                                      skip;
  logic                                      menu_due;
  logic                                      menu_start;
  logic                                      menu_pending_q;
  logic                                      menu_started_q;

  // Queue of sent crossings in order of E
  logic   [      STAMP_W-1:0]                now_q;
  entry_t                                    queue_q               [GL_QUEUE_DEPTH];
  logic   [  QUEUE_PTR_W-1:0]                head_q;
  logic   [  QUEUE_PTR_W-1:0]                tail_q;
  logic   [    QUEUE_PTR_W:0]                fill_q;
  logic                                      take;

  // Input flops
  logic   [    GL_INPUTS-1:0]                in_valid_q;
  logic   [    GL_INPUTS-1:0]                in_sof_q;
  logic   [    GL_INPUTS-1:0][GL_BEAT_W-1:0] in_data_q;

  // Taking and cutting, one beat behind the input flops
  logic                                      take_q;
  logic   [       BCID_W-1:0]                take_bcid_q;
  logic                                      take_bcid_locked_q;
  logic                                      take_first_q;
  logic   [    MENU_ID_W-1:0]                crossing_inst_menu_id;
  logic   [    GL_INPUTS-1:0]                taken;
  logic                                      run_q;
  logic   [GL_BEAT_IDX_W-1:0]                index_q;
  logic   [    GL_INPUTS-1:0]                alive_q;
  logic   [    GL_INPUTS-1:0]                cut_q;
  logic   [     GL_TAG_W-1:0]                next_tag_q;
  logic   [     GL_TAG_W-1:0]                crossing_tag_q;
  logic                                      crossing_first_q;
  logic                                      stage_valid;
  logic   [GL_BEAT_IDX_W-1:0]                stage_index;
  logic   [     GL_TAG_W-1:0]                stage_tag;
  logic                                      stage_first;
  logic                                      stage_last;
  logic   [    GL_INPUTS-1:0]                ends_here;
  logic   [    GL_INPUTS-1:0]                cut_now;
  logic   [    GL_INPUTS-1:0]                used;

  // End of a crossing
  logic   [    GL_INPUTS-1:0]                missed_q;
  logic                                      end_q;
  logic   [     GL_TAG_W-1:0]                end_tag_q;
  logic   [    GL_INPUTS-1:0]                end_cut_q;

  // Keep the crossing timing
  ery_link_timer u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .bc0(bc0),
      .resync(ctrl.resync),
      .orbit_length(ctrl.orbit_length),
      .phase_locked(ctrl.phase_locked),
      .bcid_locked(ctrl.bcid_locked),
      .tm_start(tm_start),
      .tm_bcid(tm_bcid),
      .tm_seq(tm_seq),
      .tm_count(tm_count),
      .tm_bcid_locked(tm_bcid_locked),
      .strobe_err(ctrl.strobe_err),
      .bc0_err(ctrl.bc0_err)
  );

  // Hold the settings of the cycle before, which is S(n) when tm_start is high
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_q <= FRAME_DELAY_W'(FRAME_DELAY_RESET);
      armed_q <= 1'b0;
    end else begin
      delay_q <= ctrl.frame_delay;
      armed_q <= ctrl.menu_armed;
    end
  end

  // Send when E(n) is at least E(p) + 10
  assign send = tm_start && WAIT_W'(delay_q) > wait_q;
  assign skip = tm_start && !send;

  // Count down to E(p) + 10
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (send) begin
      wait_q <= WAIT_W'(delay_q) + SEND_GAP;
    end else if (wait_q != '0) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  // Pick the first crossing of an armed menu
  assign menu_due = menu_pending_q
                 || (armed_q && !menu_started_q && tm_bcid_locked && tm_bcid == '0);
  assign menu_start = send && menu_due;

  // A skipped first crossing hands the switch to the next sent crossing.
  // The armed flag of the registers drops one cycle after menu_started, so ignore it until then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      menu_pending_q <= 1'b0;
      menu_started_q <= 1'b0;
    end else begin
      if (tm_start) begin
        menu_pending_q <= menu_due && !send;
      end
      menu_started_q <= menu_start || (menu_started_q && ctrl.menu_armed);
    end
  end

  assign ctrl.menu_started = menu_start;
  assign ctrl.skipped = skip;

  // Count cycles for the due stamps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Take the head crossing in its cycle E
  assign take = fill_q != '0 && queue_q[head_q].due == now_q;

  // Queue the sent crossings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      fill_q <= '0;
    end else begin
      if (send) begin
        tail_q <= tail_q + 1'b1;
      end
      if (take) begin
        head_q <= head_q + 1'b1;
      end
      fill_q <= fill_q + (QUEUE_PTR_W + 1)'(send) - (QUEUE_PTR_W + 1)'(take);
    end
  end

  // Stamp each sent crossing with its E, which is now_q + D - 1 here in S(n) + 1
  always_ff @(posedge clk) begin
    if (send) begin
      queue_q[tail_q] <= '{
          due: now_q + delay_q - 1'b1,
          bcid: tm_bcid,
          bcid_locked: tm_bcid_locked,
          first: menu_start
      };
    end
  end

  // Sample the ports with no reset term, so the wires have the whole cycle.
  // Nothing reads these flops before the first take after reset.
  always_ff @(posedge clk) begin
    in_valid_q <= in_valid;
    in_sof_q   <= in_sof;
    in_data_q  <= in_data;
  end

  // Mark the taking cycle, when the input flops hold beat 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      take_bcid_q <= '0;
      take_bcid_locked_q <= 1'b0;
      take_first_q <= 1'b0;
    end else begin
      take_q <= take;
      if (take) begin
        take_bcid_q <= queue_q[head_q].bcid;
        take_bcid_locked_q <= queue_q[head_q].bcid_locked;
        take_first_q <= queue_q[head_q].first;
      end
    end
  end

  // Mark the crossings of a switch in flight
  logic switch_q;
  logic take_new_menu;
  logic crossing_new_menu_q;
  logic stage_new_menu;

  assign take_new_menu = take_first_q || switch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_q <= 1'b0;
      crossing_new_menu_q <= 1'b0;
    end else begin
      if (take_q && take_first_q) begin
        switch_q <= 1'b1;
      end else if (menu.load) begin
        switch_q <= 1'b0;
      end
      if (take_q) begin
        crossing_new_menu_q <= take_new_menu && !menu.load;
      end else if (menu.load) begin
        crossing_new_menu_q <= 1'b0;
      end
    end
  end

  assign stage_new_menu = take_q ? take_new_menu : crossing_new_menu_q;

  // Read the new menu from the shadow
  assign crossing_inst_menu_id = take_new_menu ? menu.shadow.inst_menu_id
                                               : menu.active.inst_menu_id;

  // Check beat 0 of each input
  for (genvar i = 0; i < GL_INPUTS; i++) begin : g_take
    assign taken[i] = in_valid_q[i] && in_sof_q[i]
        && in_data_q[i][IN_BCID_LSB+:BCID_W] == take_bcid_q
        && in_data_q[i][IN_LOCKED_BIT]
        && in_data_q[i][IN_INSTANCE_LSB+:INSTANCE_W] == INSTANCE_W'(i)
        && in_data_q[i][IN_MENU_ID_LSB+:MENU_ID_W] == crossing_inst_menu_id;
  end

  // Find the beat of the crossing in the input flops
  assign stage_valid = take_q || run_q;
  assign stage_index = take_q ? '0 : index_q;
  assign stage_tag = take_q ? next_tag_q : crossing_tag_q;
  assign stage_first = take_q ? take_first_q : crossing_first_q;
  assign stage_last = run_q && index_q == LAST_BEAT;

  // Cut an input at the first later beat with valid low or start high
  assign ends_here = ~in_valid_q | in_sof_q;
  assign cut_now = run_q ? alive_q & ends_here : '0;
  assign used = take_q ? taken : run_q ? alive_q & ~ends_here : '0;

  // Track the crossing through its ten beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      index_q <= '0;
      alive_q <= '0;
      cut_q <= '0;
      next_tag_q <= '0;
      crossing_tag_q <= '0;
      crossing_first_q <= 1'b0;
    end else begin
      run_q   <= stage_valid && stage_index != LAST_BEAT;
      index_q <= stage_valid ? stage_index + 1'b1 : '0;
      alive_q <= used;
      cut_q   <= take_q ? '0 : cut_q | cut_now;
      if (take_q) begin
        next_tag_q <= next_tag_q == GL_TAG_W'(GL_TAGS - 1) ? '0 : next_tag_q + 1'b1;
        crossing_tag_q <= next_tag_q;
        crossing_first_q <= take_first_q;
      end
    end
  end

  // Send the used beats, unused ones as zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats.valid <= 1'b0;
      beats.beat  <= '0;
      beats.tag   <= '0;
      beats.first <= 1'b0;
      beats.new_menu <= 1'b0;
      beats.data  <= '0;
    end else begin
      beats.valid <= stage_valid;
      beats.beat  <= stage_index;
      beats.tag   <= stage_tag;
      beats.first <= stage_valid && stage_first;
      beats.new_menu <= stage_valid && stage_new_menu && !menu.load;
      for (int i = 0; i < GL_INPUTS; i++) begin
        beats.data[i] <= used[i] ? in_data_q[i] : '0;
      end
    end
  end

  // Announce the crossing with its absent inputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xing.start <= 1'b0;
      xing.start_tag <= '0;
      xing.bcid <= '0;
      xing.bcid_locked <= 1'b0;
      xing.first <= 1'b0;
      xing.new_menu <= 1'b0;
      xing.absent <= '0;
    end else begin
      xing.start <= take_q;
      xing.start_tag <= next_tag_q;
      xing.bcid <= take_bcid_q;
      xing.bcid_locked <= take_bcid_locked_q;
      xing.first <= take_q && take_first_q;
      xing.new_menu <= take_q && take_new_menu && !menu.load;
      xing.absent <= take_q ? ~taken : '0;
    end
  end

  // Count an input missed when it did not use all ten beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      missed_q <= '0;
      end_q <= 1'b0;
      end_tag_q <= '0;
      end_cut_q <= '0;
    end else begin
      missed_q <= stage_last ? ~used : '0;
      end_q <= stage_last;
      end_tag_q <= crossing_tag_q;
      end_cut_q <= stage_last ? cut_q | cut_now : '0;
    end
  end

  assign ctrl.missed = missed_q;

  // Report the cut inputs after the last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xing.done <= 1'b0;
      xing.done_tag <= '0;
      xing.cut <= '0;
    end else begin
      xing.done <= end_q;
      xing.done_tag <= end_tag_q;
      xing.cut <= end_cut_q;
    end
  end

endmodule
