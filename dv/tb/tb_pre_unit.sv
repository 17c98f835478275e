// Preprocessor with its drivers and link checkers

module tb_pre_unit
  import ery_pkg::*;
  import ery_pre_pkg::*;
  import tb_vector_pkg::*;
  import tb_pre_pkg::*;
#(
    parameter string TAG = "tb",
    parameter longint PROGRESS_EVERY = 20000
) (
    input  logic              clk,
    input  longint            cycle,
    output logic              rst_n,
    output logic              bx_strobe,
    output logic              bc0,
    output logic              core_valid,
    output logic              core_start,
    output logic [LINK_W-1:0] core_data,
    output logic              halo_valid,
    output logic              halo_start,
    output logic [LINK_W-1:0] halo_data
);

  logic                  adc_valid;
  logic                  adc_sof;
  logic [ADC_W-1:0]      adc_data;
  logic                  adc_error;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_STRB_W-1:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  string                 case_dir;
  string                 case_name = "-";
  longint                end_cycle = 0;
  longint                apb_last = 0;
  bit                    loaded = 0;
  int                    errors = 0;
  longint                reset_cycles_checked = 0;

  tb_pre_adc u_adc (
      .clk      (clk),
      .cycle    (cycle),
      .rst_n    (rst_n),
      .bx_strobe(bx_strobe),
      .bc0      (bc0),
      .adc_valid(adc_valid),
      .adc_sof  (adc_sof),
      .adc_data (adc_data),
      .adc_error(adc_error)
  );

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

  tb_apb_master u_apb (
      .clk    (clk),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  tb_pre_link_chk #(
      .NAME("core")
  ) u_core (
      .clk  (clk),
      .cycle(cycle),
      .valid(core_valid),
      .start(core_start),
      .data (core_data)
  );

  tb_pre_link_chk #(
      .NAME("halo")
  ) u_halo (
      .clk  (clk),
      .cycle(cycle),
      .valid(halo_valid),
      .start(halo_start),
      .data (halo_data)
  );

  function automatic void fail(input string text);
    errors++;
    $error("%s: %s", TAG, text);
  endfunction

  // Read stim.txt into the drivers and the APB queue
  task automatic load_stimulus(output bit ok);
    int               fd;
    string            text;
    int               count;
    int               line_number;
    longint           at;
    longint           length;
    string            word;
    int               flag;
    int               valid;
    int               sof;
    int               error;
    logic [ADC_W-1:0] data;
    logic [15:0]      addr;
    logic [31:0]      value;
    logic [31:0]      extra;
    ok = 0;
    fd = $fopen({case_dir, "/stim.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s/stim.txt", case_dir));
      return;
    end
    line_number = 0;
    while ($fgets(text, fd) != 0) begin
      line_number++;
      if (is_blank(text)) continue;
      case (text[0])
        "P": begin
          count = $sscanf(text, "P %s %d", word, at);
          if (count != 2 || word != "end") fail($sformatf("stim.txt line %0d: bad P line", line_number));
          else end_cycle = at;
        end
        "Z": begin
          count = $sscanf(text, "Z %d %d", at, length);
          if (count != 2 || length < 1) fail($sformatf("stim.txt line %0d: bad Z line", line_number));
          else u_adc.add_reset(at, length);
        end
        "S": begin
          count = $sscanf(text, "S %d %d", at, flag);
          if (count != 2 || flag > 1) fail($sformatf("stim.txt line %0d: bad S line", line_number));
          else u_adc.add_strobe(at, flag[0]);
        end
        "A": begin
          count = $sscanf(text, "A %d %d %d %d %h", at, valid, sof, error, data);
          if (count != 5) fail($sformatf("stim.txt line %0d: bad A line", line_number));
          else u_adc.add_beat(at, valid[0], sof[0], error[0], data);
        end
        "W": begin
          count = $sscanf(text, "W %d %h %h %h %d", at, addr, value, extra, error);
          if (count != 5) begin
            fail($sformatf("stim.txt line %0d: bad W line", line_number));
          end else begin
            u_apb.post_write(addr, value, extra[APB_STRB_W-1:0], error[0], at);
            u_apb.pin_last();
            apb_last = at;
          end
        end
        "R": begin
          count = $sscanf(text, "R %d %h %h %h %d", at, addr, value, extra, error);
          if (count != 5) begin
            fail($sformatf("stim.txt line %0d: bad R line", line_number));
          end else begin
            u_apb.post_read(addr, value, extra, error[0], at);
            u_apb.pin_last();
            apb_last = at;
          end
        end
        "E": begin
          count = $sscanf(text, "E %d %h %h %h %d", at, addr, value, extra, error);
          if (count != 5) begin
            fail($sformatf("stim.txt line %0d: bad E line", line_number));
          end else begin
            u_apb.post_read_either(addr, value, extra, '1, error[0], at);
            u_apb.pin_last();
            apb_last = at;
          end
        end
        default: fail($sformatf("stim.txt line %0d: unknown line %s", line_number, text));
      endcase
    end
    $fclose(fd);
    ok = errors == 0;
  endtask

  // Read expect.txt into both link checkers
  task automatic load_expected(output bit ok);
    int                        fd;
    string                     text;
    int                        count;
    int                        line_number;
    longint                    at;
    int                        link;
    int                        start;
    logic [LINK_W-1:0]         value;
    string                     word;
    pre_frame_t                frame;
    ok = 0;
    fd = $fopen({case_dir, "/expect.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s/expect.txt", case_dir));
      return;
    end
    line_number = 0;
    while ($fgets(text, fd) != 0) begin
      line_number++;
      if (is_blank(text)) continue;
      case (text[0])
        "P": begin
          count = $sscanf(text, "P %s %s", word, case_name);
          if (count != 2 || word != "case") fail($sformatf("expect.txt line %0d: bad P line", line_number));
        end
        "X": begin
          count = $sscanf(text, "X %d", at);
          if (count != 1) begin
            fail($sformatf("expect.txt line %0d: bad X line", line_number));
          end else begin
            u_core.add_dont_care(at);
            u_halo.add_dont_care(at);
          end
        end
        "F": begin
          count = $sscanf(text, "F %d %d %d %d %d %d %s", frame.header, link, frame.crossing, frame.bcid,
                          frame.beat7, frame.length, frame.settings);
          if (count != 7 || link > 1) fail($sformatf("expect.txt line %0d: bad F line", line_number));
          else if (link == 0) u_core.add_frame(frame);
          else u_halo.add_frame(frame);
        end
        "L": begin
          count = $sscanf(text, "L %d %d %d %h", at, link, start, value);
          if (count != 4 || link > 1) fail($sformatf("expect.txt line %0d: bad L line", line_number));
          else if (link == 0) u_core.add_word(at, start[0], value);
          else u_halo.add_word(at, start[0], value);
        end
        default: fail($sformatf("expect.txt line %0d: unknown line %s", line_number, text));
      endcase
    end
    $fclose(fd);
    ok = errors == 0;
  endtask

  // Hold the APB outputs low in reset, after the cycle in which it starts
  always @(posedge clk) begin
    if (loaded && cycle <= end_cycle && cycle > 0 && u_adc.in_reset(cycle) && u_adc.in_reset(cycle - 1)) begin
      if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0) begin
        fail($sformatf(
             "MISMATCH case=%s cycle=%0d crossing=- link=apb word=- expected=idle actual=pready%b,pslverr%b,prdata%08h settings=-",
             case_name, cycle, pready, pslverr, prdata));
      end
      reset_cycles_checked++;
    end
    if (loaded && cycle % PROGRESS_EVERY == 0 && cycle <= end_cycle)
      $display("%s: cycle %0d of %0d, %0d core and %0d halo frames seen", TAG, cycle, end_cycle,
               u_core.frames_seen, u_halo.frames_seen);
  end

  // Load a case folder and arm the checkers
  task automatic load(input string folder, output bit ok);
    case_dir = folder;
    load_stimulus(ok);
    if (ok) load_expected(ok);
    $display("%s: %s: %0d cycles, %0d core and %0d halo frames expected", TAG, case_dir, end_cycle,
             u_core.frames.size(), u_halo.frames.size());
    if (end_cycle <= 0) fail("stim.txt gives no end cycle");
    if (!ok || errors != 0) begin
      ok = 0;
      return;
    end
    u_core.case_name = case_name;
    u_halo.case_name = case_name;
    u_core.end_cycle = end_cycle;
    u_halo.end_cycle = end_cycle;
    u_core.enabled = 1;
    u_halo.enabled = 1;
    loaded = 1;
  endtask

  // Wait for the end of the script and the last transfers
  task automatic drain(input longint margin);
    wait (cycle > end_cycle);
    while (!u_apb.idle()) begin
      @(posedge clk);
      if (cycle > end_cycle + margin) begin
        fail($sformatf("watchdog: APB queue not empty at cycle %0d", cycle));
        break;
      end
    end
    if (apb_last > end_cycle) fail("a transfer starts after the end cycle");
  endtask

  // Print the summary and return every error of the unit
  function automatic int summary();
    u_core.summary();
    u_halo.summary();
    $display("%s: %s: %0d ADC beats and %0d strobes driven, %0d APB writes (%0d refused), %0d reads (%0d of either of two values), %0d reset cycles checked",
             TAG, case_name, u_adc.beats_driven, u_adc.strobes_driven, u_apb.writes, u_apb.refused, u_apb.reads,
             u_apb.either_reads, reset_cycles_checked);
    return errors + u_core.errors + u_halo.errors + u_apb.errors;
  endfunction

endmodule
