// Harness of one instance

module tb_harness
  import ery_pkg::*;
  import ery_regs_pkg::*;
  import tb_vector_pkg::*;
#(
    parameter bit RING = 0,
    parameter bit EXTERNAL_LINKS = 0
) (
    input  logic              clk,
    input  longint            cycle,
    input  logic              bx_strobe,
    input  logic              bc0,
    output logic              strobe_plan,
    output logic              bc0_plan,
    output logic              rst_n,
    input  logic   [NB_W-1:0] ring_low_in,
    input  logic   [NB_W-1:0] ring_high_in,
    output logic   [NB_W-1:0] nb_low_out,
    output logic   [NB_W-1:0] nb_high_out,
    input  longint            ring_start,
    output longint            ring_planned,
    input  logic   [NUM_LINKS-1:0]             ext_link_valid,
    input  logic   [NUM_LINKS-1:0]             ext_link_start,
    input  logic   [NUM_LINKS-1:0][LINK_W-1:0] ext_link_data
);

  localparam int POWER_ON_RESET = 16;
  localparam longint FIRST_CROSSING = 18;
  // Schedule every crossing two cycles ahead, so that each model has queued it before the edge
  // that drives its first cycle
  localparam longint LEAD = 2;
  localparam longint PROGRESS_EVERY = 200;
  localparam longint TAIL_CYCLES = 200;
  localparam longint DRAIN_CYCLES = 50000;
  localparam longint WATCHDOG_MARGIN = 100000;
  localparam longint APB_CYCLES = 32;
  localparam longint XING = longint'(XING_CYCLES);
  localparam longint BEATS = longint'(FRAME_BEATS);
  localparam longint ADDR_MAX = 64'hFFFF;
  localparam longint DATA_MAX = 64'hFFFF_FFFF;
  localparam longint STRB_MAX = 64'hF;
  localparam int FAULT_DIGITS = NUM_LINKS;
  localparam int TOWER_DIGITS = NUM_ROWS * NUM_COLS * RAW_W / 4;
  localparam int SKEW_MAX = ALIGN_DELAY_MAX - ALIGN_DELAY_MIN;
  localparam int PERCENT = 100;
  localparam longint NO_SEQUENCE = -1;

  // DUT ports
  logic   [INSTANCE_W-1:0]             instance_id = '0;
  logic   [ NUM_LINKS-1:0]             link_valid;
  logic   [ NUM_LINKS-1:0]             link_start;
  logic   [ NUM_LINKS-1:0][LINK_W-1:0] link_data;
  logic   [ NUM_LINKS-1:0]             source_valid;
  logic   [ NUM_LINKS-1:0]             source_start;
  logic   [ NUM_LINKS-1:0][LINK_W-1:0] source_data;
  logic                                trig_valid;
  logic                                trig_sof;
  logic   [    TRIG_W-1:0]             trig_data;
  logic   [      NB_W-1:0]             nb_low_in;
  logic   [      NB_W-1:0]             nb_high_in;
  logic   [      NB_W-1:0]             model_low_in;
  logic   [      NB_W-1:0]             model_high_in;
  logic                                l1a;
  logic                                busy;
  logic                                m_axis_tvalid;
  logic                                m_axis_tready;
  logic   [    AXIS_W-1:0]             m_axis_tdata;
  logic                                m_axis_tlast;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic   [APB_ADDR_W-1:0]             paddr;
  logic   [APB_DATA_W-1:0]             pwdata;
  logic   [APB_STRB_W-1:0]             pstrb;
  logic   [           2:0]             pprot;
  logic   [APB_DATA_W-1:0]             prdata;
  logic                                pready;
  logic                                pslverr;

  // Links from the sources of the case, or from the testbench around the harness
  assign link_valid = EXTERNAL_LINKS ? ext_link_valid : source_valid;
  assign link_start = EXTERNAL_LINKS ? ext_link_start : source_start;
  assign link_data  = EXTERNAL_LINKS ? ext_link_data : source_data;

  // Neighbour inputs from the ring, or from the words of the case
  assign nb_low_in  = RING ? ring_low_in : model_low_in;
  assign nb_high_in = RING ? ring_high_in : model_high_in;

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

  tb_timing #(
      .POWER_ON_RESET(POWER_ON_RESET)
  ) u_timing (
      .clk      (clk),
      .cycle    (cycle),
      .rst_n    (rst_n),
      .bx_strobe(strobe_plan),
      .bc0      (bc0_plan)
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

  tb_l1a_driver u_l1a (
      .clk  (clk),
      .cycle(cycle),
      .l1a  (l1a)
  );

  tb_axis_sink u_sink (
      .clk   (clk),
      .cycle (cycle),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tlast (m_axis_tlast),
      .tready(m_axis_tready)
  );

  tb_scoreboard u_scoreboard (
      .clk        (clk),
      .cycle      (cycle),
      .rst_n      (rst_n),
      .trig_valid (trig_valid),
      .trig_sof   (trig_sof),
      .trig_data  (trig_data),
      .axis_tvalid(m_axis_tvalid),
      .axis_tready(m_axis_tready),
      .axis_tdata (m_axis_tdata),
      .axis_tlast (m_axis_tlast)
  );

  tb_neighbour u_neighbour (
      .clk        (clk),
      .cycle      (cycle),
      .rst_n      (rst_n),
      .window_end (u_scoreboard.window_end),
      .low_out    (nb_low_out),
      .high_out   (nb_high_out),
      .dut_low_in (nb_low_in),
      .dut_high_in(nb_high_in),
      .low_in     (model_low_in),
      .high_in    (model_high_in)
  );

  tb_busy_chk u_busy_chk (
      .clk      (clk),
      .cycle    (cycle),
      .rst_n    (rst_n),
      .bx_strobe(bx_strobe),
      .l1a      (l1a),
      .busy     (busy),
      .tvalid   (m_axis_tvalid),
      .tready   (m_axis_tready),
      .tlast    (m_axis_tlast),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pready   (pready),
      .pslverr  (pslverr)
  );

  tb_port_chk u_port_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .trig_valid   (trig_valid),
      .trig_sof     (trig_sof),
      .trig_data    (trig_data),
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
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  // Links, fed together once per crossing
  event                                           links_go;
  longint                                         links_start;
  logic   [  BCID_W-1:0]                          links_bcid;
  int                                             links_fault  [NUM_LINKS];
  logic   [NUM_COLS-1:0][NUM_ROWS-1:0][RAW_W-1:0] links_towers;
  logic   [NUM_LINKS-1:0][NUM_ROWS-1:0]           links_timing;
  int                                             skew         [NUM_LINKS] = '{default: 0};
  int                                             link_errors  [NUM_LINKS] = '{default: 0};

  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link
    tb_link #(
        .INDEX(i)
    ) u_link (
        .clk  (clk),
        .cycle(cycle),
        .valid(source_valid[i]),
        .start(source_start[i]),
        .data (source_data[i])
    );

    initial begin
      forever begin
        @(links_go);
        u_link.send(links_start + longint'(skew[i]), links_bcid, links_fault[i], links_towers[i],
                    links_timing[i]);
      end
    end

    always @(posedge clk) link_errors[i] = u_link.errors;
  end

  // Script
  typedef struct {
    byte                       kind;
    longint                    arg[7];
    int                        line;
    int                        towers;
    logic [NUM_LINKS-1:0][3:0] faults;
  } command_t;

  command_t script[$];
  logic [NUM_ROWS-1:0][NUM_COLS-1:0][RAW_W-1:0] tower_sets[$];
  logic [NUM_LINKS-1:0][NUM_ROWS-1:0] timing_sets[$];
  int parameter_set[string];
  string case_dir;
  string tag = "tb";
  int errors = 0;
  int align_delay = 0;
  int latest_arrival = 0;
  longint watchdog_limit = 64'h7fff_ffff_ffff_ffff;
  longint end_cycle = 0;
  longint crossings = 0;
  longint crossings_total = 0;
  longint accepts = 0;
  longint resets = 0;

  function automatic void note(input string text);
    $display("%s: %s", tag, text);
  endfunction

  function automatic void complain(input string text);
    $error("%s: %s", tag, text);
  endfunction

  function automatic void parse_error(input int line, input string message);
    errors++;
    complain($sformatf("stim.txt line %0d: %s", line, message));
  endfunction

  function automatic bit parse_towers(input string text,
                                      output logic [NUM_ROWS-1:0][NUM_COLS-1:0][RAW_W-1:0] towers);
    int            digit;
    logic  [127:0] value;
    logic  [127:0] care;
    if (text.len() != TOWER_DIGITS) return 0;
    digit = 0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        if (!parse_hex(text.substr(digit, digit + RAW_W / 4 - 1), RAW_W / 4, value, care)) return 0;
        if (care[RAW_W-1:0] != '1) return 0;
        towers[row][col] = value[RAW_W-1:0];
        digit += RAW_W / 4;
      end
    end
    return 1;
  endfunction

  // Read stim.txt into the script
  task automatic load_script(output bit ok);
    string_q                                                 lines;
    string_q                                                 fields;
    bit                                                      read_ok;
    bit                                                      commands_seen;
    command_t                                                command;
    longint                                                  number;
    longint unsigned                                         value;
    logic            [       127:0]                          wide;
    logic            [       127:0]                          care;
    logic            [NUM_ROWS-1:0][NUM_COLS-1:0][RAW_W-1:0] towers;
    logic            [NUM_LINKS-1:0][NUM_ROWS-1:0]           timing;
    int                                                      first_error;

    ok = 0;
    first_error = errors;
    read_lines({case_dir, "/stim.txt"}, lines, read_ok);
    if (!read_ok) begin
      errors++;
      $error("cannot read %s/stim.txt", case_dir);
      return;
    end
    commands_seen = 0;
    foreach (lines[n]) begin
      if (is_blank(lines[n])) continue;
      fields = split(lines[n]);
      command.kind = fields[0][0];
      command.line = n + 1;
      command.arg = '{default: 0};
      command.towers = -1;
      command.faults = '0;
      if (fields[0].len() != 1) begin
        parse_error(n + 1, {"unknown command ", fields[0]});
        continue;
      end
      case (command.kind)
        "P": begin
          if (fields.size() != 3 || !parse_dec(fields[2], number)) begin
            parse_error(n + 1, "P needs a name and a decimal value");
          end else if (commands_seen) begin
            parse_error(n + 1, "P after the first command");
          end else begin
            parameter_set[fields[1]] = int'(number);
          end
          continue;
        end
        "W", "R": begin
          // A read may give a fifth field, the other value of a word that a reset left undecided
          if (fields.size() != 5 && !(command.kind == "R" && fields.size() == 6)) begin
            parse_error(n + 1, "W needs four fields, R four or five");
          end else begin
            for (int f = 1; f < fields.size(); f++) begin
              if (!parse_number(fields[f], value)) parse_error(n + 1, {"bad number ", fields[f]});
              command.arg[f-1] = longint'(value);
            end
            command.arg[5] = (fields.size() == 6) ? 1 : 0;
            if (command.arg[0] > ADDR_MAX || command.arg[1] > DATA_MAX
                || (command.kind == "W" && command.arg[2] > STRB_MAX)
                || (command.kind == "R" && command.arg[2] > DATA_MAX) || command.arg[3] > 1
                || command.arg[4] > DATA_MAX)
              parse_error(n + 1, "field out of range");
          end
        end
        "U": begin
          if (fields.size() != 7 || !parse_dec(fields[1], number)) begin
            parse_error(n + 1, "U needs phase, cycles, address, data, strobes and error");
          end else begin
            command.arg[0] = number;
            if (!parse_dec(fields[2], number) || command.arg[0] >= XING || number < 1)
              parse_error(n + 1, "bad U phase or length");
            command.arg[1] = number;
            for (int f = 3; f <= 6; f++) begin
              if (!parse_number(fields[f], value)) parse_error(n + 1, {"bad number ", fields[f]});
              command.arg[f-1] = longint'(value);
            end
            if (command.arg[2] > ADDR_MAX || command.arg[3] > DATA_MAX || command.arg[4] > STRB_MAX
                || command.arg[5] > 1)
              parse_error(n + 1, "field out of range");
          end
        end
        "H": begin
          // A transfer held through a reset: phase, write, address, data, strobes, error and
          // the wait states of its answer after the reset
          if (fields.size() != 8 || !parse_dec(fields[1], number) || number >= XING) begin
            parse_error(n + 1, "H needs phase, write, address, data, strobes, error and wait states");
          end else begin
            command.arg[0] = number;
            for (int f = 2; f <= 6; f++) begin
              if (!parse_number(fields[f], value)) parse_error(n + 1, {"bad number ", fields[f]});
              command.arg[f-1] = longint'(value);
            end
            if (!parse_dec(fields[7], number) || number < 1) parse_error(n + 1, "bad H wait states");
            command.arg[6] = number;
            if (command.arg[1] > 1 || command.arg[2] > ADDR_MAX || command.arg[3] > DATA_MAX
                || command.arg[4] > STRB_MAX || command.arg[5] > 1)
              parse_error(n + 1, "field out of range");
          end
        end
        "X": begin
          if (fields.size() != 7) begin
            parse_error(n + 1, "X needs seq, bcid, bc0, faults, towers and timing bits");
          end else begin
            if (fields[1] == "-") number = NO_SEQUENCE;
            else if (!parse_dec(fields[1], number)) parse_error(n + 1, "bad sequence number");
            command.arg[0] = number;
            if (!parse_number(fields[2], value) || value >= (1 << BCID_W))
              parse_error(n + 1, "bad crossing ID");
            command.arg[1] = longint'(value);
            if (fields[3] != "0" && fields[3] != "1") parse_error(n + 1, "bad bc0 flag");
            command.arg[2] = (fields[3] == "1") ? 1 : 0;
            if (!parse_hex(fields[4], FAULT_DIGITS, wide, care) || care[4*FAULT_DIGITS-1:0] != '1)
              parse_error(n + 1, "bad fault field");
            for (int link = 0; link < NUM_LINKS; link++) begin
              if (int'(wide[4*link+:4]) > FAULT_LAST)
                parse_error(n + 1, $sformatf("unknown fault code on link %0d", link));
            end
            command.faults = wide[4*FAULT_DIGITS-1:0];
            if (!parse_towers(fields[5], towers)) parse_error(n + 1, "bad tower field");
            if (!parse_timing(fields[6], timing)) parse_error(n + 1, "bad timing field");
            command.towers = tower_sets.size();
            tower_sets.push_back(towers);
            timing_sets.push_back(timing);
            crossings_total++;
          end
        end
        "K": if (fields.size() != 1) parse_error(n + 1, "K takes no field");
        "L", "T", "S", "D", "A": begin
          if (fields.size() != 2 || !parse_dec(fields[1], number)) begin
            parse_error(n + 1, {fields[0], " needs one decimal field"});
          end else begin
            command.arg[0] = number;
            if (((command.kind == "L" || command.kind == "A") && number >= XING)
                || (command.kind == "T" && number > longint'(PERCENT))
                || (command.kind == "S" && (number < 1 || number >= XING)))
              parse_error(n + 1, "value out of range");
          end
        end
        "A": begin
          if (fields.size() != 2 || !parse_dec(fields[1], number) || number >= XING) begin
            parse_error(n + 1, "A needs one phase below the crossing length");
          end else begin
            command.arg[0] = number;
          end
        end
        "Q": begin
          if (fields.size() != 3 || !parse_dec(fields[1], number)) begin
            parse_error(n + 1, "Q needs phase and cycles");
          end else begin
            command.arg[0] = number;
            if (!parse_dec(fields[2], number) || command.arg[0] >= XING || number < 1)
              parse_error(n + 1, "bad Q phase or length");
            command.arg[1] = number;
          end
        end
        "B": begin
          if (fields.size() != 3 && fields.size() != 4) begin
            parse_error(n + 1, "B needs seq, phase and an optional bc0");
          end else begin
            if (fields[1] == "-") number = NO_SEQUENCE;
            else if (!parse_dec(fields[1], number)) parse_error(n + 1, "bad sequence number");
            command.arg[0] = number;
            if (!parse_dec(fields[2], number) || number < 1 || number >= XING)
              parse_error(n + 1, "bad B phase");
            command.arg[1] = number;
            command.arg[2] = 0;
            if (fields.size() == 4) begin
              if (!parse_dec(fields[3], number) || number > 1) parse_error(n + 1, "bad B bc0");
              command.arg[2] = number;
            end
          end
        end
        "Z": begin
          if (fields.size() != 3 || !parse_dec(fields[1], number)) begin
            parse_error(n + 1, "Z needs cycles and phase");
          end else begin
            command.arg[0] = number;
            if (!parse_dec(fields[2], number) || number >= XING || command.arg[0] == 0)
              parse_error(n + 1, "bad Z phase or length");
            command.arg[1] = number;
          end
        end
        default: parse_error(n + 1, {"unknown command ", fields[0]});
      endcase
      commands_seen = 1;
      script.push_back(command);
    end
    ok = errors == first_error;
  endtask

  // Apply the parameters and check their ranges
  task automatic apply_parameters(output bit ok);
    int align;
    int skew_max;
    ok = 1;
    foreach (parameter_set[name]) begin
      if (name != "instance" && name != "align_delay" && name != "ready_pct" && name != "seed"
          && name != "ready_pattern" && name != "busy_check" && !(name.len() > 4 && name.substr(
              0, 3
          ) == "skew")) begin
        errors++;
        complain($sformatf("stim.txt: unknown parameter %s", name));
        ok = 0;
      end
    end
    if (!parameter_set.exists("align_delay")) begin
      errors++;
      complain("stim.txt: parameter align_delay missing");
      ok = 0;
      return;
    end
    align = parameter_set["align_delay"];
    if (align < ALIGN_DELAY_MIN || align > ALIGN_DELAY_MAX) begin
      errors++;
      complain($sformatf("stim.txt: align_delay %0d out of range", align));
      ok = 0;
    end
    if (parameter_set.exists("instance")) instance_id = INSTANCE_W'(parameter_set["instance"]);
    if (parameter_set.exists("instance") && parameter_set["instance"] >= NUM_INSTANCES) begin
      errors++;
      complain($sformatf("stim.txt: instance %0d out of range", parameter_set["instance"]));
      ok = 0;
    end
    skew_max = 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      string name;
      name = $sformatf("skew%0d", link);
      if (parameter_set.exists(name)) skew[link] = parameter_set[name];
      if (skew[link] > SKEW_MAX) begin
        errors++;
        complain($sformatf("stim.txt: %s = %0d out of range", name, skew[link]));
        ok = 0;
      end
      if (skew[link] > skew_max) skew_max = skew[link];
    end
    if (parameter_set.exists("ready_pct")) begin
      if (parameter_set["ready_pct"] > PERCENT) begin
        errors++;
        complain("stim.txt: ready_pct out of range");
        ok = 0;
      end
      u_sink.set_ready_percent(0, parameter_set["ready_pct"]);
    end
    if (parameter_set.exists("ready_pattern") && parameter_set["ready_pattern"] != 0) begin
      u_sink.use_pattern(parameter_set.exists("seed") ? parameter_set["seed"] : 0);
      note("sink ready from the fixed pattern");
    end
    if (parameter_set.exists("busy_check") && parameter_set["busy_check"] != 0) u_busy_chk.enable();
    u_scoreboard.configure(longint'(align), longint'(skew_max), end_cycle);
    align_delay = align;
    latest_arrival = skew_max;
    note($sformatf("instance %0d, ALIGN_DELAY %0d, latest link arrival %0d, ready %0d%%, seed %0d",
             instance_id, align, skew_max, parameter_set.exists("ready_pct"
             ) ? parameter_set["ready_pct"] : PERCENT, parameter_set.exists("seed"
             ) ? parameter_set["seed"] : 0));
  endtask

  // Cycle at which the script ends, and a bound for the watchdog
  function automatic longint script_end(output longint apb_transfers);
    longint next_start;
    next_start = FIRST_CROSSING;
    apb_transfers = 0;
    foreach (script[k]) begin
      case (script[k].kind)
        "D": next_start += script[k].arg[0];
        "S": next_start += script[k].arg[0];
        "X": next_start += XING;
        "W", "R", "K", "U", "H": apb_transfers++;
        default: ;
      endcase
    end
    return next_start;
  endfunction

  // Give the neighbour model the frame cycle of every listed crossing whose lock has been played
  function automatic void place_words();
    longint frame;
    for (int index = u_neighbour.next_unplaced(); index >= 0; index = u_neighbour.next_unplaced()) begin
      frame = u_scoreboard.listed_frame_cycle(index);
      if (frame < 0) break;
      u_neighbour.place_next(frame);
    end
  endfunction

  task automatic wait_cycle(input longint at);
    while (cycle < at) @(posedge clk);
  endtask

  // Play one crossing and the commands queued in front of it
  task automatic play_crossing(input command_t crossing, input longint start, input int pending[$],
                               inout bit restart);
    bit reset_here;
    longint pinned;
    command_t bare[$];
    if (cycle > start - LEAD) begin
      errors++;
      complain($sformatf("crossing at cycle %0d scheduled late (cycle %0d)", start, cycle));
    end
    wait_cycle(start - LEAD);
    u_sink.set_origin(start);

    reset_here = 0;
    pinned = -1;
    foreach (pending[p]) begin
      command_t command;
      longint   earliest;
      command = script[pending[p]];
      earliest = (pinned >= 0) ? pinned : start;
      case (command.kind)
        "A": pinned = start + command.arg[0];
        "W":
        u_apb.post_write(APB_ADDR_W'(command.arg[0]), APB_DATA_W'(command.arg[1]),
                         APB_STRB_W'(command.arg[2]), command.arg[3] != 0, earliest);
        "R":
        if (command.arg[5] != 0)
          u_apb.post_read_either(APB_ADDR_W'(command.arg[0]), APB_DATA_W'(command.arg[1]),
                                 APB_DATA_W'(command.arg[4]), APB_DATA_W'(command.arg[2]),
                                 command.arg[3] != 0, earliest);
        else
          u_apb.post_read(APB_ADDR_W'(command.arg[0]), APB_DATA_W'(command.arg[1]),
                          APB_DATA_W'(command.arg[2]), command.arg[3] != 0, earliest);
        "K": u_apb.post_write(REG_CTRL, APB_DATA_W'(1) << CTRL_MENU_ARM, '1, 0, earliest);
        "U":
        u_apb.post_cut_write(APB_ADDR_W'(command.arg[2]), APB_DATA_W'(command.arg[3]),
                             APB_STRB_W'(command.arg[4]), command.arg[5] != 0,
                             start + command.arg[0], int'(command.arg[1]));
        "L": begin
          u_l1a.pulse(start + command.arg[0]);
          accepts++;
        end
        "T": u_sink.set_ready_percent(start, int'(command.arg[0]));
        "Q": u_apb.post_probe(REG_IDENT, start + command.arg[0], int'(command.arg[1]));
        "H":
        u_apb.post_held(command.arg[1] != 0, APB_ADDR_W'(command.arg[2]), APB_DATA_W'(command.arg[3]),
                        APB_STRB_W'(command.arg[4]), command.arg[5] != 0, start + command.arg[0],
                        int'(command.arg[6]));
        "Z": begin
          u_timing.schedule_reset(start + command.arg[1], command.arg[0]);
          reset_here = 1;
          resets++;
        end
        "B": bare.push_back(command);
        default: ;
      endcase

      // Pin the transfer that follows an A line to its setup cycle
      if (pinned >= 0 && command.kind inside {"W", "R", "K"}) begin
        u_apb.pin_last();
        pinned = -1;
      end
    end
    if (pinned >= 0) begin
      errors++;
      complain($sformatf("an A line with no transfer after it, in front of the crossing at cycle %0d", start));
    end

    u_timing.schedule_strobe(start, crossing.arg[2] != 0);
    foreach (bare[b]) u_timing.schedule_strobe(start + bare[b].arg[1], bare[b].arg[2][0]);
    links_start = start;
    links_bcid  = BCID_W'(crossing.arg[1]);
    for (int link = 0; link < NUM_LINKS; link++) begin
      links_fault[link] = int'(crossing.faults[link]);
    end
    for (int col = 0; col < NUM_COLS; col++) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        links_towers[col][row] = tower_sets[crossing.towers][row][col];
      end
    end
    links_timing = timing_sets[crossing.towers];
    ->links_go;

    // Crossings whose strobe falls in a reset are not seen. A strobe that starts no crossing, as
    // in the access cycle of a resync or off the phase of a lock, carries no sequence number and
    // opens no lock, and the restart waits for the next crossing.
    if (!u_timing.in_reset(start) && crossing.arg[0] != NO_SEQUENCE) begin
      u_scoreboard.add_crossing(crossing.arg[0], start, restart);
      place_words();
      restart = 0;
    end

    // Open the lock of a strobe without link frames
    foreach (bare[b]) begin
      if (!u_timing.in_reset(start + bare[b].arg[1]) && bare[b].arg[0] != NO_SEQUENCE) begin
        u_scoreboard.add_crossing(bare[b].arg[0], start + bare[b].arg[1], restart);
        place_words();
        restart = 0;
      end
    end
    if (reset_here) restart = 1;
    crossings++;
    if (crossings % PROGRESS_EVERY == 0) begin
      note($sformatf("crossing %0d of %0d at cycle %0d, frames checked %0d, events checked %0d",
               crossings, crossings_total, start, u_scoreboard.frames_checked,
               u_scoreboard.events_checked));
    end
  endtask

  // Play the commands in front of the leading D while no strobe runs, and move the traffic back
  // by the time they took
  task automatic play_setup(input int pending[$], inout longint next_start);
    longint shift;
    foreach (pending[p]) begin
      command_t command;
      command = script[pending[p]];
      case (command.kind)
        "W":
        u_apb.post_write(APB_ADDR_W'(command.arg[0]), APB_DATA_W'(command.arg[1]),
                         APB_STRB_W'(command.arg[2]), command.arg[3] != 0, next_start);
        "R":
        u_apb.post_read(APB_ADDR_W'(command.arg[0]), APB_DATA_W'(command.arg[1]),
                        APB_DATA_W'(command.arg[2]), command.arg[3] != 0, next_start);
        "K": u_apb.post_write(REG_CTRL, APB_DATA_W'(1) << CTRL_MENU_ARM, '1, 0, next_start);
        default: begin
          errors++;
          complain($sformatf("stim.txt line %0d: only W, R and K may come before the leading D", command.line));
        end
      endcase
    end
    wait_cycle(next_start);
    while (!u_apb.idle()) @(posedge clk);
    shift = cycle + 1 - next_start;
    next_start += shift;
    end_cycle += shift;
    u_scoreboard.delay_window(shift);
    note($sformatf("%0d setup transfers done before traffic at cycle %0d", pending.size(), cycle));
  endtask

  // Start the traffic of every instance of a ring in the same cycle, the latest one planned
  task automatic join_ring(inout longint next_start);
    longint shift;
    ring_planned = next_start;
    while (ring_start < 0) @(posedge clk);
    shift = ring_start - next_start;
    next_start = ring_start;
    end_cycle += shift;
    watchdog_limit += shift;
    u_scoreboard.delay_window(shift);
    note($sformatf("traffic of the ring starts at cycle %0d, %0d cycles after this instance's plan",
                   ring_start, shift));
  endtask

  task automatic play();
    longint next_start;
    int     pending    [$];
    bit     restart;
    next_start = FIRST_CROSSING;
    restart = 0;
    foreach (script[k]) begin
      case (script[k].kind)
        "D": begin
          if (crossings == 0 && pending.size() != 0) begin
            play_setup(pending, next_start);
            pending = {};
          end
          next_start += script[k].arg[0];
        end
        "S": begin
          next_start += script[k].arg[0];
          pending.push_back(k);
        end
        "X": begin
          if (RING && crossings == 0) join_ring(next_start);
          play_crossing(script[k], next_start, pending, restart);
          pending = {};
          next_start += XING;
        end
        default: pending.push_back(k);
      endcase
    end
    if (pending.size() != 0) begin
      errors++;
      complain("stim.txt: commands after the last crossing are never played");
    end
  endtask

  function automatic int total_errors();
    int sum;
    sum = errors + u_scoreboard.errors + u_apb.errors + u_l1a.errors + u_timing.errors
        + u_port_chk.failures + u_busy_chk.errors + u_neighbour.errors;
    foreach (link_errors[i]) sum += link_errors[i];
    return sum;
  endfunction

  // Close the records of the run, give its summary and return its error count
  task automatic close(output int failed);
    u_scoreboard.publish();
    u_neighbour.publish();
    note($sformatf("%0d crossings played, %0d accepts, %0d resets, %0d APB writes, %0d reads (%0d refused as expected or not), %0d probes in reset, %0d held through a reset, %0d port check failures",
        crossings, accepts, resets, u_apb.writes, u_apb.reads, u_apb.refused, u_apb.probes,
        u_apb.held, u_port_chk.failures));
    if (u_apb.cut_writes != 0 || u_apb.either_reads != 0) begin
      note($sformatf("%0d table writes met a reset (%0d completed before it), %0d reads of an undecided word (%0d returned the written value)",
          u_apb.cut_writes, u_apb.cut_completed, u_apb.either_reads, u_apb.either_other));
    end
    failed = total_errors();
    if (failed != 0) complain($sformatf("%0d errors", failed));
  endtask

  // Check that the neighbour words list exactly the crossings of the expected frames, whole or cut
  function automatic bit words_match_frames();
    if (u_neighbour.lines_listed() != u_scoreboard.listed.size()) begin
      complain($sformatf("neighbour.txt lists %0d crossings, expect.txt %0d frames and %0d cut frames",
                         u_neighbour.lines_listed(), u_scoreboard.frames_listed,
                         u_scoreboard.cuts_listed));
      return 0;
    end
    foreach (u_scoreboard.listed[n]) begin
      if (u_neighbour.line_seq(n) != u_scoreboard.listed[n].seq) begin
        complain($sformatf("neighbour.txt crossing %0d is %0d in expect.txt", n,
                           u_scoreboard.listed[n].seq));
        return 0;
      end
    end
    return 1;
  endfunction

  // Load the case, play it, drain the outputs and judge
  task automatic run(input string folder, input string name, input int instance_expected);
    bit     ok;
    longint apb_transfers;
    longint drain_end;

    ring_planned = -1;
    case_dir = folder;
    tag = name;
    note($sformatf("case %s", case_dir));
    load_script(ok);
    if (!ok) return;
    end_cycle = script_end(apb_transfers);
    watchdog_limit = end_cycle + APB_CYCLES * apb_transfers + WATCHDOG_MARGIN;
    apply_parameters(ok);
    if (!ok) return;
    if (instance_expected >= 0 && int'(instance_id) != instance_expected) begin
      errors++;
      complain($sformatf("stim.txt gives instance %0d, expected %0d", instance_id,
                         instance_expected));
      return;
    end
    u_scoreboard.load(case_dir, ok);
    if (!ok) begin
      errors++;
      return;
    end
    u_neighbour.load(case_dir, {tag, " neighbour"}, !RING, ok);
    if (!ok) return;
    if (!words_match_frames()) begin
      errors++;
      return;
    end
    if (crossings_total == 0) begin
      errors++;
      complain("stim.txt plays no crossing");
      return;
    end
    note($sformatf("%0d commands, %0d crossings, %0d frames and %0d events expected, script ends at cycle %0d",
        script.size(), crossings_total, u_scoreboard.frames_listed, u_scoreboard.events_listed,
        end_cycle));

    play();

    // Let the last frames out and drain the readout
    wait_cycle(end_cycle);
    while (!u_apb.idle()) @(posedge clk);
    wait_cycle(cycle + BEATS + 1);
    if (u_sink.ready_percent == 0) u_sink.set_ready_percent(cycle + LEAD, PERCENT);
    drain_end = cycle + DRAIN_CYCLES;
    while (u_scoreboard.events_pending() != 0 && cycle < drain_end) @(posedge clk);
    wait_cycle(cycle + TAIL_CYCLES);

    u_busy_chk.report();
    if (u_busy_chk.enabled) u_scoreboard.check_figure("dropped", u_busy_chk.dropped);
    u_scoreboard.finish(crossings, accepts);
    u_neighbour.finish();
  endtask

endmodule
