// Global sums unit testbench

module tb_gl_sums;
  import ery_pkg::*;
  import ery_gl_pkg::*;
  import tb_gl_cordic_ref_pkg::*;

  localparam int WATCHDOG_CYCLES = 1000000;
  localparam longint ET_MAX = (longint'(1) << IN_ET_W) - 1;
  localparam longint HT_MAX = (longint'(1) << IN_HT_W) - 1;
  localparam longint XY_MAX = (longint'(1) << (IN_EXY_W - 1)) - 1;
  localparam longint XY_MIN = -(longint'(1) << (IN_EXY_W - 1));

  typedef struct {
    logic [GL_INPUTS-1:0][GL_BEAT_W-1:0] beat[GL_BEATS];
    gl_jet_t [GL_JETS-1:0] jets;
    logic [GL_JET_COUNT_W-1:0] jet_count;
    logic [WSUM_W-1:0] shadow_thr;
    logic [WSUM_W-1:0] active_thr;
    logic [GL_TAG_W-1:0] tag;
    logic first;
    logic new_menu;
  } crossing_t;

  typedef struct {
    logic [GL_TAG_W-1:0] tag;
    logic first;
    logic new_menu;
    longint et;
    bit et_sat;
    longint ht;
    bit ht_sat;
    longint ex;
    bit ex_sat;
    longint ey;
    bit ey_sat;
    longint score;
    bit flag;
    longint met;
    int met_phi;
    bit met_sat;
    longint mht;
    int mht_phi;
    bit mht_sat;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;
  int sums_checked = 0;
  int miss_checked = 0;
  string test_name;
  int crossings;
  int jet_lag;
  logic [WSUM_W-1:0] active_thr = '0;
  logic [GL_TAG_W-1:0] tag = '0;
  expect_t sums_expected[$];
  expect_t miss_expected[$];
  crossing_t jet_queue[$];
  int unsigned jet_due[$];

  ery_gl_menu_if menu ();
  ery_gl_beat_if beats ();
  ery_gl_list_if lists ();
  ery_gl_sum_if sums ();

  ery_gl_sums dut (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu.unit),
      .beats(beats.sink),
      .lists(lists.sink),
      .sums(sums.source)
  );

  always #1 clk = !clk;

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  always @(posedge clk) cycle++;

  // Compute a table coefficient at phi 2 pi (g + 0.5) / 96
  function automatic longint table_value(bit sine, int phi);
    real value;
    value = 32768.0 * (sine ? $sin(2.0 * PI * (phi + 0.5) / 96.0)
                            : $cos(2.0 * PI * (phi + 0.5) / 96.0));
    return longint'(value >= 0.0 ? $floor(value + 0.5) : -$floor(-value + 0.5));
  endfunction

  function automatic longint random_bits(int bits);
    return longint'({$urandom, $urandom}) & ((longint'(1) << bits) - 1);
  endfunction

  // Fill the beats and the jet list of one crossing
  function automatic crossing_t make_crossing(string mode);
    crossing_t crossing;
    int used_beats[GL_INPUTS];
    for (int input_index = 0; input_index < GL_INPUTS; input_index++) begin
      case ($urandom_range(9))
        0: used_beats[input_index] = 0;
        1: used_beats[input_index] = $urandom_range(GL_BEATS - 1, 1);
        default: used_beats[input_index] = GL_BEATS;
      endcase
    end
    for (int beat = 0; beat < GL_BEATS; beat++) begin
      for (int input_index = 0; input_index < GL_INPUTS; input_index++) begin
        logic [GL_BEAT_W-1:0] data;
        data = {$urandom, $urandom, $urandom, $urandom};
        if (beat == IN_SUMS_BEAT) begin
          longint et_value = random_bits(IN_ET_W);
          longint ht_value = random_bits(IN_HT_W);
          longint ex_value = random_bits(IN_EXY_W) + XY_MIN;
          longint ey_value = random_bits(IN_EXY_W) + XY_MIN;
          bit saturated = $urandom_range(15) == 0;
          case (mode)
            "extremes": begin
              et_value = ET_MAX;
              ht_value = HT_MAX;
              ex_value = $urandom_range(1) ? XY_MAX : XY_MIN;
              ey_value = $urandom_range(1) ? XY_MAX : XY_MIN;
              saturated = $urandom_range(3) == 0;
            end
            "x_axis": begin
              ey_value = 0;
              saturated = 1'b0;
            end
            "y_axis": begin
              ex_value = 0;
              saturated = 1'b0;
            end
            "zero": begin
              et_value = 0;
              ht_value = 0;
              ex_value = 0;
              ey_value = 0;
              saturated = 1'b0;
            end
            default: ;
          endcase
          data[22:0] = 23'(et_value);
          data[61:32] = 30'(ht_value);
          data[87:64] = 24'(ex_value);
          data[119:96] = 24'(ey_value);
          data[31] = saturated && $urandom_range(1);
          data[63] = saturated && $urandom_range(1);
          data[95] = saturated && $urandom_range(1);
          data[127] = saturated && $urandom_range(1);
        end
        if (beat >= used_beats[input_index]) begin
          data = '0;
        end
        crossing.beat[beat][input_index] = data;
      end
    end

    // Fill the jet list up to its count
    crossing.jet_count = GL_JET_COUNT_W'($urandom_range(GL_JETS));
    for (int slot = 0; slot < GL_JETS; slot++) begin
      gl_jet_t jet;
      jet.et = WSUM_W'(mode == "extremes" ? (longint'(1) << WSUM_W) - 1 :
                       $urandom_range(3) == 0 ? random_bits(8) : random_bits(WSUM_W));
      jet.phi = GL_PHI_W'($urandom_range(RING_PHI - 1));
      jet.eta = ETA_W'($urandom);
      jet.sat = mode == "extremes" ? 1'($urandom) : $urandom_range(15) == 0;
      if (mode == "zero") begin
        jet = '0;
      end
      crossing.jets[slot] = slot < int'(crossing.jet_count) ? jet : '0;
    end
    crossing.shadow_thr = $urandom_range(1) ? WSUM_W'(0) : WSUM_W'(random_bits(WSUM_W - 1));
    crossing.first = $urandom_range(4) == 0;

    // Put jets on the threshold and one count either side of it
    if (mode == "threshold") begin
      crossing.first = 1'b1;
      crossing.shadow_thr = WSUM_W'(random_bits(WSUM_W - 1) + 1);
      for (int slot = 0; slot < int'(crossing.jet_count); slot++) begin
        crossing.jets[slot].et = crossing.shadow_thr + WSUM_W'($urandom_range(2)) - 1'b1;
      end
    end

    // Put 2^14 - AX on the rounding edge of HX
    // An odd multiple of 2^14 times an odd coefficient leaves 2^14 - AX a multiple of 2^15.
    if (mode == "rounding") begin
      crossing.first = 1'b1;
      crossing.shadow_thr = '0;
      for (int slot = 0; slot < int'(crossing.jet_count); slot++) begin
        if (slot < 2) begin
          crossing.jets[slot].et = WSUM_W'((2 * $urandom_range(63) + 1) * 16384);
        end else begin
          crossing.jets[slot] = '0;
        end
      end
      crossing.jet_count = crossing.jet_count > 2 ? GL_JET_COUNT_W'(2) : crossing.jet_count;
    end

    // Mark a first crossing new, and some later ones of its switch
    crossing.new_menu = crossing.first || $urandom_range(3) == 0;
    return crossing;
  endfunction

  // Compute the reference results of one crossing
  function automatic expect_t make_expect(crossing_t crossing);
    expect_t result = '{default: 0};
    longint ax = 0;
    longint ay = 0;
    longint threshold;
    cordic_result_t vector;
    result.tag = crossing.tag;
    result.first = crossing.first;
    result.new_menu = crossing.new_menu;
    for (int input_index = 0; input_index < GL_INPUTS; input_index++) begin
      logic [GL_BEAT_W-1:0] sums_beat;
      longint score;
      sums_beat = crossing.beat[IN_SUMS_BEAT][input_index];
      result.et += longint'(sums_beat[22:0]);
      result.ht += longint'(sums_beat[61:32]);
      result.ex += longint'(signed'(sums_beat[87:64]));
      result.ey += longint'(signed'(sums_beat[119:96]));
      result.et_sat |= sums_beat[31];
      result.ht_sat |= sums_beat[63];
      result.ex_sat |= sums_beat[95];
      result.ey_sat |= sums_beat[127];
      result.flag |= crossing.beat[0][input_index][58];
      score = longint'(crossing.beat[IN_SCORE_BEAT][input_index][79:64]);
      result.score = score > result.score ? score : result.score;
    end
    result.met_sat = result.ex_sat || result.ey_sat;
    vector = cordic(GL_MET_W, -result.ex, -result.ey, result.met_sat);
    result.met = vector.mag;
    result.met_phi = vector.phi;

    threshold = longint'(crossing.new_menu ? crossing.shadow_thr : crossing.active_thr);
    for (int slot = 0; slot < int'(crossing.jet_count); slot++) begin
      if (longint'(crossing.jets[slot].et) >= threshold) begin
        ax += longint'(crossing.jets[slot].et) * table_value(1'b0, int'(crossing.jets[slot].phi));
        ay += longint'(crossing.jets[slot].et) * table_value(1'b1, int'(crossing.jets[slot].phi));
        result.mht_sat |= crossing.jets[slot].sat;
      end
    end
    vector = cordic(GL_MHT_W, (16384 - ax) >>> 15, (16384 - ay) >>> 15, result.mht_sat);
    result.mht = vector.mag;
    result.mht_phi = vector.phi;
    return result;
  endfunction

  task automatic clear_beats();
    beats.valid = 1'b0;
    beats.beat = '0;
    beats.tag = '0;
    beats.first = 1'b0;
    beats.new_menu = 1'b0;
    beats.data = '0;
  endtask

  // Drive each jet list in its cycle
  always @(negedge clk) begin
    lists.jet_valid = 1'b0;
    lists.jet_tag = '0;
    lists.jet_first = 1'b0;
    lists.jet_new_menu = 1'b0;
    lists.jets = '0;
    lists.jet_count = '0;
    menu.shadow.mht_jet_thr = WSUM_W'($urandom);
    menu.active.mht_jet_thr = WSUM_W'($urandom);
    if (jet_due.size() != 0 && jet_due[0] == cycle) begin
      automatic crossing_t crossing = jet_queue.pop_front();
      void'(jet_due.pop_front());
      menu.shadow.mht_jet_thr = crossing.shadow_thr;
      menu.active.mht_jet_thr = crossing.active_thr;
      lists.jet_valid = 1'b1;
      lists.jet_tag = crossing.tag;
      lists.jet_first = crossing.first;
      lists.jet_new_menu = crossing.new_menu;
      lists.jets = crossing.jets;
      lists.jet_count = crossing.jet_count;
    end
  end

  // Drive the beats and queue the jet list
  task automatic drive_crossing(string mode, int gap);
    crossing_t crossing = make_crossing(mode);
    expect_t result;
    crossing.tag = tag;

    // Hold the shadow through a switch, and give the active copy the old menu meanwhile
    if (crossing.first) begin
      active_thr = crossing.shadow_thr;
    end else if (crossing.new_menu) begin
      crossing.shadow_thr = active_thr;
    end
    crossing.active_thr = crossing.new_menu ? WSUM_W'($urandom) : active_thr;
    result = make_expect(crossing);
    sums_expected.push_back(result);
    miss_expected.push_back(result);
    for (int step = 0; step < gap; step++) begin
      @(negedge clk);
      clear_beats();
      if (step == 0) begin
        jet_queue.push_back(crossing);
        jet_due.push_back(cycle + jet_lag);
      end
      if (step < GL_BEATS) begin
        beats.valid = 1'b1;
        beats.beat = GL_BEAT_IDX_W'(step);
        beats.tag = crossing.tag;
        beats.first = crossing.first;
        beats.new_menu = crossing.new_menu;
        beats.data = crossing.beat[step];
      end
    end
    tag = tag + 1'b1;
  endtask

  // Compare every result with the reference
  always @(negedge clk) begin
    if (rst_n && sums.sums_valid) begin
      if (sums_expected.size() == 0) begin
        $error("cycle %0d: ring sums of no crossing", cycle);
        errors++;
      end else begin
        automatic expect_t result = sums_expected.pop_front();
        if (sums.sums_tag !== result.tag || sums.sums_first !== result.first
            || sums.sums_new_menu !== result.new_menu
            || longint'(sums.et) != result.et || sums.et_sat !== result.et_sat
            || longint'(sums.ht) != result.ht || sums.ht_sat !== result.ht_sat
            || longint'(sums.ex) != result.ex || sums.ex_sat !== result.ex_sat
            || longint'(sums.ey) != result.ey || sums.ey_sat !== result.ey_sat
            || longint'(sums.score) != result.score || sums.anomaly_flag !== result.flag) begin
          $error("cycle %0d: ring sums of tag %0d differ from the reference", cycle, result.tag);
          errors++;
        end
        sums_checked++;
      end
    end
    if (rst_n && sums.miss_valid) begin
      if (miss_expected.size() == 0) begin
        $error("cycle %0d: MET and MHT of no crossing", cycle);
        errors++;
      end else begin
        automatic expect_t result = miss_expected.pop_front();
        if (sums.miss_tag !== result.tag || sums.miss_first !== result.first
            || sums.miss_new_menu !== result.new_menu
            || longint'(sums.met) != result.met || int'(sums.met_phi) != result.met_phi
            || sums.met_sat !== result.met_sat) begin
          $error("cycle %0d: MET %0d phi %0d sat %0d, expected %0d %0d %0d", cycle, sums.met,
                 sums.met_phi, sums.met_sat, result.met, result.met_phi, result.met_sat);
          errors++;
        end
        if (longint'(sums.mht) != result.mht || int'(sums.mht_phi) != result.mht_phi
            || sums.mht_sat !== result.mht_sat) begin
          $error("cycle %0d: MHT %0d phi %0d sat %0d, expected %0d %0d %0d", cycle, sums.mht,
                 sums.mht_phi, sums.mht_sat, result.mht, result.mht_phi, result.mht_sat);
          errors++;
        end
        miss_checked++;
      end
    end
  end

  task automatic run_modes(int count);
    string modes[8] = '{
        "random", "random", "extremes", "x_axis", "y_axis", "zero", "threshold", "rounding"
    };
    for (int n = 0; n < count; n++) begin
      string mode = test_name == "random" ? modes[$urandom_range(7)] : test_name;
      drive_crossing(mode, $urandom_range(3) == 0 ? $urandom_range(16, 11) : GL_BEATS);
      if (n % 50 == 49) begin
        $display("[%0d] %0d crossings driven, %0d sums and %0d MET/MHT checked", cycle, n + 1,
                 sums_checked, miss_checked);
      end
    end
  endtask

  // Reset inside a crossing
  task automatic run_reset(int count);
    for (int n = 0; n < count; n++) begin
      run_modes(3);
      fork
        drive_crossing("random", GL_BEATS);
        begin
          repeat ($urandom_range(GL_BEATS - 1, 1)) @(negedge clk);
        end
      join_any
      disable fork;
      rst_n = 1'b0;
      clear_beats();
      jet_queue.delete();
      jet_due.delete();
      sums_expected.delete();
      miss_expected.delete();
      active_thr = '0;
      repeat ($urandom_range(4, 1)) @(negedge clk);
      rst_n = 1'b1;
      repeat (40) begin
        @(negedge clk);
        if (sums.sums_valid !== 1'b0 || sums.miss_valid !== 1'b0) begin
          $error("cycle %0d: a result of a crossing cut by reset came out", cycle);
          errors++;
        end
      end
      $display("[%0d] reset %0d of %0d done", cycle, n + 1, count);
    end
    run_modes(5);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("crossings=%d", crossings)) begin
      crossings = 200;
    end
    if (!$value$plusargs("jet_lag=%d", jet_lag)) begin
      jet_lag = 10;
    end
    $display("global sums test %s, %0d crossings, jet list %0d cycles after beat 0", test_name,
             crossings, jet_lag);
    clear_beats();
    menu.shadow = '0;
    menu.active = '0;
    menu.load = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test_name)
      "random", "extremes", "x_axis", "y_axis", "zero", "threshold", "rounding": begin
        run_modes(crossings);
      end
      "reset": run_reset(crossings);
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    @(negedge clk);
    clear_beats();
    repeat (50) @(negedge clk);
    if (sums_expected.size() != 0 || miss_expected.size() != 0) begin
      $error("%0d ring sums and %0d MET/MHT results never came out", sums_expected.size(),
             miss_expected.size());
      errors++;
    end
    if (sums_checked == 0 || miss_checked == 0) begin
      $error("no result was checked");
      errors++;
    end
    $display("%0d ring sums and %0d MET/MHT results checked, %0d errors", sums_checked,
             miss_checked, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
