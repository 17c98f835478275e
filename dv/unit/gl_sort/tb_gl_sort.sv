// Global lists unit testbench

module tb_gl_sort;
  import ery_pkg::*;
  import ery_gl_pkg::*;

  localparam int LISTS = 4;
  localparam int LIST_MAX = GL_JETS;
  localparam int ITEM_MAX = GL_JET_SLOT_W;
  localparam int LANES = GL_BEAT_W / 32;
  localparam int WATCHDOG_CYCLES = 400000;

  // The lists must leave by E + 12 and E + 16. Beat 0 is on the beat interface in E + 2.
  localparam int JET_LIMIT = 10;
  localparam int OBJ_LIMIT = 14;

  typedef struct {
    int unsigned start;
    logic [GL_TAG_W-1:0] tag;
    logic first;
    logic new_menu;
    int count[LISTS];
    logic [ITEM_MAX-1:0] item[LISTS][LIST_MAX];
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;
  int jet_checked = 0;
  int obj_checked = 0;
  string test_name;
  int crossings;
  logic [GL_TAG_W-1:0] tag = '0;

  logic [GL_BEAT_W-1:0] frame[GL_INPUTS][GL_BEATS];
  expect_t jet_expected[$];
  expect_t obj_expected[$];

  ery_gl_menu_if menu ();
  ery_gl_beat_if beats ();
  ery_gl_list_if lists ();

  ery_gl_sort dut (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu),
      .beats(beats),
      .lists(lists)
  );

  always #1 clk = !clk;

  tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk(clk));

  always @(posedge clk) cycle++;

  function automatic int slots_of(int list);
    case (list)
      0: return GL_JETS;
      1: return GL_EGS;
      2: return GL_TAUS;
      default: return GL_LRJS;
    endcase
  endfunction

  function automatic int beat_of(int list);
    case (list)
      0: return IN_JET_BEAT;
      1: return IN_EG_BEAT;
      2: return IN_TAU_BEAT;
      default: return IN_LRJ_BEAT;
    endcase
  endfunction

  function automatic int et_max_of(int list);
    case (list)
      0: return (1 << WSUM_W) - 1;
      1: return (1 << EG_ET_W) - 1;
      2: return (1 << TAU_ET_W) - 1;
      default: return (1 << LRJ_ET_W) - 1;
    endcase
  endfunction

  // Build the instance slot and the global slot of one object from its fields
  function automatic void make_object(
      int list, int source, logic present, int et, logic [ETA_W-1:0] eta, logic [PHI_W-1:0] phi,
      logic [3:0] flags, output logic [31:0] lane, output logic [ITEM_MAX-1:0] global_item);
    logic [GL_PHI_W-1:0] global_phi = GL_PHI_W'(16 * source + int'(phi));
    case (list)
      0: begin
        jet_t jet = '{sat: flags[0], eta: eta, phi: phi, et: WSUM_W'(et), valid: present};
        gl_jet_t global_jet = '{sat: flags[0], eta: eta, phi: global_phi, et: WSUM_W'(et)};
        lane = 32'(jet);
        global_item = ITEM_MAX'(global_jet);
      end
      1: begin
        eg_t eg = '{
            sat: flags[0],
            hoe: flags[1],
            iso: flags[2],
            eta: eta,
            phi: phi,
            et: EG_ET_W'(et),
            valid: present
        };
        gl_eg_t global_eg = '{
            sat: flags[0],
            hoe: flags[1],
            iso: flags[2],
            eta: eta,
            phi: global_phi,
            et: EG_ET_W'(et)
        };
        lane = 32'(eg);
        global_item = ITEM_MAX'(global_eg);
      end
      2: begin
        tau_t tau = '{
            sat: flags[0],
            iso: flags[2],
            eta: eta,
            phi: phi,
            et: TAU_ET_W'(et),
            valid: present
        };
        gl_tau_t global_tau = '{
            sat: flags[0],
            iso: flags[2],
            eta: eta,
            phi: global_phi,
            et: TAU_ET_W'(et)
        };
        lane = 32'(tau);
        global_item = ITEM_MAX'(global_tau);
      end
      default: begin
        lrjet_t lrj = '{
            sat: flags[0],
            subjets: flags,
            eta: eta,
            phi: phi,
            et: LRJ_ET_W'(et),
            valid: present
        };
        gl_lrj_t global_lrj = '{
            sat: flags[0],
            subjets: flags,
            eta: eta,
            phi: global_phi,
            et: LRJ_ET_W'(et)
        };
        lane = 32'(lrj);
        global_item = ITEM_MAX'(global_lrj);
      end
    endcase
  endfunction

  function automatic int random_et(string mode, int list, int common);
    int et_max = et_max_of(list);
    case (mode)
      "ties": return common + $urandom_range(2);
      "all_equal": return common;
      "zero_et": return $urandom_range(1) == 0 ? 0 : $urandom_range(3);
      default: begin
        case ($urandom_range(
            5
        ))
          0: return $urandom_range(15);
          1: return et_max - $urandom_range(3);
          default: return $urandom_range(et_max);
        endcase
      end
    endcase
  endfunction

  function automatic int object_count(string mode, int size, int source, int lone);
    case (mode)
      "full", "all_equal": return size;
      "none": return 0;
      "few": return $urandom_range(1) == 0 ? 0 : $urandom_range(2);
      "zero_et": return $urandom_range(size - 1);
      "one_input": return source == lone ? $urandom_range(size) : 0;
      default: return $urandom_range(4) == 0 ? size : $urandom_range(size);
    endcase
  endfunction

  // Order of two valid objects: higher ET, then lower input, then lower slot
  function automatic bit goes_first(int et_a, int source_a, int slot_a, int et_b, int source_b,
                                    int slot_b);
    if (et_a != et_b) begin
      return et_a > et_b;
    end
    if (source_a != source_b) begin
      return source_a < source_b;
    end
    return slot_a < slot_b;
  endfunction

  // Fill the frames of one crossing and return the reference lists
  function automatic expect_t fill_crossing(string mode);
    expect_t expected;
    bit noise = mode == "noise" || $urandom_range(7) == 0;
    int lone = $urandom_range(GL_INPUTS - 1);

    for (int i = 0; i < GL_INPUTS; i++) begin
      for (int b = 0; b < GL_BEATS; b++) begin
        frame[i][b] = {$urandom, $urandom, $urandom, $urandom};
      end
    end

    for (int list = 0; list < LISTS; list++) begin
      int size = slots_of(list);
      int common = random_et(mode == "ties" || mode == "all_equal" ? "random" : mode, list, 0);
      int pool_et[$];
      int pool_source[$];
      int pool_slot[$];
      logic [ITEM_MAX-1:0] pool_item[$];

      if (common > et_max_of(list) - 2) begin
        common = et_max_of(list) - 2;
      end

      for (int i = 0; i < GL_INPUTS; i++) begin
        int count = object_count(mode, size, i, lone);
        int et[LIST_MAX];

        // Draw the ETs and put them in descending order, as the instance sends them
        for (int s = 0; s < count; s++) begin
          et[s] = random_et(mode, list, common);
        end
        for (int s = 0; s < count; s++) begin
          for (int t = s + 1; t < count; t++) begin
            if (et[t] > et[s]) begin
              int swap = et[s];
              et[s] = et[t];
              et[t] = swap;
            end
          end
        end

        for (int s = 0; s < size; s++) begin
          logic [31:0] lane;
          logic [ITEM_MAX-1:0] global_item;
          int beat = beat_of(list) + s / LANES;
          if (s < count) begin
            make_object(list, i, 1'b1, et[s], ETA_W'($urandom), PHI_W'($urandom), 4'($urandom),
                        lane, global_item);
            pool_et.push_back(et[s]);
            pool_source.push_back(i);
            pool_slot.push_back(s);
            pool_item.push_back(global_item);
          end else if (noise) begin
            // Empty slots with stray bits, which the merge must ignore
            lane = $urandom & ~32'd1;
          end else begin
            lane = '0;
          end
          frame[i][beat][32*(s%LANES)+:32] = lane;
        end
      end

      // Reference: order the valid objects by ET, input and slot, and keep the first K
      for (int a = 0; a < pool_et.size(); a++) begin
        int best = a;
        for (int b = a + 1; b < pool_et.size(); b++) begin
          if (goes_first(
                  pool_et[b],
                  pool_source[b],
                  pool_slot[b],
                  pool_et[best],
                  pool_source[best],
                  pool_slot[best]
              )) begin
            best = b;
          end
        end
        if (best != a) begin
          int swap_et = pool_et[a];
          int swap_source = pool_source[a];
          int swap_slot = pool_slot[a];
          logic [ITEM_MAX-1:0] swap_item = pool_item[a];
          pool_et[a] = pool_et[best];
          pool_source[a] = pool_source[best];
          pool_slot[a] = pool_slot[best];
          pool_item[a] = pool_item[best];
          pool_et[best] = swap_et;
          pool_source[best] = swap_source;
          pool_slot[best] = swap_slot;
          pool_item[best] = swap_item;
        end
      end
      expected.count[list] = pool_et.size() < size ? pool_et.size() : size;
      for (int k = 0; k < LIST_MAX; k++) begin
        expected.item[list][k] = k < expected.count[list] ? pool_item[k] : '0;
      end
    end
    return expected;
  endfunction

  task automatic drive_idle();
    @(negedge clk);
    beats.valid = 1'b0;
    beats.beat  = '0;
    beats.tag   = '0;
    beats.first = 1'b0;
    beats.new_menu = 1'b0;
    beats.data  = '0;
  endtask

  // Drive beats 0 to 9, then idle cycles up to the crossing period
  task automatic drive_crossing(string mode, int period, int cut_at = GL_BEATS);
    expect_t expected = fill_crossing(mode);
    expected.tag   = tag;
    expected.first = $urandom_range(7) == 0;
    expected.new_menu = expected.first || $urandom_range(3) == 0;
    for (int b = 0; b < GL_BEATS; b++) begin
      @(negedge clk);
      if (b == cut_at) begin
        beats.valid = 1'b0;
        return;
      end
      if (b == 0) begin
        expected.start = cycle;
        if (cut_at >= IN_JET_BEAT + GL_JETS / LANES) begin
          jet_expected.push_back(expected);
        end
        if (cut_at > IN_LRJ_BEAT) begin
          obj_expected.push_back(expected);
        end
      end
      beats.valid = 1'b1;
      beats.beat  = GL_BEAT_IDX_W'(b);
      beats.tag   = tag;
      beats.first = expected.first;
      beats.new_menu = expected.new_menu;
      for (int i = 0; i < GL_INPUTS; i++) begin
        beats.data[i] = frame[i][b];
      end
    end
    for (int idle = GL_BEATS; idle < period; idle++) begin
      drive_idle();
    end
    tag = tag + 1'b1;
  endtask

  function automatic logic [ITEM_MAX-1:0] listed(int list, int k);
    case (list)
      0: return lists.jets[k];
      1: return k < GL_EGS ? ITEM_MAX'(lists.egs[k%GL_EGS]) : '0;
      2: return k < GL_TAUS ? ITEM_MAX'(lists.taus[k%GL_TAUS]) : '0;
      default: return k < GL_LRJS ? ITEM_MAX'(lists.lrjs[k%GL_LRJS]) : '0;
    endcase
  endfunction

  function automatic int listed_count(int list);
    case (list)
      0: return int'(lists.jet_count);
      1: return int'(lists.eg_count);
      2: return int'(lists.tau_count);
      default: return int'(lists.lrj_count);
    endcase
  endfunction

  task automatic compare_list(int list, expect_t expected);
    if (listed_count(list) != expected.count[list]) begin
      $error("cycle %0d: list %0d count %0d, expected %0d", cycle, list, listed_count(list),
             expected.count[list]);
      errors++;
    end
    for (int k = 0; k < slots_of(list); k++) begin
      if (listed(list, k) !== expected.item[list][k]) begin
        $error("cycle %0d: list %0d slot %0d is %h, expected %h", cycle, list, k, listed(list, k),
               expected.item[list][k]);
        errors++;
      end
    end
  endtask

  // Compare each list with the reference when it comes out
  always @(negedge clk) begin
    if (rst_n && lists.jet_valid) begin
      if (jet_expected.size() == 0) begin
        $error("cycle %0d: jet list without a crossing", cycle);
        errors++;
      end else begin
        automatic expect_t expected = jet_expected.pop_front();
        if (cycle - expected.start > JET_LIMIT) begin
          $error("cycle %0d: jet list %0d cycles after beat 0", cycle, cycle - expected.start);
          errors++;
        end
        if (lists.jet_tag !== expected.tag || lists.jet_first !== expected.first
            || lists.jet_new_menu !== expected.new_menu) begin
          $error("cycle %0d: jet tag %0d, expected %0d", cycle, lists.jet_tag, expected.tag);
          errors++;
        end
        compare_list(0, expected);
        jet_checked++;
      end
    end
    if (rst_n && lists.obj_valid) begin
      if (obj_expected.size() == 0) begin
        $error("cycle %0d: object lists without a crossing", cycle);
        errors++;
      end else begin
        automatic expect_t expected = obj_expected.pop_front();
        if (cycle - expected.start > OBJ_LIMIT) begin
          $error("cycle %0d: object lists %0d cycles after beat 0", cycle, cycle - expected.start);
          errors++;
        end
        if (lists.obj_tag !== expected.tag || lists.obj_first !== expected.first
            || lists.obj_new_menu !== expected.new_menu) begin
          $error("cycle %0d: object tag %0d, expected %0d", cycle, lists.obj_tag, expected.tag);
          errors++;
        end
        for (int list = 1; list < LISTS; list++) begin
          compare_list(list, expected);
        end
        obj_checked++;
      end
    end
    foreach (jet_expected[n]) begin
      if (cycle - jet_expected[n].start > JET_LIMIT) begin
        $error("cycle %0d: jet list of tag %0d never came out", cycle, jet_expected[n].tag);
        errors++;
        jet_expected.delete(n);
        break;
      end
    end
    foreach (obj_expected[n]) begin
      if (cycle - obj_expected[n].start > OBJ_LIMIT) begin
        $error("cycle %0d: object lists of tag %0d never came out", cycle, obj_expected[n].tag);
        errors++;
        obj_expected.delete(n);
        break;
      end
    end
  end

  task automatic run_crossings(string mode, int count, int period);
    for (int n = 0; n < count; n++) begin
      drive_crossing(mode, period);
      if (n % 20 == 19 || n == count - 1) begin
        $display("[%0d] %s: %0d crossings driven, %0d jet and %0d object lists checked", cycle,
                 mode, n + 1, jet_checked, obj_checked);
      end
    end
  endtask

  // Reset in the middle of a crossing or of its pipeline, then carry on
  task automatic run_reset(int count);
    int cut;
    for (int n = 0; n < count; n++) begin
      drive_crossing("random", GL_BEATS);
      // A stream stops early only for a reset, so a cut crossing is followed by one at once
      cut = $urandom_range(GL_BEATS, 1);
      drive_crossing("full", GL_BEATS, cut);
      if (cut == GL_BEATS) begin
        repeat ($urandom_range(8)) drive_idle();
        @(negedge clk);
      end
      rst_n = 1'b0;
      beats.valid = 1'b0;
      jet_expected.delete();
      obj_expected.delete();
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n = 1'b1;
      drive_crossing("full", GL_BEATS);
      drive_crossing("random", GL_BEATS);
      if (n % 10 == 9 || n == count - 1) begin
        $display("[%0d] reset: %0d of %0d done, %0d jet and %0d object lists checked", cycle,
                 n + 1, count, jet_checked, obj_checked);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("crossings=%d", crossings)) begin
      crossings = 60;
    end
    $display("global lists test %s, %0d crossings", test_name, crossings);
    beats.valid = 1'b0;
    beats.beat  = '0;
    beats.tag   = '0;
    beats.first = 1'b0;
    beats.new_menu = 1'b0;
    menu.load = 1'b0;
    beats.data  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) drive_idle();

    case (test_name)
      "random", "full", "none", "few", "ties", "all_equal", "zero_et", "one_input", "noise": begin
        run_crossings(test_name, crossings, $urandom_range(1) == 0 ? GL_BEATS : 16);
      end
      "back_to_back": begin
        automatic
        string
        modes[8] = '{"random", "full", "none", "few", "ties", "all_equal", "zero_et", "one_input"};
        for (int n = 0; n < crossings; n++) begin
          drive_crossing(modes[$urandom_range(7)], GL_BEATS);
          if (n % 50 == 49) begin
            $display("[%0d] back_to_back: %0d crossings driven, %0d jet and %0d object lists",
                     cycle, n + 1, jet_checked, obj_checked);
          end
        end
      end
      "reset": run_reset(crossings);
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    repeat (2 * GL_BEATS) drive_idle();
    if (jet_expected.size() != 0 || obj_expected.size() != 0) begin
      $error("%0d jet and %0d object lists never came out", jet_expected.size(),
             obj_expected.size());
      errors++;
    end
    if (jet_checked == 0 || obj_checked == 0) begin
      $error("no list was checked");
      errors++;
    end
    $display("%0d jet and %0d object lists checked, %0d errors", jet_checked, obj_checked, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
