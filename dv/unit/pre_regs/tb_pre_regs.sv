// Preprocessor register and spy testbench

module tb_pre_regs;
  import ery_pkg::*;
  import ery_pre_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RESET_CYCLES = 6;
  localparam int CHANNELS = 64;
  localparam int SPY_WORDS = 128;
  localparam int SPY_FRAMES = 16;
  localparam int MAX_SPY_WAIT = 12;
  localparam int TAG_ORBIT = 20;
  localparam int COUNTERS = 6 + CHANNELS;

  // Register map of the specification
  localparam logic [15:0] IDENT = 16'h0000;
  localparam logic [15:0] VERSION = 16'h0004;
  localparam logic [15:0] CTRL = 16'h0008;
  localparam logic [15:0] STATUS = 16'h000C;
  localparam logic [15:0] ORBIT_LENGTH = 16'h0014;
  localparam logic [15:0] ADC_DELAY = 16'h0018;
  localparam logic [15:0] SPY_BCID = 16'h001C;
  localparam logic [15:0] COUNTER_BASE = 16'h0040;
  localparam logic [15:0] SAT_HIGH = 16'h0800;
  localparam logic [15:0] TIMING_LIMIT = 16'h0804;
  localparam logic [15:0] TIMING_MIN_ET = 16'h0808;
  localparam logic [15:0] LINK_CFG = 16'h080C;
  localparam logic [15:0] CHANNEL_BASE = 16'h1000;
  localparam logic [15:0] RATE_BASE = 16'h2000;
  localparam logic [15:0] SPY_BASE = 16'h4000;
  localparam logic [31:0] IDENT_VALUE = 32'h4552_5950;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int RESYNC = 0;
  localparam int SET_ARM = 2;
  localparam int COUNTER_CLEAR = 3;
  localparam int SPY_ARM = 4;

  // Counter slots of the reference, in address order, then the rate counters
  localparam int MISSING = 0;
  localparam int BEAT_ERRORS = 1;
  localparam int SAT_PULSES = 2;
  localparam int ERROR_FRAMES = 3;
  localparam int STROBE_ERRORS = 4;
  localparam int BC0_ERRORS = 5;
  localparam int RATE = 6;

  typedef struct {
    logic [29:0] coef;
    logic [18:0] pedestal;
    logic [11:0] gain;
    logic [7:0]  noise_cut;
    logic        mask;
  } channel_ref_t;

  typedef struct {
    logic [9:0]  sat_high;
    logic [11:0] timing_limit;
    logic [7:0]  timing_min_et;
    logic [4:0]  core_id;
    logic [4:0]  halo_id;
    logic        halo_enable;
  } block_ref_t;

  typedef struct {
    bit                    valid;
    bit                    write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    bit                    refused;
    bit                    spy;
    logic [APB_DATA_W-1:0] rdata;
    longint                setup;
  } pending_t;

  logic clk;
  longint cycle;
  logic rst_n = 1'b0;
  string test_name;
  int errors = 0;
  int checks = 0;

  // Units
  ery_pre_ctrl_if ctrl ();
  ery_pre_set_if settings ();
  ery_pre_count_if counts ();
  ery_pre_beat_if beats ();
  ery_pre_spy_if spy ();

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_STRB_W-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  tb_clock u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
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

  ery_pre_regs u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .ctrl    (ctrl),
      .settings(settings),
      .counts  (counts),
      .spy     (spy)
  );

  ery_pre_spy u_spy (
      .clk  (clk),
      .rst_n(rst_n),
      .beats(beats),
      .spy  (spy)
  );

  // Reference state, as held in the current cycle
  channel_ref_t shadow_ref[CHANNELS];
  channel_ref_t active_ref[CHANNELS];
  block_ref_t shadow_block_ref;
  block_ref_t active_block_ref;
  logic [11:0] orbit_ref;
  logic [3:0] adc_delay_ref;
  logic [11:0] spy_bcid_ref;
  bit armed_ref;
  bit in_flight_ref;
  bit configured_ref;
  logic [31:0] count_ref[COUNTERS];
  pending_t pending;
  longint spy_setup = -1;
  int spy_waits_max = 0;
  int spy_reads = 0;
  int spy_old_reads = 0;
  int switches = 0;
  int clears = 0;
  int refusals_seen = 0;

  // Spy reference
  logic [11:0] spy_bcid_at[longint];
  logic [81:0] spy_image[SPY_WORDS];
  logic [81:0] spy_new[SPY_WORDS];
  bit spy_written[SPY_WORDS];
  bit spy_captured = 0;
  bit spy_armed_ref = 0;
  bit spy_done_ref = 0;
  bit spy_capturing = 0;
  longint spy_arm_cycle = 0;
  int spy_frame = 0;
  int captures = 0;
  int capture_first_bcid[$];

  // Stimulus of the unit side
  longint lock_strobe = -1;
  int lock_delay = 0;
  bit frames_on = 0;
  longint frames_stop = -1;
  longint set_started_at = -1;
  longint set_load_at = -1;
  int event_percent = 0;
  bit header_events = 0;

  // Beat slot of cycle c under the current lock
  function automatic bit beat_slot(longint at, output int beat, output longint crossing);
    longint offset;
    beat = 0;
    crossing = 0;
    if (lock_strobe < 0 || !frames_on) return 0;
    offset = at - lock_strobe - lock_delay - PRE_INPUT_DEPTH;
    if (offset < 0) return 0;
    crossing = offset / 10;
    beat = int'(offset % 10);
    if (frames_stop >= 0 && lock_strobe + 10 * crossing >= frames_stop) return 0;
    return beat < 8;
  endfunction

  // Drive the unit side for the next cycle
  logic [PRE_LANES-1:0][ADC_SAMPLE_W-1:0] samples_next;
  bit in_order_frame;

  always @(posedge clk) begin
    int beat;
    longint crossing;
    bit slot;
    slot = beat_slot(cycle + 1, beat, crossing);
    ctrl.phase_locked <= lock_strobe >= 0 && cycle + 1 > lock_strobe;
    ctrl.bcid_locked <= lock_strobe >= 0 && cycle + 1 > lock_strobe + 10;
    ctrl.set_started <= cycle + 1 == set_started_at;
    ctrl.set_load <= cycle + 1 == set_load_at;
    ctrl.strobe_err <= ($urandom % 100) < event_percent;
    ctrl.bc0_err <= ($urandom % 100) < event_percent;
    ctrl.missing <= ($urandom % 100) < event_percent;
    ctrl.beat_error <= ($urandom % 100) < event_percent;
    counts.header <= header_events && ((cycle + 1) % 10 == 3);
    counts.rate <= {$urandom, $urandom};
    counts.sat_pulses <= 7'($urandom % 65);
    counts.error_frame <= $urandom % 2;

    // Beats of the expected frames, with random samples and errors
    for (int lane = 0; lane < PRE_LANES; lane++) begin
      samples_next[lane] = 10'($urandom);
    end
    if (slot && beat == 0) begin
      in_order_frame = 1;
    end
    if (slot && ($urandom % 16) == 0) begin
      in_order_frame = 0;
    end
    beats.valid <= slot;
    beats.beat <= slot ? 3'(beat) : '0;
    beats.samples <= slot ? samples_next : '0;
    beats.error <= slot && ($urandom % 8) == 0;
    beats.in_order <= slot && in_order_frame;
    beats.first <= slot && crossing == 0;
    beats.send <= slot;
    beats.bcid <= 12'(crossing % TAG_ORBIT);
    beats.decision_bcid <= 12'((crossing + TAG_ORBIT - 3) % TAG_ORBIT);
  end

  initial begin
    ctrl.phase_locked = 1'b0;
    ctrl.bcid_locked = 1'b0;
    ctrl.set_started = 1'b0;
    ctrl.set_load = 1'b0;
    ctrl.strobe_err = 1'b0;
    ctrl.bc0_err = 1'b0;
    ctrl.missing = 1'b0;
    ctrl.beat_error = 1'b0;
    counts.header = 1'b0;
    counts.rate = '0;
    counts.sat_pulses = '0;
    counts.error_frame = 1'b0;
    beats.valid = 1'b0;
    beats.beat = '0;
    beats.samples = '0;
    beats.error = 1'b0;
    beats.in_order = 1'b0;
    beats.first = 1'b0;
    beats.send = 1'b0;
    beats.bcid = '0;
    beats.decision_bcid = '0;
  end

  function automatic void fail(string message);
    $error("tb_pre_regs: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Reference register file
  function automatic void reset_reference();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      shadow_ref[channel] = '{coef: '0, pedestal: '0, gain: '0, noise_cut: '0, mask: 1'b1};
      active_ref[channel] = shadow_ref[channel];
    end
    shadow_block_ref = '{default: '0};
    active_block_ref = '{default: '0};
    orbit_ref = 12'd3564;
    adc_delay_ref = '0;
    spy_bcid_ref = '0;
    armed_ref = 0;
    in_flight_ref = 0;
    configured_ref = 0;
    for (int slot = 0; slot < COUNTERS; slot++) count_ref[slot] = '0;
    pending.valid = 0;
    spy_captured = 0;
    spy_armed_ref = 0;
    spy_done_ref = 0;
    spy_capturing = 0;
  endfunction

  function automatic logic [31:0] status_ref();
    logic [31:0] word;
    word = '0;
    word[0] = ctrl.phase_locked;
    word[1] = ctrl.bcid_locked;
    word[2] = armed_ref;
    word[3] = in_flight_ref;
    word[4] = configured_ref;
    word[5] = spy_armed_ref;
    word[6] = spy_done_ref;
    return word;
  endfunction

  // Classify an address: 0 unmapped, 1 read-only, 2 read-write, 3 shadow, 4 spy, 5 CTRL
  function automatic int kind_of(logic [15:0] addr);
    if (addr == CTRL) return 5;
    if (addr == IDENT || addr == VERSION || addr == STATUS) return 1;
    if (addr == ORBIT_LENGTH || addr == ADC_DELAY || addr == SPY_BCID) return 2;
    if (addr >= COUNTER_BASE && addr <= 16'h0054) return 1;
    if (addr >= SAT_HIGH && addr <= LINK_CFG) return 3;
    if (addr >= CHANNEL_BASE && addr < CHANNEL_BASE + 16 * CHANNELS) return addr[3:2] == 2'd3 ? 0 : 3;
    if (addr >= RATE_BASE && addr < RATE_BASE + 4 * CHANNELS) return 1;
    if (addr >= SPY_BASE && addr < SPY_BASE + 16 * SPY_WORDS) return addr[3:2] == 2'd3 ? 0 : 4;
    return 0;
  endfunction

  function automatic logic [31:0] read_ref(logic [15:0] addr);
    int channel;
    logic [31:0] word;
    word = '0;
    channel = int'((addr - CHANNEL_BASE) >> 4);
    if (addr == IDENT) word = IDENT_VALUE;
    else if (addr == VERSION) word = VERSION_VALUE;
    else if (addr == STATUS) word = status_ref();
    else if (addr == ORBIT_LENGTH) word = 32'(orbit_ref);
    else if (addr == ADC_DELAY) word = 32'(adc_delay_ref);
    else if (addr == SPY_BCID) word = 32'(spy_bcid_ref);
    else if (addr >= COUNTER_BASE && addr <= 16'h0054) word = count_ref[(addr - COUNTER_BASE) >> 2];
    else if (addr == SAT_HIGH) word = 32'(shadow_block_ref.sat_high);
    else if (addr == TIMING_LIMIT) word = 32'(shadow_block_ref.timing_limit);
    else if (addr == TIMING_MIN_ET) word = 32'(shadow_block_ref.timing_min_et);
    else if (addr == LINK_CFG) begin
      word[4:0] = shadow_block_ref.core_id;
      word[12:8] = shadow_block_ref.halo_id;
      word[16] = shadow_block_ref.halo_enable;
    end else if (kind_of(addr) == 3) begin
      case (addr[3:2])
        2'd0: word = 32'(shadow_ref[channel].coef);
        2'd1: word = 32'(signed'(shadow_ref[channel].pedestal));
        default: begin
          word[11:0] = shadow_ref[channel].gain;
          word[23:16] = shadow_ref[channel].noise_cut;
          word[31] = shadow_ref[channel].mask;
        end
      endcase
    end else if (addr >= RATE_BASE && addr < RATE_BASE + 4 * CHANNELS) begin
      word = count_ref[RATE+int'((addr - RATE_BASE) >> 2)];
    end
    return word;
  endfunction

  function automatic bit refused_ref(bit write, logic [15:0] addr, logic [31:0] data,
                                     logic [3:0] strb);
    int kind;
    kind = kind_of(addr);
    if (kind == 0) return 1;
    if (!write) return 0;
    if (strb != 4'hF) return 1;
    if (kind == 1 || kind == 4) return 1;
    if (kind == 3 && (armed_ref || in_flight_ref)) return 1;
    if (kind == 5 && data[SET_ARM] && (armed_ref || in_flight_ref)) return 1;
    if (addr == ORBIT_LENGTH && data[11:0] < 12'd16) return 1;
    if (addr == ADC_DELAY && data[3:0] > 4'd9) return 1;
    return 0;
  endfunction

  function automatic void write_ref(logic [15:0] addr, logic [31:0] data);
    int channel;
    channel = int'((addr - CHANNEL_BASE) >> 4);
    if (addr == ORBIT_LENGTH) orbit_ref = data[11:0];
    else if (addr == ADC_DELAY) adc_delay_ref = data[3:0];
    else if (addr == SPY_BCID) spy_bcid_ref = data[11:0];
    else if (addr == SAT_HIGH) shadow_block_ref.sat_high = data[9:0];
    else if (addr == TIMING_LIMIT) shadow_block_ref.timing_limit = data[11:0];
    else if (addr == TIMING_MIN_ET) shadow_block_ref.timing_min_et = data[7:0];
    else if (addr == LINK_CFG) begin
      shadow_block_ref.core_id = data[4:0];
      shadow_block_ref.halo_id = data[12:8];
      shadow_block_ref.halo_enable = data[16];
    end else if (kind_of(addr) == 3) begin
      case (addr[3:2])
        2'd0: shadow_ref[channel].coef = data[29:0];
        2'd1: shadow_ref[channel].pedestal = data[18:0];
        default: begin
          shadow_ref[channel].gain = data[11:0];
          shadow_ref[channel].noise_cut = data[23:16];
          shadow_ref[channel].mask = data[31];
        end
      endcase
    end
  endfunction

  // Compare the active settings the unit gives with the reference
  function automatic void check_settings();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      pre_channel_t got;
      got = settings.channel[channel];
      if (30'(got.coef) !== active_ref[channel].coef || got.pedestal !== active_ref[channel].pedestal
          || got.gain !== active_ref[channel].gain || got.noise_cut !== active_ref[channel].noise_cut
          || got.mask !== active_ref[channel].mask) begin
        fail($sformatf("active channel %0d differs from the last switch", channel));
        break;
      end
    end
    if (settings.block.sat_high !== active_block_ref.sat_high
        || settings.block.timing_limit !== active_block_ref.timing_limit
        || settings.block.timing_min_et !== active_block_ref.timing_min_et
        || settings.block.core_link_id !== active_block_ref.core_id
        || settings.block.halo_link_id !== active_block_ref.halo_id
        || settings.block.halo_enable !== active_block_ref.halo_enable) begin
      fail("active block settings differ from the last switch");
    end
    if (settings.configured !== configured_ref) begin
      fail($sformatf("configured is %b, expected %0d", settings.configured, configured_ref));
    end
  endfunction

  // Spy word of a beat as the specification lays it out
  function automatic logic [31:0] spy_part_of(logic [81:0] word, int part);
    logic [95:0] wide;
    wide = 96'(word);
    return wide[32*part+:32];
  endfunction

  // Check and advance the reference at the end of every cycle
  always @(posedge clk) begin
    bit access_done;
    logic [15:0] done_addr;
    logic [31:0] done_data;
    bit command_write;
    logic [31:0] command;
    int beat;
    longint crossing;
    longint start;

    spy_bcid_at[cycle] = spy_bcid_ref;
    if (!rst_n) begin
      if (cycle > 0 && (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0)) fail("APB answered in reset");
      reset_reference();
    end else begin
      // Outputs held in this cycle
      if (ctrl.orbit_length !== orbit_ref) fail("orbit_length differs");
      if (ctrl.adc_delay !== adc_delay_ref) fail("adc_delay differs");
      if (ctrl.set_armed !== armed_ref) fail($sformatf("set_armed %b, expected %0d", ctrl.set_armed, armed_ref));
      check_settings();

      // Response of the transfer set up before
      access_done = 0;
      command_write = 0;
      command = '0;
      if (pready === 1'b1) begin
        if (!pending.valid) begin
          fail("pready without a transfer");
        end else begin
          checks++;
          if (pslverr !== pending.refused) begin
            fail($sformatf("%s %04h: pslverr %b, expected %0d", pending.write ? "write" : "read",
                           pending.addr, pslverr, pending.refused));
          end
          if (pending.refused) refusals_seen++;
          if (pending.spy && !pending.refused) begin
            int waits;
            int word;
            int part;
            bit ok;
            waits = int'(cycle - pending.setup - 1);
            if (waits > spy_waits_max) spy_waits_max = waits;
            if (waits > MAX_SPY_WAIT) fail($sformatf("spy read took %0d wait states", waits));
            word = int'((pending.addr - SPY_BASE) >> 4);
            part = int'(pending.addr[3:2]);
            ok = 0;
            if (prdata === 32'h0 && !spy_captured) ok = 1;
            if (spy_captured && prdata === spy_part_of(spy_image[word], part)) ok = 1;
            if (spy_written[word] && prdata === spy_part_of(spy_new[word], part)) begin
              ok = 1;
              if (spy_capturing) spy_old_reads++;
            end
            if (pending.rdata === 32'h0 && prdata === 32'h0) ok = 1;
            if (!ok) fail($sformatf("spy read %04h returned %08h", pending.addr, prdata));
            spy_reads++;
          end else if (pending.write || pending.refused) begin
            if (prdata !== '0) fail($sformatf("write or refused %04h returned %08h", pending.addr, prdata));
          end else if (prdata !== pending.rdata) begin
            fail($sformatf("read %04h set up in cycle %0d returned %08h, expected %08h",
                           pending.addr, pending.setup, prdata, pending.rdata));
          end
          if (!pending.spy && cycle != pending.setup + 1) fail("register took a wait state");
          if (pending.write && !pending.refused) begin
            access_done = 1;
            done_addr = pending.addr;
            done_data = pending.wdata;
            command_write = pending.addr == CTRL;
            command = pending.wdata;
          end
          pending.valid = 0;
        end
      end

      // Command pulses in the access phase
      if (ctrl.resync !== (command_write && command[RESYNC])) fail("resync pulse differs");

      // Setup phase: the answer is fixed by the state of this cycle
      if (psel === 1'b1 && penable === 1'b0) begin
        pending.valid = 1;
        pending.write = pwrite;
        pending.addr = {paddr[15:2], 2'b00};
        pending.wdata = pwdata;
        pending.refused = refused_ref(pwrite, pending.addr, pwdata, pstrb);
        pending.spy = !pwrite && kind_of(pending.addr) == 4;
        pending.rdata = pending.spy ? (spy_captured ? 32'hx : 32'h0) : read_ref(pending.addr);
        pending.setup = cycle;
      end

      // Spy capture of this cycle's beat
      if (beat_slot(cycle, beat, crossing)) begin
        start = lock_strobe + 10 * crossing;
        if (beat == 0 && spy_armed_ref && !spy_capturing && start >= spy_arm_cycle + 1
            && spy_bcid_at.exists(start) && 12'(crossing % TAG_ORBIT) == spy_bcid_at[start]) begin
          spy_capturing = 1;
          spy_frame = 0;
          capture_first_bcid.push_back(int'(crossing % TAG_ORBIT));
        end
        if (spy_capturing) begin
          int word;
          word = 8 * spy_frame + beat;
          if (beats.valid !== 1'b1 || beats.beat !== 3'(beat)) fail("beat slot not driven");
          spy_new[word] = {beats.in_order, beats.error, beats.samples};
          spy_written[word] = 1;
          if (beat == 7) begin
            spy_frame++;
            if (spy_frame == SPY_FRAMES) begin
              spy_capturing = 0;
              spy_armed_ref = 0;
              spy_done_ref = 1;
              spy_captured = 1;
              captures++;
              for (int index = 0; index < SPY_WORDS; index++) begin
                spy_image[index] = spy_new[index];
                spy_written[index] = 0;
              end
            end
          end
        end
      end

      // Settings switch
      if (ctrl.set_load === 1'b1) begin
        for (int channel = 0; channel < CHANNELS; channel++) active_ref[channel] = shadow_ref[channel];
        active_block_ref = shadow_block_ref;
        in_flight_ref = 0;
        configured_ref = 1;
        switches++;
      end
      if (ctrl.set_started === 1'b1 && armed_ref) begin
        armed_ref = 0;
        in_flight_ref = 1;
      end

      // Counters count the events of this cycle unless a clear is in its access phase
      if (command_write && command[COUNTER_CLEAR]) begin
        for (int slot = 0; slot < COUNTERS; slot++) count_ref[slot] = '0;
        clears++;
      end else begin
        add_count(MISSING, 32'(ctrl.missing));
        add_count(BEAT_ERRORS, 32'(ctrl.beat_error));
        add_count(STROBE_ERRORS, 32'(ctrl.strobe_err));
        add_count(BC0_ERRORS, 32'(ctrl.bc0_err));
        if (counts.header) begin
          add_count(SAT_PULSES, 32'(counts.sat_pulses));
          add_count(ERROR_FRAMES, 32'(counts.error_frame));
          for (int channel = 0; channel < CHANNELS; channel++) begin
            add_count(RATE + channel, 32'(counts.rate[channel]));
          end
        end
      end

      // Writes and the other commands act at the end of the access phase
      if (access_done) begin
        write_ref(done_addr, done_data);
      end
      if (command_write && command[SET_ARM]) armed_ref = 1;
      if (command_write && command[SPY_ARM]) begin
        spy_armed_ref = 1;
        spy_done_ref = 0;
        spy_capturing = 0;
        spy_arm_cycle = cycle;
      end
    end
  end

  function automatic void add_count(int slot, logic [31:0] amount);
    logic [32:0] total;
    total = {1'b0, count_ref[slot]} + {1'b0, amount};
    count_ref[slot] = total[32] ? 32'hFFFF_FFFF : total[31:0];
  endfunction

  // Transfers through the bus model; the reference above checks every answer
  task automatic wr(logic [15:0] addr, logic [31:0] data, bit error = 0, logic [3:0] strb = 4'hF);
    u_apb.write(addr, data, strb, error);
  endtask

  task automatic rd(logic [15:0] addr, bit error = 0);
    u_apb.read(addr, '0, '0, error);
  endtask

  task automatic wait_idle();
    do @(posedge clk); while (!u_apb.idle());
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Register map: reset values, every field, ranges and refusals
  task automatic test_map();
    logic [15:0] unmapped[] = '{16'h0010, 16'h0020, 16'h003C, 16'h0058, 16'h0810, 16'h0FFC,
                                16'h100C, 16'h13FC, 16'h1400, 16'h2100, 16'h3000, 16'h400C,
                                16'h47FC, 16'h4800, 16'h8000, 16'hFFFC};
    logic [15:0] read_only[] = '{IDENT, VERSION, STATUS, 16'h0040, 16'h0044, 16'h0048, 16'h004C,
                                 16'h0050, 16'h0054, RATE_BASE, 16'h20FC, SPY_BASE, 16'h4008};
    $display("tb_pre_regs: reset values");
    rd(IDENT);
    rd(VERSION);
    rd(CTRL);
    rd(STATUS);
    rd(ORBIT_LENGTH);
    rd(ADC_DELAY);
    rd(SPY_BCID);
    for (int addr = 16'h0040; addr <= 16'h0054; addr += 4) rd(16'(addr));
    for (int addr = 16'h0800; addr <= 16'h080C; addr += 4) rd(16'(addr));
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int field = 0; field < 3; field++) rd(CHANNEL_BASE + 16'(16 * channel + 4 * field));
      rd(RATE_BASE + 16'(4 * channel));
    end

    $display("tb_pre_regs: every field written and read back");
    for (int round = 0; round < 2; round++) begin
      for (int addr = 16'h0800; addr <= 16'h080C; addr += 4) wr(16'(addr), $urandom);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        for (int field = 0; field < 3; field++) wr(CHANNEL_BASE + 16'(16 * channel + 4 * field), $urandom);
      end
      for (int addr = 16'h0800; addr <= 16'h080C; addr += 4) rd(16'(addr));
      for (int channel = 0; channel < CHANNELS; channel++) begin
        for (int field = 0; field < 3; field++) rd(CHANNEL_BASE + 16'(16 * channel + 4 * field));
      end
    end
    wr(CHANNEL_BASE + 16'h4, 32'h0004_0000);
    rd(CHANNEL_BASE + 16'h4);
    wr(CHANNEL_BASE + 16'h4, 32'h0003_FFFF);
    rd(CHANNEL_BASE + 16'h4);

    $display("tb_pre_regs: legal ranges");
    wr(ORBIT_LENGTH, 32'd15, 1);
    wr(ORBIT_LENGTH, 32'd16);
    rd(ORBIT_LENGTH);
    wr(ORBIT_LENGTH, 32'hFFFF_F00F, 1);
    wr(ORBIT_LENGTH, 32'hFFFF_FFFF);
    rd(ORBIT_LENGTH);
    wr(ORBIT_LENGTH, 32'd3564);
    wr(ADC_DELAY, 32'd10, 1);
    wr(ADC_DELAY, 32'd15, 1);
    wr(ADC_DELAY, 32'd9);
    rd(ADC_DELAY);
    wr(ADC_DELAY, 32'hFFFF_FFF3);
    rd(ADC_DELAY);
    wr(SPY_BCID, 32'hFFFF_FFFF);
    rd(SPY_BCID);
    wr(SPY_BCID, 32'd0);
    wr(CTRL, 32'h1 << RESYNC);
    wr(CTRL, 32'hFFFF_FFE2);
    rd(STATUS);

    $display("tb_pre_regs: refusals");
    foreach (unmapped[index]) begin
      rd(unmapped[index], 1);
      wr(unmapped[index], $urandom, 1);
    end
    foreach (read_only[index]) wr(read_only[index], $urandom, 1);
    wr(SAT_HIGH, 32'h3FF, 1, 4'b0111);
    wr(ORBIT_LENGTH, 32'd100, 1, 4'b0001);
    wr(CTRL, 32'h1 << COUNTER_CLEAR, 1, 4'b1110);
    rd(SAT_HIGH);
    rd(ORBIT_LENGTH);
    wait_idle();
  endtask

  // Switch handshake, with writes pinned around its start and its load
  task automatic switch_round(int start_offset, int load_offset);
    longint start_at;
    longint load_at;
    for (int index = 0; index < 8; index++) begin
      int channel;
      channel = $urandom % CHANNELS;
      wr(CHANNEL_BASE + 16'(16 * channel + 4 * ($urandom % 3)), $urandom);
    end
    wr(16'h0800 + 16'(4 * ($urandom % 4)), $urandom);
    wr(CTRL, 32'h1 << SET_ARM);
    rd(STATUS);
    wr(CHANNEL_BASE + 16'h8, 32'h1234, 1);
    wr(LINK_CFG, 32'h1_0101, 1);
    wr(CTRL, (32'h1 << SET_ARM) | (32'h1 << COUNTER_CLEAR), 1);
    wr(ORBIT_LENGTH, 32'd3564);

    // Start the switch and probe the cycles around it
    start_at = cycle + 12;
    set_started_at = start_at;
    u_apb.post_write(CHANNEL_BASE + 16'h18, $urandom, 4'hF, 1, start_at + start_offset);
    u_apb.pin_last();
    u_apb.post_read(STATUS, '0, '0, 0, start_at + start_offset + 2);
    u_apb.pin_last();
    wait_idle();
    wait_cycles(4);
    wr(CTRL, 32'h1 << SET_ARM, 1);

    // Load it and probe the cycles around the load
    load_at = cycle + 14;
    set_load_at = load_at;
    u_apb.post_read(STATUS, '0, '0, 0, load_at + load_offset - 2);
    u_apb.pin_last();
    u_apb.post_write(CHANNEL_BASE + 16'h28, $urandom, 4'hF, load_offset <= 0,
                     load_at + load_offset);
    u_apb.pin_last();
    u_apb.post_read(STATUS, '0, '0, 0, load_at + load_offset + 2);
    u_apb.pin_last();
    wait_idle();
    wait_cycles(3);
  endtask

  task automatic test_switch();
    $display("tb_pre_regs: settings switch");
    wr(CTRL, 32'h1 << SET_ARM, 0, 4'hF);
    set_started_at = cycle + 5;
    wait_cycles(8);
    set_load_at = cycle + 5;
    wait_cycles(8);
    rd(STATUS);
    for (int round = 0; round < 6; round++) begin
      switch_round(round % 2 == 0 ? -1 : 0, round % 3 - 1);
    end
    rd(STATUS);
    wr(CHANNEL_BASE + 16'h8, 32'h8000_0000);
  endtask

  // Counters against random events, cleared at random times
  task automatic test_counters(int rounds);
    $display("tb_pre_regs: counters under events, %0d rounds", rounds);
    event_percent = 20;
    header_events = 1;
    for (int round = 0; round < rounds; round++) begin
      int choice;
      choice = $urandom % 10;
      if (choice == 0) begin
        wr(CTRL, 32'h1 << COUNTER_CLEAR);
      end else if (choice < 4) begin
        rd(16'h0040 + 16'(4 * ($urandom % 6)));
      end else begin
        rd(RATE_BASE + 16'(4 * ($urandom % CHANNELS)));
      end
      if ($urandom % 4 == 0) rd(STATUS);
    end
    event_percent = 0;
    header_events = 0;
    wait_cycles(4);
    for (int addr = 16'h0040; addr <= 16'h0054; addr += 4) rd(16'(addr));
    for (int channel = 0; channel < CHANNELS; channel++) rd(RATE_BASE + 16'(4 * channel));
    wr(CTRL, 32'h1 << COUNTER_CLEAR);
    rd(16'h0048);
    rd(RATE_BASE);
  endtask

  // Lock the phase with the given ADC delay and start the frames
  task automatic lock(int delay);
    int edge_case;
    int other;
    frames_stop = cycle + 2;
    wait_cycles(40);
    frames_on = 0;
    lock_strobe = -1;
    wait_cycles(3);

    // Write ADC_DELAY well before the locking strobe, or in the cycle before it or at it
    wr(ADC_DELAY, 32'(delay));
    wait_cycles($urandom % 10);
    edge_case = $urandom % 3;
    lock_delay = delay;
    frames_stop = -1;
    frames_on = 1;
    lock_strobe = cycle + 8;
    if (edge_case != 0) begin
      other = (delay + 1 + $urandom % 9) % 10;
      u_apb.post_write(ADC_DELAY, 32'(other), 4'hF, 0, lock_strobe - 3 + edge_case);
      u_apb.pin_last();
      if (edge_case == 1) lock_delay = other;
    end
    wait_idle();
    wait_cycles(6);
    $display("tb_pre_regs: phase locked at cycle %0d with ADC delay %0d", lock_strobe, lock_delay);
  endtask

  // Start of the next crossing at least lead cycles ahead whose ID is bcid
  function automatic longint next_start(int bcid, int lead);
    longint crossing;
    crossing = (cycle + lead - lock_strobe + 9) / 10;
    while (crossing % TAG_ORBIT != bcid) crossing++;
    return lock_strobe + 10 * crossing;
  endfunction

  // Arm, or write SPY_BCID, with the access phase one cycle before or at a crossing start
  task automatic spy_edge(int round);
    int bcid;
    int offset;
    longint start;
    offset = round % 2 == 0 ? -1 : 0;
    bcid = $urandom % TAG_ORBIT;
    if (round % 4 < 2) begin
      wr(SPY_BCID, bcid);
      start = next_start(bcid, 12);
      u_apb.post_write(CTRL, 32'h1 << SPY_ARM, 4'hF, 0, start + offset - 1);
      u_apb.pin_last();
      $display("tb_pre_regs: arm in cycle %0d, crossing %0d starts in cycle %0d", start + offset,
               bcid, start);
    end else begin
      wr(SPY_BCID, (bcid + TAG_ORBIT / 2) % TAG_ORBIT);
      wr(CTRL, 32'h1 << SPY_ARM);
      start = next_start(bcid, 12);
      u_apb.post_write(SPY_BCID, bcid, 4'hF, 0, start + offset - 1);
      u_apb.pin_last();
      $display("tb_pre_regs: SPY_BCID %0d written in cycle %0d, its crossing starts in cycle %0d",
               bcid, start + offset, start);
    end
    wait_idle();
  endtask

  // Spy captures under frame traffic with reads between and during them
  task automatic test_spy(int captures_wanted);
    $display("tb_pre_regs: spy reads before any capture");
    for (int index = 0; index < 6; index++) begin
      rd(SPY_BASE + 16'(16 * ($urandom % SPY_WORDS) + 4 * ($urandom % 3)));
    end
    lock($urandom % 10);
    for (int index = 0; index < captures_wanted; index++) begin
      int wait_count;
      if (index == captures_wanted / 2) lock($urandom % 10);
      if (index % 2 == 1) begin
        spy_edge(index / 2);
      end else begin
        wr(SPY_BCID, $urandom % TAG_ORBIT);
        wait_cycles($urandom % 20);
        wr(CTRL, 32'h1 << SPY_ARM);
      end

      // Move SPY_BCID or arm again now and then, and read during the capture
      if ($urandom % 4 == 0) begin
        wait_cycles($urandom % 12);
        wr(SPY_BCID, $urandom % TAG_ORBIT);
      end
      if ($urandom % 4 == 0) begin
        wait_cycles($urandom % 80);
        wr(CTRL, 32'h1 << SPY_ARM);
      end
      wait_count = 0;
      while (!spy_done_ref || spy_armed_ref) begin
        if ($urandom % 2 == 0) rd(STATUS);
        rd(SPY_BASE + 16'(16 * ($urandom % SPY_WORDS) + 4 * ($urandom % 3)));
        wait_count++;
        if (wait_count > 2000) begin
          fail("spy capture never done");
          break;
        end
      end
      rd(STATUS);
      for (int word = 0; word < SPY_WORDS; word++) begin
        for (int part = 0; part < 3; part++) rd(SPY_BASE + 16'(16 * word + 4 * part));
      end
      $display("tb_pre_regs: capture %0d done, first crossing ID %0d", captures,
               capture_first_bcid[$]);
    end
  endtask

  initial begin
    int rounds;
    int captures_wanted;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 300;
    if (!$value$plusargs("captures=%d", captures_wanted)) captures_wanted = 2;
    reset_reference();
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("tb_pre_regs: test %s", test_name);

    if (test_name == "map" || test_name == "all") test_map();
    if (test_name == "switch" || test_name == "all") test_switch();
    if (test_name == "counters" || test_name == "all") test_counters(rounds);
    if (test_name == "spy" || test_name == "all") test_spy(captures_wanted);
    wait_idle();
    wait_cycles(4);

    errors += u_apb.errors;
    $display("tb_pre_regs: %0d answers checked, %0d refused, %0d switches, %0d counter clears",
             checks, refusals_seen, switches, clears);
    $display("tb_pre_regs: %0d spy captures, %0d spy reads, at most %0d wait states, %0d reads of a word the capture had written",
             captures, spy_reads, spy_waits_max, spy_old_reads);
    if (checks == 0) fail("no transfer was checked");
    if ((test_name == "spy" || test_name == "all") && captures == 0) fail("no capture");
    if ((test_name == "switch" || test_name == "all") && switches == 0) fail("no switch");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
