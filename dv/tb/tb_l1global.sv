// Global stage testbench

module tb_l1global;
  import ery_pkg::*;
  import ery_gl_pkg::*;
  import tb_vector_pkg::*;

  localparam int POWER_ON_RESET = 16;
  localparam longint WATCHDOG_MARGIN = 2000;
  localparam longint WATCHDOG_BACKSTOP = 5_000_000;
  localparam longint PROGRESS_EVERY = 100;
  localparam int REPORT_LIMIT = 60;
  localparam int FRAME_BITS = GL_FRAME_W;

  typedef logic [GL_BEAT_W-1:0] beat_t;
  typedef logic [FRAME_BITS-1:0] frame_t;

  typedef struct {
    logic [GL_INPUTS-1:0] valid;
    logic [GL_INPUTS-1:0] sof;
    int                   ids  [GL_INPUTS];
  } input_cycle_t;

  typedef struct {
    longint cycle;
    longint frame_start;
    longint crossing;
    int     bcid;
    bit     request;
    int     length;
    int     ids[GL_BEATS];
  } frame_line_t;

  typedef struct {
    string name;
    int    lsb;
    int    width;
  } field_t;

  logic                                 clk;
  longint                               cycle;
  logic                                 rst_n;
  logic                                 bx_strobe;
  logic                                 bc0;
  logic   [GL_INPUTS-1:0]               in_valid;
  logic   [GL_INPUTS-1:0]               in_sof;
  logic   [GL_INPUTS-1:0][GL_BEAT_W-1:0] in_data;
  logic                                 gl_valid;
  logic                                 gl_sof;
  logic   [GL_BEAT_W-1:0]               gl_data;
  logic                                 gl_request;
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic   [APB_ADDR_W-1:0]              paddr;
  logic   [APB_DATA_W-1:0]              pwdata;
  logic   [APB_STRB_W-1:0]              pstrb;
  logic   [           2:0]              pprot;
  logic   [APB_DATA_W-1:0]              prdata;
  logic                                 pready;
  logic                                 pslverr;

  tb_clock u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  tb_watchdog #(
      .LIMIT(WATCHDOG_BACKSTOP)
  ) u_backstop (
      .clk(clk)
  );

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

  // Vectors
  beat_t        in_beats     [$];
  beat_t        out_beats    [$];
  input_cycle_t inputs       [longint];
  bit           strobes      [longint];
  longint       reset_first  [$];
  longint       reset_length [$];
  frame_line_t  frames       [$];
  int           frame_at     [longint];
  bit           dont_care    [longint];
  frame_t       frame_mask   [longint];
  field_t       fields       [$];
  string        case_dir;
  longint       end_cycle = 0;
  longint       apb_last = 0;

  // Results
  int           errors = 0;
  int           reported = 0;
  longint       frames_checked = 0;
  longint       frames_partial = 0;
  longint       beats_checked = 0;
  longint       idle_checked = 0;
  longint       masked_frames = 0;
  longint       requests_seen = 0;
  longint       latency_min = 64'h7fff_ffff_ffff_ffff;
  longint       latency_max = -1;
  bit           loaded = 0;
  longint       reset_cycles_checked = 0;
  frame_t       actual_frame;
  bit           frame_bad;

  function automatic void fail(input string text);
    errors++;
    if (reported < REPORT_LIMIT) $error("tb: %s", text);
    else if (reported == REPORT_LIMIT) $error("tb: further mismatches are counted, not printed");
    reported++;
  endfunction

  function automatic bit in_reset(input longint at);
    foreach (reset_first[i]) begin
      if (at >= reset_first[i] && at < reset_first[i] + reset_length[i]) return 1;
    end
    return 0;
  endfunction

  // Name the fields of the global frame
  function automatic void add_field(input string name, input int lsb, input int width);
    fields.push_back('{name: name, lsb: lsb, width: width});
  endfunction

  function automatic void build_fields();
    add_field("crossing ID", 0, 12);
    add_field("ID locked", 12, 1);
    add_field("new menu", 13, 1);
    add_field("request bit", 14, 1);
    add_field("reserved 15", 15, 1);
    add_field("menu ID", 16, 16);
    add_field("absent", 32, 6);
    add_field("reserved 39:38", 38, 2);
    add_field("cut", 40, 6);
    add_field("reserved 47:46", 46, 2);
    add_field("jets sent", 48, 4);
    add_field("e/gamma sent", 52, 4);
    add_field("taus sent", 56, 3);
    add_field("reserved 59", 59, 1);
    add_field("large-radius sent", 60, 3);
    add_field("reserved 63", 63, 1);
    add_field("trigger before prescale", 64, 32);
    add_field("trigger after prescale", 96, 32);
    for (int j = 0; j < GL_JETS; j++) add_field($sformatf("jet slot %0d", j), 128 + 34 * j, 34);
    for (int e = 0; e < GL_EGS; e++) add_field($sformatf("e/gamma slot %0d", e), 536 + 29 * e, 29);
    for (int t = 0; t < GL_TAUS; t++) add_field($sformatf("tau slot %0d", t), 768 + 32 * t, 32);
    for (int l = 0; l < GL_LRJS; l++) add_field($sformatf("large-radius slot %0d", l), 896 + 34 * l, 34);
    add_field("ring ET", 1032, 26);
    add_field("ring ET saturated", 1058, 1);
    add_field("ring HT", 1059, 33);
    add_field("ring HT saturated", 1092, 1);
    add_field("ring Ex", 1093, 27);
    add_field("ring Ex saturated", 1120, 1);
    add_field("ring Ey", 1121, 27);
    add_field("ring Ey saturated", 1148, 1);
    add_field("MET", 1149, 27);
    add_field("MET phi", 1176, 12);
    add_field("MET saturated", 1188, 1);
    add_field("MHT", 1189, 26);
    add_field("MHT phi", 1215, 12);
    add_field("MHT saturated", 1227, 1);
    add_field("anomaly score", 1228, 16);
    add_field("anomaly flag", 1244, 1);
    add_field("reserved 1279:1245", 1245, 35);
  endfunction

  function automatic frame_t expected_frame(input frame_line_t line);
    frame_t value;
    value = '0;
    for (int b = 0; b < GL_BEATS; b++) value[GL_BEAT_W*b+:GL_BEAT_W] = out_beats[line.ids[b]];
    return value;
  endfunction

  // Print one line per field that differs in the beats the frame had
  function automatic void report_frame(input frame_line_t line, input frame_t actual);
    frame_t expected;
    frame_t care;
    frame_t diff;
    logic [63:0] want;
    logic [63:0] got;
    expected = expected_frame(line);
    care = '0;
    for (int b = 0; b < line.length; b++) care[GL_BEAT_W*b+:GL_BEAT_W] = '1;
    if (frame_mask.exists(line.cycle)) care &= frame_mask[line.cycle];
    diff = (expected ^ actual) & care;
    foreach (fields[f]) begin
      want = '0;
      got = '0;
      for (int k = 0; k < fields[f].width && k < 64; k++) begin
        want[k] = expected[fields[f].lsb+k];
        got[k] = actual[fields[f].lsb+k];
      end
      for (int k = 0; k < fields[f].width; k++) begin
        if (diff[fields[f].lsb+k] === 1'b0) continue;
        fail($sformatf(
             "MISMATCH crossing=%0d bcid=%0d beat=%0d field=\"%s\" expected=0x%0h actual=0x%0h menu=0x%04h cycle=%0d",
             line.crossing, line.bcid, (fields[f].lsb + k) / GL_BEAT_W, fields[f].name, want, got,
             expected[31:16], line.cycle + longint'((fields[f].lsb + k) / GL_BEAT_W)));
        break;
      end
    end
  endfunction

  // Read stim.txt and expect.txt
  task automatic load(output bit ok);
    int           fd;
    string        text;
    int           count;
    longint       at;
    longint       length;
    int           id;
    beat_t        value;
    logic   [7:0] valid;
    logic   [7:0] sof;
    int           ids    [GL_INPUTS];
    int           flag;
    logic  [15:0] addr;
    logic  [31:0] data;
    logic  [31:0] extra;
    int           error;
    frame_line_t  line;
    int           mask_ids [GL_BEATS];
    int           line_number;
    string        word;

    ok = 0;

    // Stimulus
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
          reset_first.push_back(at);
          reset_length.push_back(length);
        end
        "S": begin
          count = $sscanf(text, "S %d %d", at, flag);
          if (count != 2 || flag > 1) fail($sformatf("stim.txt line %0d: bad S line", line_number));
          strobes[at] = flag[0];
        end
        "B": begin
          count = $sscanf(text, "B %d %h", id, value);
          if (count != 2 || id != in_beats.size())
            fail($sformatf("stim.txt line %0d: bad B line", line_number));
          in_beats.push_back(value);
        end
        "I": begin
          count = $sscanf(text, "I %d %h %h %d %d %d %d %d %d", at, valid, sof, ids[0], ids[1], ids[2],
                          ids[3], ids[4], ids[5]);
          if (count != 9) begin
            fail($sformatf("stim.txt line %0d: bad I line", line_number));
          end else begin
            foreach (ids[i]) begin
              if (ids[i] < 0 || ids[i] >= in_beats.size())
                fail($sformatf("stim.txt line %0d: unknown beat %0d", line_number, ids[i]));
            end
            inputs[at] = '{valid: valid[GL_INPUTS-1:0], sof: sof[GL_INPUTS-1:0], ids: ids};
          end
        end
        "W": begin
          count = $sscanf(text, "W %d %h %h %h %d", at, addr, data, extra, error);
          if (count != 5) begin
            fail($sformatf("stim.txt line %0d: bad W line", line_number));
          end else begin
            u_apb.post_write(addr, data, extra[APB_STRB_W-1:0], error[0], at);
            u_apb.pin_last();
            apb_last = at;
          end
        end
        "H": begin
          count = $sscanf(text, "H %d %d %h %h %h %d %d", at, flag, addr, data, extra, error, id);
          if (count != 7 || flag > 1 || id < 1) begin
            fail($sformatf("stim.txt line %0d: bad H line", line_number));
          end else begin
            u_apb.post_held(flag[0], addr, data, extra[APB_STRB_W-1:0], error[0], at, id);
            apb_last = at;
          end
        end
        "R": begin
          count = $sscanf(text, "R %d %h %h %h %d", at, addr, data, extra, error);
          if (count != 5) begin
            fail($sformatf("stim.txt line %0d: bad R line", line_number));
          end else begin
            u_apb.post_read(addr, data, extra, error[0], at);
            u_apb.pin_last();
            apb_last = at;
          end
        end
        default: fail($sformatf("stim.txt line %0d: unknown line %s", line_number, text));
      endcase
    end
    $fclose(fd);

    // Expected frames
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
        "B": begin
          count = $sscanf(text, "B %d %h", id, value);
          if (count != 2 || id != out_beats.size())
            fail($sformatf("expect.txt line %0d: bad B line", line_number));
          out_beats.push_back(value);
        end
        "K": begin
          count = $sscanf(text, "K %d %d %d %d %d %d %d %d %d %d %d", at, mask_ids[0], mask_ids[1],
                          mask_ids[2], mask_ids[3], mask_ids[4], mask_ids[5], mask_ids[6], mask_ids[7],
                          mask_ids[8], mask_ids[9]);
          if (count != 11) begin
            fail($sformatf("expect.txt line %0d: bad K line", line_number));
            continue;
          end
          frame_mask[at] = '0;
          foreach (mask_ids[b]) begin
            if (mask_ids[b] < 0 || mask_ids[b] >= out_beats.size())
              fail($sformatf("expect.txt line %0d: unknown beat %0d", line_number, mask_ids[b]));
            else frame_mask[at][GL_BEAT_W*b+:GL_BEAT_W] = out_beats[mask_ids[b]];
          end
          masked_frames++;
        end
        "X": begin
          count = $sscanf(text, "X %d", at);
          if (count != 1) fail($sformatf("expect.txt line %0d: bad X line", line_number));
          dont_care[at] = 1;
        end
        "F": begin
          count = $sscanf(text, "F %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", line.cycle,
                          line.frame_start, line.crossing, line.bcid, flag, line.length, line.ids[0],
                          line.ids[1], line.ids[2], line.ids[3], line.ids[4], line.ids[5], line.ids[6],
                          line.ids[7], line.ids[8], line.ids[9]);
          line.request = flag[0];
          if (count != 16 || line.length < 0 || line.length > GL_BEATS) begin
            fail($sformatf("expect.txt line %0d: bad F line", line_number));
            continue;
          end
          if (line.cycle - line.frame_start != longint'(GL_LATENCY))
            fail($sformatf("expect.txt line %0d: beat 0 is not GL_LATENCY after the first input beat",
                           line_number));
          foreach (line.ids[b]) begin
            if (line.ids[b] < 0 || line.ids[b] >= out_beats.size())
              fail($sformatf("expect.txt line %0d: unknown beat %0d", line_number, line.ids[b]));
          end
          for (int b = 0; b < line.length; b++) begin
            if (frame_at.exists(line.cycle + b))
              fail($sformatf("expect.txt line %0d: frames overlap at cycle %0d", line_number,
                             line.cycle + b));
            frame_at[line.cycle+b] = frames.size();
          end
          frames.push_back(line);
        end
        default: fail($sformatf("expect.txt line %0d: unknown line %s", line_number, text));
      endcase
    end
    $fclose(fd);

    if (end_cycle <= POWER_ON_RESET) fail("stim.txt gives no end cycle");
    if (reset_first.size() == 0 || reset_first[0] != 0) fail("stim.txt does not start in reset");
    ok = errors == 0;
  endtask

  // Drive the values of the next cycle
  initial begin
    rst_n = 1'b0;
    bx_strobe = 1'b0;
    bc0 = 1'b0;
    in_valid = '0;
    in_sof = '0;
    in_data = '0;
  end

  always @(posedge clk) begin
    longint next;
    next = cycle + 1;
    rst_n <= !in_reset(next);
    bx_strobe <= strobes.exists(next);
    bc0 <= strobes.exists(next) && strobes[next];
    if (inputs.exists(next)) begin
      in_valid <= inputs[next].valid;
      in_sof <= inputs[next].sof;
      for (int i = 0; i < GL_INPUTS; i++) in_data[i] <= in_beats[inputs[next].ids[i]];
    end else begin
      in_valid <= '0;
      in_sof <= '0;
      in_data <= '0;
    end
  end

  // Check every output cycle against the expected frames
  always @(posedge clk) begin
    int index;
    int beat;
    beat_t expected;
    if (loaded && cycle <= end_cycle && !dont_care.exists(cycle)) begin
      if (frame_at.exists(cycle)) begin
        index = frame_at[cycle];
        beat = int'(cycle - frames[index].cycle);
        expected = out_beats[frames[index].ids[beat]];
        if (beat == 0) begin
          actual_frame = '0;
          frame_bad = 0;
        end
        actual_frame[GL_BEAT_W*beat+:GL_BEAT_W] = gl_data;
        if (gl_valid !== 1'b1 || gl_sof !== (beat == 0)) begin
          fail($sformatf(
               "MISMATCH crossing=%0d bcid=%0d beat=%0d field=\"gl_valid gl_sof\" expected=0x%0h actual=0x%0h%0h menu=0x%04h cycle=%0d",
               frames[index].crossing, frames[index].bcid, beat, {1'b1, beat == 0}, gl_valid, gl_sof,
               out_beats[frames[index].ids[0]][31:16], cycle));
        end
        if (gl_request !== (beat == 0 && frames[index].request)) begin
          fail($sformatf(
               "MISMATCH crossing=%0d bcid=%0d beat=%0d field=\"gl_request\" expected=0x%0h actual=0x%0h menu=0x%04h cycle=%0d",
               frames[index].crossing, frames[index].bcid, beat, beat == 0 && frames[index].request,
               gl_request, out_beats[frames[index].ids[0]][31:16], cycle));
        end
        if (beat == 0 && gl_request === 1'b1) requests_seen++;

        // Measure the latency from the first input beat to the beat 0 seen
        if (beat == 0 && gl_sof === 1'b1) begin
          if (cycle - frames[index].frame_start < latency_min) latency_min = cycle - frames[index].frame_start;
          if (cycle - frames[index].frame_start > latency_max) latency_max = cycle - frames[index].frame_start;
        end
        if (frame_mask.exists(frames[index].cycle)) begin
          if (((gl_data ^ expected) & frame_mask[frames[index].cycle][GL_BEAT_W*beat+:GL_BEAT_W]) !== '0)
            frame_bad = 1;
        end else if (gl_data !== expected) begin
          frame_bad = 1;
        end
        beats_checked++;

        // Close the frame at its last checked beat
        if (beat == frames[index].length - 1) begin
          if (frame_bad) report_frame(frames[index], actual_frame);
          if (frames[index].length == GL_BEATS) frames_checked++;
          else frames_partial++;
          if (frames_checked % PROGRESS_EVERY == 0 && frames[index].length == GL_BEATS)
            $display("tb: cycle %0d, %0d frames checked, %0d errors", cycle, frames_checked, errors);
        end
      end else begin
        if (gl_valid !== 1'b0 || gl_sof !== 1'b0 || gl_request !== 1'b0 || gl_data !== '0) begin
          fail($sformatf(
               "MISMATCH crossing=- bcid=- beat=- field=\"idle outputs\" expected=0x0 actual=valid %b sof %b request %b data 0x%032h menu=- cycle=%0d",
               gl_valid, gl_sof, gl_request, gl_data, cycle));
        end
        idle_checked++;
      end
    end
  end

  // Hold the APB outputs low in reset, after the cycle in which it starts
  always @(posedge clk) begin
    if (loaded && cycle <= end_cycle && cycle > 0 && in_reset(cycle) && in_reset(cycle - 1)) begin
      if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0) begin
        fail($sformatf(
             "MISMATCH crossing=- bcid=- beat=- field=\"APB in reset\" expected=0x0 actual=pready %b pslverr %b prdata 0x%08h menu=- cycle=%0d",
             pready, pslverr, prdata, cycle));
      end
      reset_cycles_checked++;
    end
  end

  // Finish after the last cycle and the last transfer
  task automatic finish_run();
    errors += u_apb.errors;
    $display("tb: %0d frames checked whole, %0d cut by a reset or the end, %0d beats, %0d idle cycles",
             frames_checked, frames_partial, beats_checked, idle_checked);
    if (masked_frames != 0)
      $display("tb: %0d frames compared without the fields that the specification leaves undefined",
               masked_frames);
    $display("tb: %0d requests seen, %0d APB writes (%0d refused), %0d reads, %0d held through a reset, %0d reset cycles checked",
             requests_seen, u_apb.writes, u_apb.refused, u_apb.reads, u_apb.held, reset_cycles_checked);
    if (latency_max >= 0)
      $display("tb: latency from the first input beat to beat 0 of the global frame: %0d to %0d cycles",
               latency_min, latency_max);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    bit ok;
    build_fields();
    if (!$value$plusargs("glcase=%s", case_dir)) begin
      fail("+glcase=<dir> missing");
      finish_run();
    end
    load(ok);
    $display("tb: %s: %0d input cycles, %0d strobes, %0d resets, %0d frames expected, %0d input beats, up to cycle %0d",
             case_dir, inputs.size(), strobes.size(), reset_first.size(), frames.size(), in_beats.size(),
             end_cycle);
    if (!ok) finish_run();
    loaded = 1;

    // Run to the end, then let the last transfers complete
    wait (cycle > end_cycle);
    while (!u_apb.idle()) begin
      @(posedge clk);
      if (cycle > end_cycle + WATCHDOG_MARGIN) begin
        fail($sformatf("watchdog: APB queue not empty at cycle %0d", cycle));
        break;
      end
    end
    if (apb_last > end_cycle) fail("a transfer starts after the end cycle");
    finish_run();
  end

endmodule
