// Netlist reset from unknown state

module ery_reset_x_tb;
  import ery_pkg::*;
  import ery_regs_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 400;
  localparam int WATCHDOG_CYCLES = RESET_CYCLES + RUN_CYCLES + 100;
  localparam int CONTROLS = 11;

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  logic   [INSTANCE_W-1:0]             instance_id = '0;
  logic                                bx_strobe = 1'b0;
  logic                                bc0 = 1'b0;
  logic   [ NUM_LINKS-1:0]             link_valid = '0;
  logic   [ NUM_LINKS-1:0]             link_start = '0;
  logic   [ NUM_LINKS-1:0][LINK_W-1:0] link_data = '0;
  logic                                trig_valid;
  logic                                trig_sof;
  logic   [    TRIG_W-1:0]             trig_data;
  logic                                l1a = 1'b0;
  logic                                busy;
  logic                                m_axis_tvalid;
  logic                                m_axis_tready = 1'b1;
  logic   [    AXIS_W-1:0]             m_axis_tdata;
  logic                                m_axis_tlast;
  logic                                psel = 1'b0;
  logic                                penable = 1'b0;
  logic                                pwrite = 1'b0;
  logic   [APB_ADDR_W-1:0]             paddr = '0;
  logic   [APB_DATA_W-1:0]             pwdata = '0;
  logic   [APB_STRB_W-1:0]             pstrb = '0;
  logic   [           2:0]             pprot = '0;
  logic   [APB_DATA_W-1:0]             prdata;
  logic                                pready;
  logic                                pslverr;
  logic   [      NB_W-1:0]             nb_low_out;
  logic   [      NB_W-1:0]             nb_high_out;
  logic   [      NB_W-1:0]             nb_low_in = '0;
  logic   [      NB_W-1:0]             nb_high_in = '0;

  int cycle = 0;
  int errors = 0;
  logic [CONTROLS-1:0] controls;
  logic [CONTROLS-1:0] controls_in_reset;

  ery_l1calo u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .instance_id  (instance_id),
      .bx_strobe    (bx_strobe),
      .bc0          (bc0),
      .link_valid   (link_valid),
      .link_start   (link_start),
      .link_data    (link_data),
      .trig_valid   (trig_valid),
      .trig_sof     (trig_sof),
      .trig_data    (trig_data),
      .nb_low_out   (nb_low_out),
      .nb_high_out  (nb_high_out),
      .nb_low_in    (nb_low_in),
      .nb_high_in   (nb_high_in),
      .l1a          (l1a),
      .busy         (busy),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  // The valid and kind bits of the neighbour words are controls as well
  assign controls = {
    nb_low_out[1:0], nb_high_out[1:0], trig_valid, trig_sof, m_axis_tvalid, m_axis_tlast, pready,
    pslverr, busy
  };

  // Reset values of the controls, busy alone high
  assign controls_in_reset = CONTROLS'(1);

  always #1.25 clk = ~clk;

  // Count cycles and stop a run that hangs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Strobe every crossing, with bc0 on the first
  task automatic drive_strobes(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      bx_strobe = (i % XING_CYCLES) == 0;
      bc0 = i == 0;
    end
  endtask

  initial begin
    $display("reset_x: netlist starts from unknown state, reset held %0d cycles", RESET_CYCLES);

    // Check the controls at their reset values after the first edge in reset
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #0.5;
      if (controls !== controls_in_reset) begin
        $error("reset_x: cycle %0d in reset, controls %b, expected %b", cycle, controls,
               controls_in_reset);
        errors++;
      end
    end
    $display("reset_x: reset values checked over %0d cycles", RESET_CYCLES);

    // Release reset and run idle crossings
    @(negedge clk);
    rst_n = 1'b1;
    fork
      drive_strobes(RUN_CYCLES);
      repeat (RUN_CYCLES) begin
        @(posedge clk);
        #0.5;
        if ($isunknown(controls)) begin
          $error("reset_x: cycle %0d after reset, unknown control in %b", cycle, controls);
          errors++;
        end
      end
    join
    $display("reset_x: controls known over %0d cycles after reset", RUN_CYCLES);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("reset_x: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
