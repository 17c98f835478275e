// Global input checker

module ery_gl_input_chk
  import ery_pkg::*;
  import ery_gl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Timer and settings
    input logic                     tm_start,
    input logic [       BCID_W-1:0] tm_bcid,
    input logic                     tm_bcid_locked,
    input logic [FRAME_DELAY_W-1:0] frame_delay,
    input logic                     menu_armed,
    input logic                     menu_started,
    input logic                     skipped,
    input logic [    GL_INPUTS-1:0] missed,
    input logic [             15:0] shadow_inst_menu_id,
    input logic [             15:0] active_inst_menu_id,

    // Input flops and queue
    input logic [           GL_INPUTS-1:0]                in_valid_q,
    input logic [           GL_INPUTS-1:0]                in_sof_q,
    input logic [           GL_INPUTS-1:0][GL_BEAT_W-1:0] in_data_q,
    input logic                                           queue_push,
    input logic                                           queue_pop,
    input logic [$clog2(GL_QUEUE_DEPTH):0]                queue_fill,

    // Beats
    input logic                                    beat_valid,
    input logic [GL_BEAT_IDX_W-1:0]                beat_index,
    input logic [     GL_TAG_W-1:0]                beat_tag,
    input logic                                    beat_first,
    input logic                                    beat_new_menu,
    input logic [    GL_INPUTS-1:0][GL_BEAT_W-1:0] beat_data,

    // Crossing context
    input logic                 xing_start,
    input logic [ GL_TAG_W-1:0] xing_start_tag,
    input logic [   BCID_W-1:0] xing_bcid,
    input logic                 xing_first,
    input logic                 xing_new_menu,
    input logic [GL_INPUTS-1:0] xing_absent,
    input logic                 xing_done,
    input logic [ GL_TAG_W-1:0] xing_done_tag,
    input logic [GL_INPUTS-1:0] xing_cut
);

  localparam logic [GL_BEAT_IDX_W-1:0] LAST_BEAT = GL_BEAT_IDX_W'(GL_BEATS - 1);

  typedef struct {
    longint            due;
    logic [BCID_W-1:0] bcid;
    logic              first;
  } sent_t;

  longint cycle;
  logic [FRAME_DELAY_W-1:0] delay_before;
  logic armed_before;
  longint start_due;
  longint last_due;
  logic any_sent;
  logic expect_send;
  sent_t sent_q[$];
  logic expect_start;
  sent_t head;

  logic [15:0] menu_inst_id;
  logic [15:0] crossing_menu_id;
  logic [GL_INPUTS-1:0] expect_absent;
  logic [GL_INPUTS-1:0] used;
  logic [GL_INPUTS-1:0] expect_used;
  logic [GL_INPUTS-1:0] absent_seen;
  logic [GL_INPUTS-1:0] input_cut;
  logic [GL_INPUTS-1:0][GL_BEAT_W-1:0] data_before;
  logic [GL_INPUTS-1:0] valid_before;
  logic [GL_INPUTS-1:0] sof_before;
  logic data_match;
  logic [GL_INPUTS-1:0] end_missed;
  logic end_pending;
  logic [GL_INPUTS-1:0] end_cut;
  logic [GL_TAG_W-1:0] end_tag;
  logic [GL_TAG_W-1:0] next_tag;
  logic switch_open;
  logic switch_pending;
  logic expect_menu_start;

  // Count cycles and hold the settings of the crossing start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      delay_before <= '0;
      armed_before <= 1'b0;
      data_before <= '0;
      valid_before <= '0;
      sof_before <= '0;
    end else begin
      cycle <= cycle + 1;
      delay_before <= frame_delay;
      armed_before <= menu_armed;
      data_before <= in_data_q;
      valid_before <= in_valid_q;
      sof_before <= in_sof_q;
    end
  end

  // Expect the send rule against the last crossing sent
  assign start_due   = cycle - 1 + longint'(delay_before);
  assign expect_send = !any_sent || start_due >= last_due + longint'(GL_BEATS);
  always_comb begin
    head = '{due: -100, bcid: '0, first: 1'b0};
    if (sent_q.size() != 0) begin
      head = sent_q[0];
    end
  end
  assign expect_start = sent_q.size() != 0 && cycle == head.due + 2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_sent <= 1'b0;
      last_due <= 0;
      sent_q.delete();
    end else begin
      if (tm_start && expect_send) begin
        any_sent <= 1'b1;
        last_due <= start_due;
        sent_q.push_back('{due: start_due, bcid: tm_bcid, first: menu_started});
      end
      if (expect_start) begin
        void'(sent_q.pop_front());
      end
    end
  end

  a_skip_rule :
  assert property (@(posedge clk) disable iff (!rst_n) skipped == (tm_start && !expect_send))
  else $error("skip pulse %0b does not follow the send rule", $sampled(skipped));

  a_sent_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    tm_start && !skipped && any_sent |-> start_due >= last_due + longint'(GL_BEATS))
  else
    $error(
        "crossing sent with E %0d under 10 cycles after %0d",
        $sampled(
            start_due
        ),
        $sampled(
            last_due
        )
    );

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push && !queue_pop |-> int'(queue_fill) < GL_QUEUE_DEPTH)
  else $error("crossing queue overflows");

  // Check the menu switch handshake
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_open <= 1'b1;
    end else if (menu_started) begin
      switch_open <= 1'b0;
    end else if (!menu_armed) begin
      switch_open <= 1'b1;
    end
  end

  // Expect the first crossing of a switch at crossing ID 0, or the next one sent after a skip
  assign expect_menu_start = tm_start && expect_send
      && (switch_pending || (armed_before && switch_open && tm_bcid_locked && tm_bcid == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_pending <= 1'b0;
    end else if (tm_start) begin
      switch_pending <= !expect_send
          && (switch_pending || (armed_before && switch_open && tm_bcid_locked && tm_bcid == '0));
    end
  end

  a_first_rule :
  assert property (@(posedge clk) disable iff (!rst_n) menu_started == expect_menu_start)
  else
    $error(
        "menu_started %0b, the switch rule gives %0b",
        $sampled(
            menu_started
        ),
        $sampled(
            expect_menu_start
        )
    );

  // Expect the crossing start in E + 2
  a_start_time :
  assert property (@(posedge clk) disable iff (!rst_n) xing_start == expect_start)
  else
    $error(
        "xing.start %0b at cycle %0d, expected %0b",
        $sampled(
            xing_start
        ),
        $sampled(
            cycle
        ),
        $sampled(
            expect_start
        )
    );

  a_start_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    xing_start |-> xing_bcid == head.bcid && xing_first == head.first && xing_start_tag == next_tag)
  else $error("xing.start fields differ from the crossing sent");

  // Expect the taking rules on the input flops of cycle E + 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      menu_inst_id <= '0;
      next_tag <= '0;
    end else if (xing_start) begin
      next_tag <= next_tag == GL_TAG_W'(GL_TAGS - 1) ? '0 : next_tag + 1'b1;
      if (xing_first) begin
        menu_inst_id <= shadow_inst_menu_id;
      end
    end
  end

  assign crossing_menu_id = head.first ? shadow_inst_menu_id : menu_inst_id;

  always_comb begin
    for (int i = 0; i < GL_INPUTS; i++) begin
      expect_absent[i] = !(valid_before[i] && sof_before[i]
          && data_before[i][11:0] == head.bcid
          && data_before[i][56]
          && data_before[i][14:12] == 3'(i)
          && data_before[i][31:16] == crossing_menu_id);
    end
  end

  // The copy that the unit read for the crossing must hold its menu's ID
  a_menu_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    xing_start |-> (xing_new_menu ? shadow_inst_menu_id : active_inst_menu_id) == crossing_menu_id)
  else $error("crossing read the %s menu, whose INST_MENU_ID is not its menu's",
              $sampled(xing_new_menu) ? "shadow" : "active");

  a_new_menu_of_first :
  assert property (@(posedge clk) disable iff (!rst_n) xing_start && xing_first |-> xing_new_menu)
  else $error("first crossing of a switch not marked new");

  a_beat_new_menu :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat_index == '0 |-> beat_new_menu == xing_new_menu)
  else $error("beat 0 and xing.start disagree on the new menu mark");

  a_taking_rule :
  assert property (@(posedge clk) disable iff (!rst_n) xing_start |-> xing_absent == expect_absent)
  else
    $error("absent mask %b, taking rules give %b", $sampled(xing_absent), $sampled(expect_absent));

  // Expect the cut rule and the used beats
  always_comb begin
    for (int i = 0; i < GL_INPUTS; i++) begin
      if (beat_index == '0) begin
        expect_used[i] = !xing_absent[i];
      end else begin
        expect_used[i] = used[i] && valid_before[i] && !sof_before[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
      absent_seen <= '0;
      end_pending <= 1'b0;
      end_missed <= '0;
      end_cut <= '0;
      end_tag <= '0;
    end else begin
      end_pending <= 1'b0;
      if (beat_valid) begin
        used <= expect_used;
        if (beat_index == '0) begin
          absent_seen <= xing_absent;
        end
        if (beat_index == LAST_BEAT) begin
          end_pending <= 1'b1;
          end_missed <= ~expect_used;
          end_cut <= ~expect_used & ~absent_seen;
          end_tag <= beat_tag;
        end
      end
    end
  end

  always_comb begin
    data_match = 1'b1;
    for (int i = 0; i < GL_INPUTS; i++) begin
      if (beat_data[i] != (expect_used[i] ? data_before[i] : '0)) begin
        data_match = 1'b0;
      end
    end
  end

  a_beat_data :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> data_match)
  else $error("beat %0d data differs from the used input beats", $sampled(beat_index));

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_valid |-> beat_data == '0)
  else $error("beat data not zero between crossings");

  a_beat_with_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat_index == '0 |-> xing_start && beat_tag == xing_start_tag
        && beat_first == xing_first)
  else $error("beat 0 without its xing.start");

  // Take the sampled reset into the antecedent, because a reset of one cycle driven at the clock
  // edge has already risen again when the attempt in its cycle starts.
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && beat_valid && beat_index != LAST_BEAT |=> beat_valid && beat_index == $past(
      beat_index
  ) + 1'b1 && $stable(
      beat_tag
  ) && $stable(
      beat_first
  ))
  else $error("beats of a crossing not contiguous");

  a_beat_start :
  assert property (@(posedge clk) disable iff (!rst_n) xing_start |-> beat_valid && beat_index == '0)
  else $error("xing.start without beat 0");

  a_done_time :
  assert property (@(posedge clk) disable iff (!rst_n) xing_done == end_pending)
  else $error("xing.done %0b, expected %0b", $sampled(xing_done), $sampled(end_pending));

  a_done_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    xing_done |-> xing_cut == end_cut && xing_done_tag == end_tag)
  else $error("cut mask %b, cut rule gives %b", $sampled(xing_cut), $sampled(end_cut));

  a_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
    missed == (beat_valid && beat_index == LAST_BEAT ? ~expect_used : '0))
  else $error("missed pulses %b in the wrong cycle or for the wrong inputs", $sampled(missed));

  // Cover every input absent and cut, a skip and a new menu
  for (genvar i = 0; i < GL_INPUTS; i++) begin : g_cover
    c_absent :
    cover property (@(posedge clk) disable iff (!rst_n) xing_start && xing_absent[i]);

    c_cut :
    cover property (@(posedge clk) disable iff (!rst_n) xing_done && xing_cut[i]);
  end

  c_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) skipped);

  c_first :
  cover property (@(posedge clk) disable iff (!rst_n) xing_start && xing_first);

endmodule

bind ery_gl_input ery_gl_input_chk u_gl_input_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tm_start(tm_start),
    .tm_bcid(tm_bcid),
    .tm_bcid_locked(tm_bcid_locked),
    .frame_delay(ctrl.frame_delay),
    .menu_armed(ctrl.menu_armed),
    .menu_started(ctrl.menu_started),
    .skipped(ctrl.skipped),
    .missed(ctrl.missed),
    .shadow_inst_menu_id(menu.shadow.inst_menu_id),
    .active_inst_menu_id(menu.active.inst_menu_id),
    .in_valid_q(in_valid_q),
    .in_sof_q(in_sof_q),
    .in_data_q(in_data_q),
    .queue_push(send),
    .queue_pop(take),
    .queue_fill(fill_q),
    .beat_valid(beats.valid),
    .beat_index(beats.beat),
    .beat_tag(beats.tag),
    .beat_first(beats.first),
    .beat_new_menu(beats.new_menu),
    .beat_data(beats.data),
    .xing_start(xing.start),
    .xing_start_tag(xing.start_tag),
    .xing_bcid(xing.bcid),
    .xing_first(xing.first),
    .xing_new_menu(xing.new_menu),
    .xing_absent(xing.absent),
    .xing_done(xing.done),
    .xing_done_tag(xing.done_tag),
    .xing_cut(xing.cut)
);
