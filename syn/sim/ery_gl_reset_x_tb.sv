// Global netlist reset from unknown state

module ery_gl_reset_x_tb;
  import ery_pkg::*;
  import ery_gl_pkg::*;
  import ery_gl_regs_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 400;
  localparam int APB_WAIT_LIMIT = 32;
  localparam int WATCHDOG_CYCLES = RESET_CYCLES + RUN_CYCLES + 200;
  localparam int CONTROLS = 5;

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic                                 bx_strobe = 1'b0;
  logic                                 bc0 = 1'b0;
  logic   [GL_INPUTS-1:0]               in_valid = '0;
  logic   [GL_INPUTS-1:0]               in_sof = '0;
  logic   [GL_INPUTS-1:0][GL_BEAT_W-1:0] in_data = '0;
  logic                                 gl_valid;
  logic                                 gl_sof;
  logic   [GL_BEAT_W-1:0]               gl_data;
  logic                                 gl_request;
  logic                                 psel = 1'b0;
  logic                                 penable = 1'b0;
  logic                                 pwrite = 1'b0;
  logic   [APB_ADDR_W-1:0]              paddr = '0;
  logic   [APB_DATA_W-1:0]              pwdata = '0;
  logic   [APB_STRB_W-1:0]              pstrb = '0;
  logic   [           2:0]              pprot = '0;
  logic   [APB_DATA_W-1:0]              prdata;
  logic                                 pready;
  logic                                 pslverr;

  int cycle = 0;
  int errors = 0;
  int frames = 0;
  int transfers = 0;
  logic [CONTROLS-1:0] controls;

  ery_l1global u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .bx_strobe (bx_strobe),
      .bc0       (bc0),
      .in_valid  (in_valid),
      .in_sof    (in_sof),
      .in_data   (in_data),
      .gl_valid  (gl_valid),
      .gl_sof    (gl_sof),
      .gl_data   (gl_data),
      .gl_request(gl_request),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr)
  );

  assign controls = {gl_valid, gl_sof, gl_request, pready, pslverr};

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

  // Read one register and wait for its answer
  task automatic apb_read(input logic [APB_ADDR_W-1:0] address);
    int waits = 0;
    @(negedge clk);
    psel = 1'b1;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    while (pready !== 1'b1) begin
      if (++waits > APB_WAIT_LIMIT) begin
        $error("reset_x: read of 0x%04h not answered in %0d cycles", address, APB_WAIT_LIMIT);
        errors++;
        break;
      end
      @(negedge clk);
    end
    if ($isunknown(prdata)) begin
      $error("reset_x: read of 0x%04h returned unknown bits %h", address, prdata);
      errors++;
    end
    transfers++;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Read the identity, status and a counter while frames go out
  task automatic drive_reads(input int cycles);
    repeat (cycles / 4) @(negedge clk);
    apb_read(GL_REG_IDENT);
    apb_read(GL_REG_STATUS);
    apb_read(GL_REG_FRAMES_SKIPPED);
  endtask

  // Watch the controls, and the frame bus while no beat is valid
  task automatic watch_outputs(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(controls)) begin
        $error("reset_x: cycle %0d after reset, unknown control in %b", cycle, controls);
        errors++;
      end
      if (gl_valid === 1'b0 && gl_data !== '0) begin
        $error("reset_x: cycle %0d, gl_data %h while gl_valid is low", cycle, gl_data);
        errors++;
      end
      frames += gl_sof === 1'b1;
    end
  endtask

  initial begin
    $display("reset_x: global netlist starts from unknown state, reset held %0d cycles",
             RESET_CYCLES);

    // Check every output low from the first edge in reset
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #0.5;
      if (controls !== '0 || gl_data !== '0 || prdata !== '0) begin
        $error("reset_x: cycle %0d in reset, controls %b, gl_data %h, prdata %h", cycle,
               controls, gl_data, prdata);
        errors++;
      end
    end
    $display("reset_x: outputs low over %0d cycles in reset", RESET_CYCLES);

    // Release reset and run crossings with every input idle
    @(negedge clk);
    rst_n = 1'b1;
    fork
      drive_strobes(RUN_CYCLES);
      drive_reads(RUN_CYCLES);
      watch_outputs(RUN_CYCLES);
    join
    $display("reset_x: controls known over %0d cycles after reset, %0d frames started, %0d reads",
             RUN_CYCLES, frames, transfers);

    // Expect the frames of the crossings with every input absent
    if (frames == 0) begin
      $error("reset_x: no global frame started in %0d cycles", RUN_CYCLES);
      errors++;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("reset_x: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
