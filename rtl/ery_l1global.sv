// Erinys-JET global stage

module ery_l1global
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

    // Global frame
    output logic                 gl_valid,
    output logic                 gl_sof,
    output logic [GL_BEAT_W-1:0] gl_data,
    output logic                 gl_request,

    // Configuration
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  // Unit connections
  ery_gl_menu_if menu ();
  ery_gl_ctrl_if ctrl ();
  ery_gl_beat_if beats ();
  ery_gl_xing_if xing ();
  ery_gl_list_if lists ();
  ery_gl_sum_if sums ();
  ery_gl_trig_if trig ();
  ery_gl_count_if counts ();

  // Inputs and crossing timing
  ery_gl_input u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .bx_strobe(bx_strobe),
      .bc0      (bc0),
      .in_valid (in_valid),
      .in_sof   (in_sof),
      .in_data  (in_data),
      .ctrl     (ctrl),
      .menu     (menu),
      .beats    (beats),
      .xing     (xing)
  );

  // Ring-wide lists
  ery_gl_sort u_sort (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu),
      .beats(beats),
      .lists(lists)
  );

  // Ring sums and missing energy
  ery_gl_sums u_sums (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu),
      .beats(beats),
      .lists(lists),
      .sums (sums)
  );

  // Conditions and prescales
  ery_gl_decide u_decide (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu),
      .lists(lists),
      .sums (sums),
      .trig (trig)
  );

  // Global frame
  ery_gl_frame u_frame (
      .clk       (clk),
      .rst_n     (rst_n),
      .menu      (menu),
      .xing      (xing),
      .lists     (lists),
      .sums      (sums),
      .trig      (trig),
      .counts    (counts),
      .gl_valid  (gl_valid),
      .gl_sof    (gl_sof),
      .gl_data   (gl_data),
      .gl_request(gl_request)
  );

  // Registers
  ery_gl_regs u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .menu   (menu),
      .ctrl   (ctrl),
      .counts (counts)
  );

endmodule
