// Chip testbench of the ring and the global stage

module tb_chip;
  import ery_pkg::*;
  import ery_gl_pkg::*;
  import ery_gl_regs_pkg::*;
  import tb_vector_pkg::*;

  localparam int POWER_ON_RESET = 16;
  localparam int REPORT_LIMIT = 40;
  localparam int PROGRESS_EVERY = 25;
  localparam int FIELD_MAX = 64;
  // Give the global stage this many cycles past the due cycle of its last frame before the
  // watchdog stops the run
  localparam longint WATCHDOG_MARGIN = 2000;
  localparam longint UNKNOWN = -1;
  localparam longint XING = longint'(XING_CYCLES);
  localparam int PADDED_W = GL_FRAME_W + FIELD_MAX;

  typedef logic [GL_FRAME_W-1:0] frame_t;

  typedef struct {
    string name;
    int    lsb;
    int    width;
  } field_t;

  typedef struct {
    longint index;
    int     bcid;
    bit     request;
    int     delay;
    frame_t frame;
  } expected_t;

  typedef struct {
    byte                   kind;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_STRB_W-1:0] strb;
    bit                    error;
    int                    line;
  } command_t;

  // Ring of six instances, with its own checks
  tb_ring u_ring ();

  // Global stage ports
  logic                                 rst_n;
  logic [GL_INPUTS-1:0]                 in_valid;
  logic [GL_INPUTS-1:0]                 in_sof;
  logic [GL_INPUTS-1:0][ GL_BEAT_W-1:0] in_data;
  logic                                 gl_valid;
  logic                                 gl_sof;
  logic [ GL_BEAT_W-1:0]                gl_data;
  logic                                 gl_request;
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic [APB_ADDR_W-1:0]                paddr;
  logic [APB_DATA_W-1:0]                pwdata;
  logic [APB_STRB_W-1:0]                pstrb;
  logic [           2:0]                pprot;
  logic [APB_DATA_W-1:0]                prdata;
  logic                                 pready;
  logic                                 pslverr;

  // Feed input i from instance i
  for (genvar k = 0; k < GL_INPUTS; k++) begin : g_input
    assign in_valid[k] = u_ring.g_instance[k].u_harness.trig_valid;
    assign in_sof[k]   = u_ring.g_instance[k].u_harness.trig_sof;
    assign in_data[k]  = u_ring.g_instance[k].u_harness.trig_data;
  end

  ery_l1global u_global (
      .clk       (u_ring.clk),
      .rst_n     (rst_n),
      .bx_strobe (u_ring.bx_strobe),
      .bc0       (u_ring.bc0),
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
      .clk    (u_ring.clk),
      .cycle  (u_ring.cycle),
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

  // Power-on reset of the global stage alone
  initial rst_n = 1'b0;
  always @(posedge u_ring.clk) rst_n <= u_ring.cycle >= longint'(POWER_ON_RESET - 1);

  // Case
  string      ring_dir;
  int         frame_delay = -1;
  longint     crossings_listed = -1;
  longint     strobes_listed = -1;
  command_t   setup[$];
  command_t   by_crossing[longint][$];
  command_t   final_reads[$];
  expected_t  expected[$];
  field_t     fields[$];
  frame_t     spare_mask;
  bit         loaded = 0;

  // Run state
  longint     strobe_cycle[$];
  int         instance_sof[longint];
  longint     next_frame = 0;
  longint     next_play = 0;
  longint     pinned[$];
  int         beat = -1;
  longint     frame_start = UNKNOWN;
  frame_t     frame_seen;
  bit         request_seen;
  bit         reads_posted = 0;
  bit         stopped = 0;

  // Figures
  int         errors = 0;
  int         reported = 0;
  longint     frames_checked = 0;
  longint     frames_after = 0;
  longint     requests_seen = 0;
  longint     absent_seen = 0;
  longint     first_seen = 0;
  longint     arms_done = 0;
  int         apb_errors = 0;

  function automatic void fail(input string message);
    errors++;
    u_ring.errors++;
    if (reported < REPORT_LIMIT) $error("chip: %s", message);
    else if (reported == REPORT_LIMIT) $error("chip: further errors not shown");
    reported++;
  endfunction

  function automatic void note(input string text);
    $display("chip: %s", text);
  endfunction

  // Frame fields
  function automatic void add_field(input string name, input int lsb, input int width);
    fields.push_back('{name: name, lsb: lsb, width: width});
  endfunction

  function automatic void build_fields();
    add_field("crossing_id", 0, BCID_W);
    add_field("bcid_locked", 12, 1);
    add_field("first", 13, 1);
    add_field("request", 14, 1);
    add_field("menu_id", 16, 16);
    add_field("absent", 32, GL_INPUTS);
    add_field("cut", 40, GL_INPUTS);
    add_field("jet_count", 48, GL_JET_COUNT_W);
    add_field("eg_count", 52, GL_EG_COUNT_W);
    add_field("tau_count", 56, GL_TAU_COUNT_W);
    add_field("lrj_count", 60, GL_LRJ_COUNT_W);
    add_field("passed", 64, GL_CONDS);
    add_field("accepted", 96, GL_CONDS);
    for (int j = 0; j < GL_JETS; j++) add_field($sformatf("jet[%0d]", j), 128 + 34 * j, 34);
    for (int e = 0; e < GL_EGS; e++) add_field($sformatf("eg[%0d]", e), 536 + 29 * e, 29);
    for (int t = 0; t < GL_TAUS; t++) add_field($sformatf("tau[%0d]", t), 768 + 32 * t, 32);
    for (int l = 0; l < GL_LRJS; l++) add_field($sformatf("lrj[%0d]", l), 896 + 34 * l, 34);
    add_field("ring_et", 1032, GL_ET_W);
    add_field("ring_et_sat", 1058, 1);
    add_field("ring_ht", 1059, GL_HT_W);
    add_field("ring_ht_sat", 1092, 1);
    add_field("ring_ex", 1093, GL_EXY_W);
    add_field("ring_ex_sat", 1120, 1);
    add_field("ring_ey", 1121, GL_EXY_W);
    add_field("ring_ey_sat", 1148, 1);
    add_field("met", 1149, GL_MET_W);
    add_field("met_phi", 1176, GL_ANGLE_W);
    add_field("met_sat", 1188, 1);
    add_field("mht", 1189, GL_MHT_W);
    add_field("mht_phi", 1215, GL_ANGLE_W);
    add_field("mht_sat", 1227, 1);
    add_field("score", 1228, 16);
    add_field("anomaly_flag", 1244, 1);

    // Mark the bits that no field holds, which must read zero
    spare_mask = '1;
    foreach (fields[f]) begin
      for (int b = 0; b < fields[f].width; b++) spare_mask[fields[f].lsb+b] = 1'b0;
    end
  endfunction

  function automatic logic [FIELD_MAX-1:0] field_value(input frame_t frame, input field_t field);
    logic [PADDED_W-1:0] padded;
    padded = PADDED_W'(frame);
    return padded[field.lsb+:FIELD_MAX] & ((FIELD_MAX'(1) << field.width) - 1);
  endfunction

  // Read global/stim.txt
  function automatic bit parse_command(input string_q words, input int line, output command_t command);
    longint unsigned value[4];
    command = '{kind: words[0][0], addr: '0, data: '0, mask: '0, strb: '0, error: 0, line: line};
    if (words[0] == "K") begin
      if (words.size() != 1) return 0;
      command.addr = GL_REG_CTRL;
      command.data = APB_DATA_W'(1) << GL_CTRL_MENU_ARM;
      command.strb = '1;
      return 1;
    end
    if ((words[0] != "W" && words[0] != "R") || words.size() != 5) return 0;
    for (int f = 1; f < 5; f++) begin
      if (!parse_number(words[f], value[f-1])) return 0;
    end
    command.addr = APB_ADDR_W'(value[0]);
    command.data = APB_DATA_W'(value[1]);
    if (words[0] == "W") command.strb = APB_STRB_W'(value[2]);
    else command.mask = APB_DATA_W'(value[2]);
    command.error = value[3] != 0;
    return 1;
  endfunction

  task automatic load_stim(output bit ok);
    string_q  lines;
    string_q  words;
    bit       read_ok;
    longint   number;
    longint   section;
    bit       at_end;
    command_t command;
    ok = 0;
    read_lines({ring_dir, "/global/stim.txt"}, lines, read_ok);
    if (!read_ok) begin
      fail($sformatf("cannot read %s/global/stim.txt", ring_dir));
      return;
    end
    section = UNKNOWN;
    at_end = 0;
    foreach (lines[n]) begin
      if (is_blank(lines[n])) continue;
      words = split(lines[n]);
      if (words[0] == "P") begin
        if (words.size() != 3 || !parse_dec(words[2], number)) begin
          fail($sformatf("global/stim.txt line %0d: bad parameter", n + 1));
          return;
        end
        if (words[1] == "frame_delay") frame_delay = int'(number);
        else if (words[1] == "crossings") crossings_listed = number;
        else if (words[1] == "strobes") strobes_listed = number;
        else begin
          fail($sformatf("global/stim.txt line %0d: unknown parameter %s", n + 1, words[1]));
          return;
        end
      end else if (words[0] == "C") begin
        if (words.size() != 2 || !parse_dec(words[1], number) || number < section || at_end) begin
          fail($sformatf("global/stim.txt line %0d: bad crossing", n + 1));
          return;
        end
        section = number;
      end else if (words[0] == "E") begin
        at_end = 1;
      end else if (parse_command(words, n + 1, command)) begin
        if (at_end) final_reads.push_back(command);
        else if (section == UNKNOWN) setup.push_back(command);
        else by_crossing[section].push_back(command);
        if (section != UNKNOWN && (command.kind == "K" || (command.kind == "W"
            && (command.addr == GL_REG_FRAME_DELAY || command.addr == GL_REG_CTRL))))
          pinned.push_back(section);
      end else begin
        fail($sformatf("global/stim.txt line %0d: cannot parse '%s'", n + 1, lines[n]));
        return;
      end
    end
    if (frame_delay < FRAME_DELAY_MIN || frame_delay > FRAME_DELAY_MAX || crossings_listed < 0
        || strobes_listed < 1) begin
      fail("global/stim.txt lacks frame_delay, crossings or strobes, or holds a bad value");
      return;
    end
    foreach (setup[s]) begin
      if (setup[s].kind != "W") begin
        fail($sformatf("global/stim.txt line %0d: only writes come before the first crossing",
                       setup[s].line));
        return;
      end
    end
    ok = 1;
  endtask

  // Read global/expect.txt
  task automatic load_expect(output bit ok);
    string_q         lines;
    string_q         words;
    bit              read_ok;
    longint          number;
    longint unsigned value;
    logic    [127:0] wide;
    logic    [127:0] care;
    expected_t       item;
    ok = 0;
    read_lines({ring_dir, "/global/expect.txt"}, lines, read_ok);
    if (!read_ok) begin
      fail($sformatf("cannot read %s/global/expect.txt", ring_dir));
      return;
    end
    foreach (lines[n]) begin
      if (is_blank(lines[n])) continue;
      words = split(lines[n]);
      if (words.size() != 5 + GL_BEATS || words[0] != "G" || !parse_dec(words[1], number)
          || !parse_number(words[2], value) || (words[3] != "0" && words[3] != "1")) begin
        fail($sformatf("global/expect.txt line %0d: cannot parse", n + 1));
        return;
      end
      item.index = number;
      item.bcid = int'(value);
      item.request = words[3] == "1";
      if (!parse_dec(words[4], number) || number < FRAME_DELAY_MIN || number > FRAME_DELAY_MAX) begin
        fail($sformatf("global/expect.txt line %0d: bad frame delay", n + 1));
        return;
      end
      item.delay = int'(number);
      for (int b = 0; b < GL_BEATS; b++) begin
        if (!parse_hex(words[5+b], GL_BEAT_W / 4, wide, care) || care != '1) begin
          fail($sformatf("global/expect.txt line %0d: bad beat %0d", n + 1, b));
          return;
        end
        item.frame[b*GL_BEAT_W+:GL_BEAT_W] = wide;
      end
      if ((expected.size() != 0 && item.index <= expected[$].index) || item.index >= crossings_listed)
      begin
        fail($sformatf("global/expect.txt line %0d: crossing %0d out of order", n + 1, item.index));
        return;
      end
      expected.push_back(item);
    end
    if (expected.size() == 0) begin
      fail("global/expect.txt lists no frame");
      return;
    end
    ok = 1;
  endtask

  // Start cycle of a crossing, counted on after the last strobe as the phase runs on
  function automatic longint crossing_start(input longint index);
    if (index < longint'(strobe_cycle.size())) return strobe_cycle[index];
    if (longint'(strobe_cycle.size()) < strobes_listed) return UNKNOWN;
    return strobe_cycle[$] + XING * (index - longint'(strobe_cycle.size()) + 1);
  endfunction

  // Crossing that holds a cycle, once its start is known
  function automatic longint crossing_at(input longint at);
    if (longint'(strobe_cycle.size()) < strobes_listed) return longint'(strobe_cycle.size()) - 1;
    return longint'(strobe_cycle.size()) - 1 + (at - strobe_cycle[$]) / XING;
  endfunction

  function automatic longint due_cycle(input longint index, input int delay);
    longint start;
    start = crossing_start(index);
    return (start == UNKNOWN) ? UNKNOWN : start + longint'(delay) + longint'(GL_LATENCY);
  endfunction

  function automatic longint due_of(input longint position);
    return due_cycle(expected[position].index, expected[position].delay);
  endfunction

  task automatic post(input command_t command, input longint earliest);
    if (command.kind == "R")
      u_apb.post_read(command.addr, command.data, command.mask, command.error, earliest);
    else u_apb.post_write(command.addr, command.data, command.strb, command.error, earliest);
  endtask

  // Compare one whole global frame with the model's
  function automatic void judge(input expected_t item, input frame_t actual, input bit request,
                                input longint at);
    int           menu;
    int           mismatches;
    logic [FIELD_MAX-1:0] want;
    logic [FIELD_MAX-1:0] got;
    menu = int'(item.frame[31:16]);
    mismatches = 0;
    foreach (fields[f]) begin
      want = field_value(item.frame, fields[f]);
      got  = field_value(actual, fields[f]);
      if (got !== want) begin
        mismatches++;
        fail($sformatf("mismatch crossing %0d beat %0d field %s expected 0x%0h actual 0x%0h menu %0d",
                       item.index, fields[f].lsb / GL_BEAT_W, fields[f].name, want, got, menu));
      end
    end
    if ((actual & spare_mask) !== '0) begin
      mismatches++;
      for (int b = 0; b < GL_BEATS; b++) begin
        if ((actual[b*GL_BEAT_W+:GL_BEAT_W] & spare_mask[b*GL_BEAT_W+:GL_BEAT_W]) !== '0) begin
          fail($sformatf("mismatch crossing %0d beat %0d field spare expected 0x0 actual 0x%0h menu %0d",
                         item.index, b,
                         actual[b*GL_BEAT_W+:GL_BEAT_W] & spare_mask[b*GL_BEAT_W+:GL_BEAT_W], menu));
        end
      end
    end
    if (request !== item.request) begin
      mismatches++;
      fail($sformatf("mismatch crossing %0d beat 0 field gl_request expected %0d actual %b menu %0d",
                     item.index, item.request, request, menu));
    end
    frames_checked++;
    if (item.request) requests_seen++;
    if (item.frame[37:32] != '0) absent_seen++;
    if (item.frame[13]) begin
      first_seen++;
      note($sformatf("crossing %0d is the first of global menu %0d (cycle %0d)", item.index, menu,
                     at));
    end
    if (frames_checked % PROGRESS_EVERY == 0) begin
      note($sformatf("%0d of %0d global frames checked at cycle %0d, %0d with a request, %0d errors",
                     frames_checked, expected.size(), at, requests_seen, errors));
    end
  endfunction

  // Beat 0 of the present inputs must come exactly GL_LATENCY cycles before the global frame
  function automatic void check_latency(input expected_t item, input longint at);
    int present;
    int seen;
    present = int'(~item.frame[32+:GL_INPUTS]) & ((1 << GL_INPUTS) - 1);
    seen = instance_sof.exists(at - GL_LATENCY) ? instance_sof[at-GL_LATENCY] : 0;
    if ((seen & present) != present) begin
      fail($sformatf("crossing %0d: global frame at cycle %0d, instance frames with beat 0 at cycle %0d from inputs %b, expected %b",
                     item.index, at, at - GL_LATENCY, seen[GL_INPUTS-1:0],
                     present[GL_INPUTS-1:0]));
    end
  endfunction

  // Take a global frame whose beat 0 is at cycle at
  function automatic void take_frame(input frame_t actual, input bit request, input longint at);
    longint due;
    while (next_frame < longint'(expected.size())) begin
      due = due_of(next_frame);
      if (due == UNKNOWN || due >= at) break;
      fail($sformatf("missing global frame of crossing %0d, due at cycle %0d", expected[next_frame].index,
                     due));
      next_frame++;
    end
    if (next_frame < longint'(expected.size()) && due_of(next_frame) == at) begin
      check_latency(expected[next_frame], at);
      judge(expected[next_frame], actual, request, at);
      next_frame++;
    end else if (next_frame >= longint'(expected.size())
                 && due_cycle(crossings_listed, expected[$].delay) != UNKNOWN
                 && at >= due_cycle(crossings_listed, expected[$].delay)) begin
      frames_after++;
    end else begin
      fail($sformatf("global frame at cycle %0d matches no crossing of the case", at));
    end
  endfunction

  // Watch the inputs, the strobes and the global port
  always @(posedge u_ring.clk) begin
    longint cycle;
    cycle = u_ring.cycle;
    if (loaded && !stopped) begin

      // Count strobes
      if (u_ring.bx_strobe === 1'b1) begin
        if (strobe_cycle.size() == 0 && (!u_apb.idle() || rst_n !== 1'b1))
          fail($sformatf("the global setup is not done at the first strobe, cycle %0d", cycle));
        strobe_cycle.push_back(cycle);
        if (longint'(strobe_cycle.size()) > strobes_listed)
          fail($sformatf("strobe %0d at cycle %0d is beyond the case", strobe_cycle.size(), cycle));
      end

      // Play the global script from the start of each crossing, those after the last strobe included
      while (crossing_start(next_play) != UNKNOWN && crossing_start(next_play) <= cycle) begin
        if (by_crossing.exists(next_play)) begin
          foreach (by_crossing[next_play][c]) post(by_crossing[next_play][c], cycle + 1);
        end
        next_play++;
      end

      // Count the global master's errors with the ring's
      if (u_apb.errors != apb_errors) begin
        errors += u_apb.errors - apb_errors;
        u_ring.errors += u_apb.errors - apb_errors;
        apb_errors = u_apb.errors;
      end

      // Record beat 0 of every instance frame
      if ((in_valid & in_sof) != '0) instance_sof[cycle] = int'(in_valid & in_sof);

      // Check that each control and FRAME_DELAY write lands in its own crossing
      if (psel && penable && pready && pwrite && strobe_cycle.size() != 0
          && (paddr == GL_REG_CTRL || paddr == GL_REG_FRAME_DELAY)) begin
        if (pinned.size() == 0) begin
          fail($sformatf("write %04h at cycle %0d that the case does not hold", paddr, cycle));
        end else begin
          longint want;
          want = pinned.pop_front();
          if (crossing_at(cycle) != want)
            fail($sformatf("write %04h of crossing %0d lands at cycle %0d in crossing %0d", paddr, want,
                           cycle, crossing_at(cycle)));
          if (paddr == GL_REG_CTRL && pwdata[GL_CTRL_MENU_ARM]) arms_done++;
        end
      end

      // Global port rules
      if (rst_n === 1'b1) begin
        if (!gl_valid && gl_data !== '0)
          fail($sformatf("gl_data %h without gl_valid at cycle %0d", gl_data, cycle));
        if (gl_request && !gl_sof) fail($sformatf("gl_request without gl_sof at cycle %0d", cycle));
        if (gl_sof && !gl_valid) fail($sformatf("gl_sof without gl_valid at cycle %0d", cycle));
        if ($isunknown({gl_valid, gl_sof, gl_request}))
          fail($sformatf("unknown global frame strobes at cycle %0d", cycle));
      end

      // Collect the beats of a global frame
      if (beat >= 0) begin
        if (gl_valid !== 1'b1 || gl_sof === 1'b1) begin
          fail($sformatf("global frame from cycle %0d breaks off at beat %0d", frame_start, beat));
          beat = -1;
        end else begin
          frame_seen[beat*GL_BEAT_W+:GL_BEAT_W] = gl_data;
          beat++;
          if (beat == GL_BEATS) begin
            take_frame(frame_seen, request_seen, frame_start);
            beat = -1;
          end
        end
      end else if (gl_valid === 1'b1) begin
        if (gl_sof !== 1'b1) begin
          fail($sformatf("gl_valid without a frame start at cycle %0d", cycle));
        end else begin
          frame_start = cycle;
          frame_seen = '0;
          frame_seen[GL_BEAT_W-1:0] = gl_data;
          request_seen = gl_request;
          beat = 1;
        end
      end

      // Report frames that never came
      while (next_frame < longint'(expected.size()) && due_of(next_frame) != UNKNOWN
             && cycle > due_of(next_frame) && !(beat >= 0 && frame_start == due_of(next_frame))) begin
        fail($sformatf("missing global frame of crossing %0d, due at cycle %0d",
                       expected[next_frame].index, due_of(next_frame)));
        next_frame++;
      end

      // Read the counters once every frame of the case is out
      if (!reads_posted && next_frame == longint'(expected.size()) && beat < 0) begin
        foreach (final_reads[r]) post(final_reads[r], cycle + 1);
        reads_posted = 1;
        note($sformatf("every global frame is out at cycle %0d, %0d counter reads posted", cycle,
                       final_reads.size()));
      end

      // Watchdog
      if (expected.size() != 0 && due_of(expected.size() - 1) != UNKNOWN
          && cycle > due_of(expected.size() - 1) + WATCHDOG_MARGIN && !(reads_posted && u_apb.idle())) begin
        fail($sformatf("watchdog: the global stage is not done at cycle %0d", cycle));
        stopped = 1;
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  initial begin
    bit ok;
    if (!$value$plusargs("ring=%s", ring_dir)) begin
      fail("+ring=<dir> missing");
    end else begin
      build_fields();
      load_stim(ok);
      if (ok) load_expect(ok);
      if (ok) begin
        note($sformatf("case %s: FRAME_DELAY %0d, %0d strobes, %0d global frames, %0d setup writes, %0d control and FRAME_DELAY writes, %0d final reads",
                       ring_dir, frame_delay, strobes_listed, expected.size(), setup.size(),
                       pinned.size(), final_reads.size()));
        foreach (setup[s]) post(setup[s], longint'(POWER_ON_RESET));
        loaded = 1;
      end
    end
  end

  // Close the global checks when the ring ends the run
  final begin
    if (loaded && !stopped) begin
      if (next_frame < longint'(expected.size()))
        fail($sformatf("%0d global frames not seen, from crossing %0d", longint'(expected.size()) - next_frame,
                       expected[next_frame].index));
      if (longint'(strobe_cycle.size()) != strobes_listed)
        fail($sformatf("%0d strobes seen, the case has %0d", strobe_cycle.size(), strobes_listed));
      if (pinned.size() != 0) fail($sformatf("%0d control or FRAME_DELAY writes never landed", pinned.size()));
      if (!reads_posted || !u_apb.idle()) fail("the final counter reads did not complete");
    end
    errors += u_apb.errors - apb_errors;
    note($sformatf("%0d global frames checked, %0d after the case, %0d with a request, %0d with an absent input, %0d first of a menu, %0d arms, %0d APB writes, %0d reads, %0d errors",
                   frames_checked, frames_after, requests_seen, absent_seen, first_seen, arms_done,
                   u_apb.writes, u_apb.reads, errors));
    if (errors != 0 || !loaded) $display("TEST FAILED");
  end

endmodule
