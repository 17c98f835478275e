// Global stage cover points

module ery_l1global_cov
  import ery_pkg::*;
  import ery_gl_pkg::*;
  import ery_gl_regs_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  gl_sof,
    input logic                  gl_request,
    input logic [ GL_BEAT_W-1:0] gl_data,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  trig_valid,
    input logic [  GL_CONDS-1:0] passed,
    input logic [  GL_CONDS-1:0] accepted,
    input logic                  xing_start,
    input logic [ GL_INPUTS-1:0] absent,
    input logic                  xing_done,
    input logic [ GL_INPUTS-1:0] cut,
    input gl_menu_t              shadow
);

  localparam int FIRST_BIT = 13;

  logic                                    write_done;
  logic                                    arm_write;
  logic                                    shadow_write;
  logic                                    delay_write;
  logic                                    switching;
  logic                                    shadow_changed;
  logic                                    steady;
  logic [FRAME_DELAY_W-1:0]                frame_delay;
  logic [COND_TYPES-1:0][GL_CONDS-1:0]     of_type;
  logic [GL_CONDS-1:0]                     prescale_zero;
  logic [GL_CONDS-1:0]                     prescale_one;
  logic [GL_CONDS-1:0]                     prescale_many;

  // Accepted register writes
  assign write_done = psel && penable && pready && pwrite && !pslverr;
  assign arm_write = write_done && paddr == APB_ADDR_W'(GL_REG_CTRL) && pwdata[GL_CTRL_MENU_ARM];
  assign shadow_write = write_done && paddr >= APB_ADDR_W'(GL_MENU_FIRST)
      && paddr <= APB_ADDR_W'(GL_MENU_LAST);
  assign delay_write = write_done && paddr == APB_ADDR_W'(GL_REG_FRAME_DELAY);

  // Track when the shadow menu equals the active one: from the first frame of a switch until the
  // next shadow write. A switch in progress or a changed shadow leaves the conditions unknown here,
  // so their cover points wait.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switching <= 1'b0;
      shadow_changed <= 1'b0;
      frame_delay <= FRAME_DELAY_W'(FRAME_DELAY_RESET);
    end else begin
      if (arm_write) begin
        switching <= 1'b1;
        shadow_changed <= 1'b0;
      end else if (gl_sof && gl_data[FIRST_BIT]) begin
        switching <= 1'b0;
      end
      if (shadow_write) shadow_changed <= 1'b1;
      if (delay_write) frame_delay <= pwdata[FRAME_DELAY_W-1:0];
    end
  end

  assign steady = !switching && !shadow_changed;

  // Conditions of the menu by type and prescale
  always_comb begin
    for (int k = 0; k < GL_CONDS; k++) begin
      for (int t = 0; t < COND_TYPES; t++) begin
        of_type[t][k] = shadow.cond[k].cfg.enable && shadow.cond[k].cfg.kind == cond_type_e'(t);
      end
      prescale_zero[k] = shadow.cond[k].cfg.enable && shadow.cond[k].prescale == '0;
      prescale_one[k] = shadow.cond[k].cfg.enable && shadow.cond[k].prescale == PRESCALE_W'(1);
      prescale_many[k] = shadow.cond[k].cfg.enable && shadow.cond[k].prescale > PRESCALE_W'(1);
    end
  end

  // Each condition type passing and failing
  for (genvar t = 0; t < COND_TYPES; t++) begin : g_type
    int type_passes_hits = 0;
    int type_fails_hits = 0;

    type_passes :
    cover property (@(posedge clk) disable iff (!rst_n)
        trig_valid && steady && (passed & of_type[t]) != '0) type_passes_hits++;
    type_fails :
    cover property (@(posedge clk) disable iff (!rst_n)
        trig_valid && steady && (~passed & of_type[t]) != '0) type_fails_hits++;

    final $display("cover: type %0d passes %0d, fails %0d", t, type_passes_hits, type_fails_hits);
  end

  // Each input absent and cut
  for (genvar i = 0; i < GL_INPUTS; i++) begin : g_input
    int input_absent_hits = 0;
    int input_cut_hits = 0;

    input_absent :
    cover property (@(posedge clk) disable iff (!rst_n)
        xing_start && absent[i]) input_absent_hits++;
    input_cut :
    cover property (@(posedge clk) disable iff (!rst_n)
        xing_done && cut[i]) input_cut_hits++;

    final $display("cover: input %0d absent %0d, cut %0d", i, input_absent_hits, input_cut_hits);
  end

  // Prescale edges
  int prescale_zero_pass_hits = 0;
  int prescale_one_pass_hits = 0;
  int prescale_many_accept_hits = 0;
  int pass_without_accept_hits = 0;

  prescale_zero_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      trig_valid && steady && (passed & prescale_zero) != '0) prescale_zero_pass_hits++;
  prescale_one_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      trig_valid && steady && (passed & prescale_one) != '0) prescale_one_pass_hits++;
  prescale_many_accept :
  cover property (@(posedge clk) disable iff (!rst_n)
      trig_valid && steady && (accepted & prescale_many) != '0) prescale_many_accept_hits++;
  pass_without_accept :
  cover property (@(posedge clk) disable iff (!rst_n)
      trig_valid && (passed & ~accepted) != '0) pass_without_accept_hits++;

  // A FRAME_DELAY change, the only way under steady strobes to skip a crossing
  int frame_delay_change_hits = 0;

  frame_delay_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      delay_write && pwdata[FRAME_DELAY_W-1:0] != frame_delay) frame_delay_change_hits++;

  // Requests
  int frame_with_request_hits = 0;
  int frame_without_request_hits = 0;
  int first_frame_of_menu_hits = 0;

  frame_with_request :
  cover property (@(posedge clk) disable iff (!rst_n) gl_sof && gl_request) frame_with_request_hits++;
  frame_without_request :
  cover property (@(posedge clk) disable iff (!rst_n)
      gl_sof && !gl_request) frame_without_request_hits++;
  first_frame_of_menu :
  cover property (@(posedge clk) disable iff (!rst_n)
      gl_sof && gl_data[FIRST_BIT]) first_frame_of_menu_hits++;


  // Report the hits, because the simulator keeps no cover count
  final begin
    $display("cover: prescale 0 with a pass %0d, prescale 1 with a pass %0d, accept with prescale above 1 %0d, pass without accept %0d",
             prescale_zero_pass_hits, prescale_one_pass_hits, prescale_many_accept_hits,
             pass_without_accept_hits);
    $display("cover: FRAME_DELAY changes %0d", frame_delay_change_hits);
    $display("cover: frames with a request %0d, without %0d, first of a menu %0d",
             frame_with_request_hits, frame_without_request_hits, first_frame_of_menu_hits);
  end

endmodule

bind ery_l1global ery_l1global_cov u_l1global_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .gl_sof    (gl_sof),
    .gl_request(gl_request),
    .gl_data   (gl_data),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .trig_valid(trig.valid),
    .passed    (trig.passed),
    .accepted  (trig.accepted),
    .xing_start(xing.start),
    .absent    (xing.absent),
    .xing_done (xing.done),
    .cut       (xing.cut),
    .shadow    (menu.shadow)
);
