// Sorter unit testbench

module tb_sort #(
    parameter int K = ery_pkg::JET_SORT_K,
    parameter int ITEM_W = ery_pkg::JET_W,
    parameter bit EGAMMA = 1'b0
);
  import ery_pkg::*;

  localparam int XING_CANDS = NUM_GROUPS * POSITIONS;
  localparam int ET_W = EGAMMA ? EG_ET_W : WSUM_W;
  localparam int POSITION_MAX = (1 << POS_W) - 1;
  localparam int WATCHDOG_CYCLES = 200000;

  typedef struct {
    int unsigned due;
    sideband_t sb;
    logic [K-1:0][KEY_W-1:0] key;
    logic [K-1:0][ITEM_W-1:0] item;
  } list_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;
  int lists_checked = 0;
  int unsigned reset_cycle = 0;
  string test_name;
  int crossings;

  logic [KEY_W-1:0] xing_key[XING_CANDS];
  logic [ITEM_W-1:0] xing_item[XING_CANDS];
  list_t expected[$];
  logic [BCID_W-1:0] bcid = '0;
  logic [SEQ_W-1:0] seq = '0;

  ery_cand_if #(.ITEM_W(ITEM_W)) cand ();
  ery_sorted_if #(
      .K(K),
      .ITEM_W(ITEM_W)
  ) sorted ();

  ery_sort #(
      .K(K),
      .ITEM_W(ITEM_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cand(cand.dst),
      .sorted(sorted.src)
  );

  always #1 clk = !clk;

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  // Count cycles for the schedule
  always @(posedge clk) cycle++;

  // Build an item from its fields
  function automatic logic [ITEM_W-1:0] make_item(logic valid, logic [ET_W-1:0] et,
                                                  logic [ETA_W-1:0] eta, logic [PHI_W-1:0] phi,
                                                  logic [2:0] flags);
    jet_t jet;
    eg_t  eg;
    if (EGAMMA) begin
      eg = '{
          sat: flags[0],
          hoe: flags[1],
          iso: flags[2],
          eta: eta,
          phi: phi,
          et: EG_ET_W'(et),
          valid: valid
      };
      return ITEM_W'(eg);
    end
    jet = '{sat: flags[0], eta: eta, phi: phi, et: WSUM_W'(et), valid: valid};
    return ITEM_W'(jet);
  endfunction

  // Key of a candidate: ET, then the lower position first
  function automatic logic [KEY_W-1:0] make_key(logic [ET_W-1:0] et, int position);
    return {WSUM_W'(et), POS_W'(POSITION_MAX - position)};
  endfunction

  function automatic logic [ET_W-1:0] random_et();
    return ET_W'({$urandom, $urandom});
  endfunction

  // Fill one crossing. Index c is group * POSITIONS + slot, slot = row * CORE_COLS + phi.
  task automatic fill_crossing(string mode);
    int wanted;
    int valid_count;
    logic [ET_W-1:0] common_et;
    logic [ET_W-1:0] et;
    bit garbage;
    bit valid_of[XING_CANDS];

    common_et = random_et();
    garbage = 1'($urandom_range(1));
    wanted = 0;
    case (mode)
      "random":  wanted = $urandom_range(XING_CANDS);
      "few":     wanted = $urandom_range(K - 1, 1);
      "exact_k": wanted = K;
      "none":    wanted = 0;
      default:   wanted = XING_CANDS;
    endcase

    // Choose which candidates are valid
    for (int c = 0; c < XING_CANDS; c++) begin
      valid_of[c] = 1'b0;
    end
    valid_count = 0;
    while (valid_count < wanted) begin
      int c = $urandom_range(XING_CANDS - 1);
      if (!valid_of[c]) begin
        valid_of[c] = 1'b1;
        valid_count++;
      end
    end

    for (int c = 0; c < XING_CANDS; c++) begin
      int group = c / POSITIONS;
      int slot = c % POSITIONS;
      int eta = group * ROWS_PER_GROUP + slot / CORE_COLS;
      int phi = slot % CORE_COLS;
      int position = eta * CORE_COLS + phi;
      case (mode)
        "all_equal": et = common_et;
        "ties":      et = ET_W'($urandom_range(3)) + common_et;
        "small_et":  et = ET_W'($urandom_range(7));
        default:     et = $urandom_range(3) == 0 ? ET_W'($urandom_range(15)) : random_et();
      endcase
      if (valid_of[c]) begin
        xing_key[c]  = make_key(et, position);
        xing_item[c] = make_item(1'b1, et, ETA_W'(eta), PHI_W'(phi), 3'($urandom));
      end else if (garbage) begin
        // Invalid slots carry noise that the sorter must ignore
        xing_key[c]  = KEY_W'({$urandom, $urandom});
        xing_item[c] = ITEM_W'({$urandom, $urandom}) & ~ITEM_W'(1);
      end else begin
        xing_key[c]  = '0;
        xing_item[c] = '0;
      end
    end
  endtask

  // Reference: the best K valid candidates in descending key order, zero after them
  function automatic list_t reference_list();
    list_t list;
    logic [KEY_W-1:0] keys[$];
    logic [ITEM_W-1:0] items[$];
    for (int c = 0; c < XING_CANDS; c++) begin
      if (xing_item[c][0]) begin
        keys.push_back(xing_key[c]);
        items.push_back(xing_item[c]);
      end
    end
    for (int i = 0; i < keys.size(); i++) begin
      int best = i;
      for (int j = i + 1; j < keys.size(); j++) begin
        if (keys[j] > keys[best]) begin
          best = j;
        end
      end
      if (best != i) begin
        logic [ KEY_W-1:0] key_swap = keys[i];
        logic [ITEM_W-1:0] item_swap = items[i];
        keys[i] = keys[best];
        items[i] = items[best];
        keys[best] = key_swap;
        items[best] = item_swap;
      end
    end
    list.key  = '0;
    list.item = '0;
    for (int i = 0; i < K && i < keys.size(); i++) begin
      list.key[i]  = keys[i];
      list.item[i] = items[i];
    end
    return list;
  endfunction

  function automatic sideband_t make_sb(int group, logic menu_switch, logic [NUM_LINKS-1:0] bad);
    sideband_t sb;
    sb = '0;
    sb.valid = 1'b1;
    sb.group = GROUP_W'(group);
    sb.bcid = bcid;
    sb.seq = seq;
    sb.bad_links = bad;
    sb.menu_switch = group == 0 ? menu_switch : 1'b0;
    return sb;
  endfunction

  task automatic drive_idle();
    @(negedge clk);
    cand.sb   = '0;
    cand.key  = '0;
    cand.item = '0;
  endtask

  // Drive groups first_group..7 of the filled crossing, then the idle cycles
  task automatic drive_crossing(int first_group, bit expect_list);
    logic menu_switch = $urandom_range(7) == 0;
    logic [NUM_LINKS-1:0] bad = $urandom_range(3) == 0 ? NUM_LINKS'($urandom) : '0;
    list_t list;
    sideband_t first_sb;

    first_sb = make_sb(0, menu_switch, bad);
    for (int group = first_group; group < NUM_GROUPS; group++) begin
      @(negedge clk);
      cand.sb = make_sb(group, menu_switch, bad);
      for (int p = 0; p < POSITIONS; p++) begin
        cand.key[p]  = xing_key[group*POSITIONS+p];
        cand.item[p] = xing_item[group*POSITIONS+p];
      end
      if (group == NUM_GROUPS - 1 && expect_list) begin
        list = reference_list();
        list.due = cycle + SORT_DEPTH;
        list.sb = first_sb;
        expected.push_back(list);
      end
    end
    for (int idle = NUM_GROUPS; idle < XING_CYCLES; idle++) begin
      drive_idle();
    end
    bcid = bcid + 1'b1;
    seq  = seq + 1'b1;
  endtask

  // Compare every output cycle with the reference
  always @(negedge clk) begin
    if (rst_n) begin
      if (sorted.sb.valid) begin
        if (expected.size() == 0 || expected[0].due != cycle) begin
          $error("cycle %0d: unexpected list", cycle);
          errors++;
        end else begin
          automatic list_t list = expected.pop_front();
          if (sorted.sb !== list.sb) begin
            $error("cycle %0d: sideband %h, expected %h", cycle, sorted.sb, list.sb);
            errors++;
          end
          for (int i = 0; i < K; i++) begin
            if (sorted.key[i] !== list.key[i] || sorted.item[i] !== list.item[i]) begin
              $error("cycle %0d: entry %0d key %h item %h, expected key %h item %h", cycle, i,
                     sorted.key[i], sorted.item[i], list.key[i], list.item[i]);
              errors++;
            end
          end
          lists_checked++;
        end
      end else begin
        if (expected.size() != 0 && expected[0].due == cycle) begin
          $error("cycle %0d: missing list of crossing %0d", cycle, expected[0].sb.seq);
          errors++;
          void'(expected.pop_front());
        end
        if (sorted.sb !== '0 || sorted.key !== '0 || sorted.item !== '0) begin
          $error("cycle %0d: outputs not zero between lists", cycle);
          errors++;
        end
      end
    end
  end

  task automatic run_crossings(string mode, int count);
    for (int n = 0; n < count; n++) begin
      fill_crossing(mode);
      drive_crossing(0, 1'b1);
      if (n % 10 == 9 || n == count - 1) begin
        $display("[%0d] %s: %0d crossings driven, %0d lists checked", cycle, mode, n + 1,
                 lists_checked);
      end
    end
  endtask

  // Reset in the middle of a crossing, resume in the middle of the next one
  task automatic run_reset(int count);
    string modes[4] = '{"random", "full", "few", "ties"};
    for (int n = 0; n < count; n++) begin
      int cut = $urandom_range(NUM_GROUPS - 1, 1);
      int resume = $urandom_range(NUM_GROUPS - 1, 1);
      fill_crossing("full");
      drive_crossing(0, 1'b1);
      fill_crossing("random");
      for (int group = 0; group < cut; group++) begin
        @(negedge clk);
        cand.sb = make_sb(group, 1'b0, '0);
        for (int p = 0; p < POSITIONS; p++) begin
          cand.key[p]  = xing_key[group*POSITIONS+p];
          cand.item[p] = xing_item[group*POSITIONS+p];
        end
      end
      @(negedge clk);
      rst_n = 1'b0;
      cand.sb = '0;
      reset_cycle = cycle;
      while (expected.size() != 0) begin
        void'(expected.pop_front());
      end
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n = 1'b1;
      $display("[%0d] reset after group %0d, resuming at group %0d", cycle, cut - 1, resume);
      fill_crossing("full");
      drive_crossing(resume, 1'b0);
      for (int m = 0; m < 3; m++) begin
        fill_crossing(modes[$urandom_range(3)]);
        drive_crossing(0, 1'b1);
      end
      $display("[%0d] reset: %0d of %0d done, %0d lists checked", cycle, n + 1, count,
               lists_checked);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("crossings=%d", crossings)) begin
      crossings = 40;
    end
    $display("sort test %s, K = %0d, item width %0d, %0d crossings", test_name, K, ITEM_W,
             crossings);
    cand.sb   = '0;
    cand.key  = '0;
    cand.item = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) drive_idle();

    case (test_name)
      "random", "all_equal", "ties", "few", "none", "exact_k", "full", "small_et": begin
        run_crossings(test_name, crossings);
      end
      "back_to_back": begin
        automatic
        string
        modes[8] = '{"random", "all_equal", "ties", "few", "none", "exact_k", "full", "small_et"};
        for (int n = 0; n < crossings; n++) begin
          fill_crossing(modes[$urandom_range(7)]);
          drive_crossing(0, 1'b1);
          if (n % 20 == 19) begin
            $display("[%0d] back_to_back: %0d crossings driven, %0d lists checked", cycle, n + 1,
                     lists_checked);
          end
        end
      end
      "reset": run_reset(crossings);
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    repeat (SORT_DEPTH + XING_CYCLES) drive_idle();
    if (expected.size() != 0) begin
      $error("%0d lists never came out", expected.size());
      errors++;
    end
    if (lists_checked == 0) begin
      $error("no list was checked");
      errors++;
    end
    $display("%0d lists checked, %0d errors", lists_checked, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
