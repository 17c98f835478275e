// Preprocessor netlist reset from unknown state

module ery_pre_reset_x_tb;
  import ery_pkg::*;
  import ery_pre_pkg::*;
  import ery_pre_regs_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 400;
  localparam int APB_WAIT_LIMIT = 32;
  localparam int WATCHDOG_CYCLES = RESET_CYCLES + RUN_CYCLES + 200;
  localparam int CONTROLS = 6;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  bx_strobe = 1'b0;
  logic                  bc0 = 1'b0;
  logic                  adc_valid = 1'b0;
  logic                  adc_sof = 1'b0;
  logic [ADC_W-1:0]      adc_data = '0;
  logic                  adc_error = 1'b0;
  logic                  core_valid;
  logic                  core_start;
  logic [LINK_W-1:0]     core_data;
  logic                  halo_valid;
  logic                  halo_start;
  logic [LINK_W-1:0]     halo_data;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_STRB_W-1:0] pstrb = '0;
  logic [           2:0] pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  int cycle = 0;
  int errors = 0;
  int frames = 0;
  int transfers = 0;
  logic [CONTROLS-1:0] controls;

  ery_l1pre u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .bx_strobe (bx_strobe),
      .bc0       (bc0),
      .adc_valid (adc_valid),
      .adc_sof   (adc_sof),
      .adc_data  (adc_data),
      .adc_error (adc_error),
      .core_valid(core_valid),
      .core_start(core_start),
      .core_data (core_data),
      .halo_valid(halo_valid),
      .halo_start(halo_start),
      .halo_data (halo_data),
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

  assign controls = {core_valid, core_start, halo_valid, halo_start, pready, pslverr};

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

  // Read the identity, status, a counter and a spy word while frames go out
  // The spy RAM holds unknown words after reset, and a read before the first capture must
  // still return known data.
  task automatic drive_reads(input int cycles);
    repeat (cycles / 4) @(negedge clk);
    apb_read(PRE_REG_IDENT);
    apb_read(PRE_REG_STATUS);
    apb_read(PRE_REG_MISSING_FRAMES);
    apb_read(PRE_REG_SPY_BASE);
  endtask

  // Watch the controls, and each link's data while its valid is low
  task automatic watch_outputs(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(controls)) begin
        $error("reset_x: cycle %0d after reset, unknown control in %b", cycle, controls);
        errors++;
      end
      if (core_valid === 1'b0 && core_data !== '0) begin
        $error("reset_x: cycle %0d, core_data %h while core_valid is low", cycle, core_data);
        errors++;
      end
      if (halo_valid === 1'b0 && halo_data !== '0) begin
        $error("reset_x: cycle %0d, halo_data %h while halo_valid is low", cycle, halo_data);
        errors++;
      end
      frames += core_start === 1'b1;
    end
  endtask

  initial begin
    $display("reset_x: preprocessor netlist starts from unknown state, reset held %0d cycles",
             RESET_CYCLES);

    // Check every output low from the first edge in reset
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #0.5;
      if (controls !== '0 || core_data !== '0 || halo_data !== '0 || prdata !== '0) begin
        $error("reset_x: cycle %0d in reset, controls %b, core_data %h, halo_data %h, prdata %h",
               cycle, controls, core_data, halo_data, prdata);
        errors++;
      end
    end
    $display("reset_x: outputs low over %0d cycles in reset", RESET_CYCLES);

    // Release reset and run crossings with the ADC port idle
    @(negedge clk);
    rst_n = 1'b1;
    fork
      drive_strobes(RUN_CYCLES);
      drive_reads(RUN_CYCLES);
      watch_outputs(RUN_CYCLES);
    join
    $display("reset_x: controls known over %0d cycles after reset, %0d core frames started, %0d reads",
             RUN_CYCLES, frames, transfers);

    // Expect the frames of the crossings with every ADC frame missing
    if (frames == 0) begin
      $error("reset_x: no core frame started in %0d cycles", RUN_CYCLES);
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
