// Crossing queue proof of the global input

module fv_gl_input
  import ery_pkg::*;
  import ery_gl_pkg::*;
(
    input logic                     clk,
    input logic                     bx_strobe,
    input logic                     bc0,
    input logic                     resync,
    input logic                     menu_armed,
    input logic [       BCID_W-1:0] orbit_length,
    input logic [FRAME_DELAY_W-1:0] frame_delay
);

  localparam int PTR_W = $clog2(GL_QUEUE_DEPTH);

  logic rst_n = 1'b0;
  logic [GL_QUEUE_DEPTH-1:0][FRAME_DELAY_W-1:0] ahead;

  ery_gl_menu_if menu ();
  ery_gl_ctrl_if ctrl ();
  ery_gl_beat_if beats ();
  ery_gl_xing_if xing ();

  // Leave the settings free within their legal ranges
  assign ctrl.orbit_length = orbit_length;
  assign ctrl.frame_delay = frame_delay;
  assign ctrl.resync = resync;
  assign ctrl.menu_armed = menu_armed;
  assign menu.shadow = '0;
  assign menu.active = '0;
  assign menu.load = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (rst_n) begin
      assume (frame_delay >= FRAME_DELAY_MIN && frame_delay <= FRAME_DELAY_MAX);
      assume (orbit_length >= ORBIT_LENGTH_MIN);
    end
  end

  ery_gl_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .bc0(bc0),
      .in_valid('0),
      .in_sof('0),
      .in_data('0),
      .ctrl(ctrl),
      .menu(menu),
      .beats(beats),
      .xing(xing)
  );

  // Find how far ahead each queued crossing is due
  always_comb begin
    for (int k = 0; k < GL_QUEUE_DEPTH; k++) begin
      ahead[k] = u_input.queue_q[PTR_W'(u_input.head_q+PTR_W'(k))].due - u_input.now_q;
    end
  end

  // Check the queue: room for every sent crossing, each due within FRAME_DELAY_MAX cycles and
  // at least 10 cycles after the one before. The wait counter and pointer relations make the
  // set inductive.
  always_comb begin
    if (rst_n) begin
      assert (u_input.fill_q <= GL_QUEUE_DEPTH);
      assert (!(u_input.send && !u_input.take && u_input.fill_q == GL_QUEUE_DEPTH));
      assert (u_input.tail_q == PTR_W'(u_input.head_q + PTR_W'(u_input.fill_q)));
      assert (u_input.delay_q >= FRAME_DELAY_MIN && u_input.delay_q <= FRAME_DELAY_MAX);
      if (u_input.fill_q == '0) begin
        assert (u_input.wait_q <= GL_BEATS);
      end
      for (int k = 0; k < GL_QUEUE_DEPTH; k++) begin
        if (k < int'(u_input.fill_q)) begin
          assert (ahead[k] <= FRAME_DELAY_MAX);
          if (k > 0) begin
            assert (int'(ahead[k]) >= int'(ahead[k-1]) + GL_BEATS);
          end
          if (k == int'(u_input.fill_q) - 1) begin
            assert (int'(u_input.wait_q) == int'(ahead[k]) + GL_BEATS);
          end
        end
      end
    end
  end

  // Cover a queue of two crossings
  always_comb begin
    if (rst_n) begin
      cover (u_input.fill_q == 2);
    end
  end

endmodule
