// Jet window and pileup unit testbench

module tb_win_pileup;
  import ery_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int EXACT_FULL = 8191 * 32;
  localparam int SLOTS_KEPT = 8;

  localparam int ERRORS_SHOWN = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  ery_menu_if menu ();
  ery_cal_if cal ();
  ery_win_if wsum ();
  ery_win_if jet_et ();
  ery_rho_if rho ();

  ery_win_sum u_win_sum (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu.unit),
      .cal  (cal.dst),
      .wsum (wsum.src)
  );

  ery_pileup u_pileup (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu.unit),
      .cal(cal.dst),
      .wsum(wsum.dst),
      .jet_et(jet_et.src),
      .rho(rho.src)
  );

  always #5 clk = ~clk;

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  // Towers of the crossing being built: exact parts at 1/1024 GeV, flags
  int  em_exact [NUM_ROWS][NUM_COLS];
  int  had_exact[NUM_ROWS][NUM_COLS];
  bit  below    [NUM_ROWS][NUM_COLS];

  // Expected results, kept by the crossing's sequence number
  int  expect_window[SLOTS_KEPT][NUM_ROWS][CORE_COLS];
  bit  expect_sat   [SLOTS_KEPT][NUM_ROWS][CORE_COLS];
  int  expect_jet   [SLOTS_KEPT][NUM_ROWS][CORE_COLS];
  int  expect_rho   [SLOTS_KEPT][NUM_ROWS];

  // Calibrated values of one tower as the rule defines them
  function automatic int rounded(input int exact);
    return (exact + 16) / 32;
  endfunction

  function automatic int tower_residual(input int row, input int col);
    return em_exact[row][col] + had_exact[row][col]
         - 32 * (rounded(em_exact[row][col]) + rounded(had_exact[row][col]));
  endfunction

  // Shapes seen, to show each case did what it was built for
  int crossings_sent = 0;
  int groups_checked = 0;
  int rho_groups_checked = 0;
  int rows_full_count = 0;
  int rows_empty_count = 0;
  int residuals_low = 0;
  int residuals_high = 0;
  int windows_saturated = 0;
  int jets_clipped = 0;
  int largest_rho = 0;

  // Compute the expected windows, densities and jets of the towers built
  task automatic expect_crossing(input int slot, input int size, input bit enable);
    int  half;
    int  width;
    int  recip[17];
    int  density[NUM_ROWS];
    half  = size + 1;
    width = 2 * half + 1;
    for (int k = 1; k <= CORE_COLS; k++) recip[k] = ((1 << 21) + k) / (2 * k);

    for (int row = 0; row < NUM_ROWS; row++) begin
      longint sum;
      int count;
      sum = 0;
      count = 0;
      for (int col = CORE_COL_FIRST; col < CORE_COL_FIRST + CORE_COLS; col++) begin
        if (below[row][col]) begin
          sum += em_exact[row][col] + had_exact[row][col];
          count++;
        end
      end
      density[row] = count == 0 ? 0 : int'((sum * recip[count] + (longint'(1) << 16)) >> 17);
      expect_rho[slot][row] = density[row];
      if (count == CORE_COLS) rows_full_count++;
      if (count == 0) rows_empty_count++;
      if (density[row] > largest_rho) largest_rho = density[row];
    end

    for (int row = 0; row < NUM_ROWS; row++) begin
      longint density_sum;
      int pileup;
      density_sum = 0;
      for (int other = row - half; other <= row + half; other++) begin
        if (other >= 0 && other < NUM_ROWS) density_sum += density[other];
      end
      pileup = int'((width * density_sum + 128) >> 8);
      for (int core = 0; core < CORE_COLS; core++) begin
        longint exact_sum;
        bit sat;
        int window;
        exact_sum = 0;
        sat = 0;
        for (int other = row - half; other <= row + half; other++) begin
          if (other < 0 || other >= NUM_ROWS) continue;
          for (int col = core + CORE_COL_FIRST - half; col <= core + CORE_COL_FIRST + half; col++) begin
            exact_sum += em_exact[other][col] + had_exact[other][col];
            if (em_exact[other][col] == EXACT_FULL || had_exact[other][col] == EXACT_FULL) sat = 1;
          end
        end
        window = int'((exact_sum + 16) >> 5);
        expect_window[slot][row][core] = window;
        expect_sat[slot][row][core] = sat;
        expect_jet[slot][row][core] = !enable ? window : window > pileup ? window - pileup : 0;
        if (sat) windows_saturated++;
        if (enable && window <= pileup) jets_clipped++;
      end
    end
  endtask

  // Send the towers built as one crossing with a menu marker
  logic [SEQ_W-1:0] next_seq = '0;

  task automatic send_crossing(input int size, input bit enable, input int gap);
    int slot;
    slot = int'(next_seq) % SLOTS_KEPT;
    expect_crossing(slot, size, enable);

    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        int residual;
        residual = tower_residual(row, col);
        if (residual == -32) residuals_low++;
        if (residual == 30) residuals_high++;
      end
    end

    for (int group = 0; group < NUM_GROUPS; group++) begin
      sideband_t sb;
      cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows;
      cal_residual_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] residual;
      sb = '0;
      sb.valid = 1'b1;
      sb.group = GROUP_W'(group);
      sb.seq = next_seq;
      sb.bcid = BCID_W'(next_seq);
      sb.bcid_locked = 1'b1;
      sb.menu_switch = group == 0;
      for (int row = 0; row < ROWS_PER_GROUP; row++) begin
        for (int col = 0; col < NUM_COLS; col++) begin
          int eta;
          eta = ROWS_PER_GROUP * group + row;
          rows[row][col].em = CAL_ET_W'(rounded(em_exact[eta][col]));
          rows[row][col].had = CAL_ET_W'(rounded(had_exact[eta][col]));
          rows[row][col].sat = em_exact[eta][col] == EXACT_FULL || had_exact[eta][col] == EXACT_FULL;
          rows[row][col].pu_below = below[eta][col];
          residual[row][col] = CAL_RESIDUAL_W'(tower_residual(eta, col));
        end
      end
      @(posedge clk);
      if (group == 0) begin
        menu_t shadow;
        shadow = MENU_RESET;
        shadow.jet_size = SIZE_CODE_W'(size);
        shadow.pu_enable = enable;
        menu.shadow <= shadow;
      end
      cal.sb <= sb;
      cal.rows <= rows;
      cal.residual <= residual;
    end

    @(posedge clk);
    cal.sb <= '0;
    cal.rows <= '0;
    cal.residual <= '0;
    repeat (gap - 1) @(posedge clk);
    next_seq++;
    crossings_sent++;
  endtask

  // Fill the towers with one shape of crossing
  function automatic int random_part(input int shape);
    case (shape)
      // pileup-like parts with any fraction
      0: return $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 40 * 32);
      // unit gains with an offset of half an LSB
      1: return 512 * $urandom_range(0, 12) + 16;
      // parts anywhere up to full scale, some of them saturated
      2: return $urandom_range(0, 7) == 0 ? EXACT_FULL : $urandom_range(0, EXACT_FULL);
      // fractions that round up in both parts
      default: return 32 * $urandom_range(0, 100) + $urandom_range(16, 31);
    endcase
  endfunction

  task automatic fill_random(input int shape, input int threshold, input int masked_percent);
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        if ($urandom_range(0, 99) < masked_percent) begin
          em_exact[row][col] = 0;
          had_exact[row][col] = 0;
          below[row][col] = 0;
        end else begin
          em_exact[row][col] = random_part(shape);
          had_exact[row][col] = random_part(shape);
          below[row][col] = em_exact[row][col] + had_exact[row][col] < 32 * threshold;
        end
      end
    end
  endtask

  task automatic fill_constant(input int em_value, input int had_value, input bit flag);
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        em_exact[row][col] = em_value;
        had_exact[row][col] = had_value;
        below[row][col] = flag;
      end
    end
  endtask

  // Compare every output group with the expected values of its crossing
  always @(posedge clk) begin
    if (rst_n && wsum.sb.valid) begin
      int slot;
      slot = int'(wsum.sb.seq) % SLOTS_KEPT;
      for (int position = 0; position < POSITIONS; position++) begin
        int row;
        int core;
        row = ROWS_PER_GROUP * int'(wsum.sb.group) + position / CORE_COLS;
        core = position % CORE_COLS;
        if (int'(wsum.et[position]) != expect_window[slot][row][core]
            || wsum.sat[position] != expect_sat[slot][row][core]) begin
          errors++;
          if (errors <= ERRORS_SHOWN)
            $error("crossing %0d row %0d phi %0d: window %0d sat %0d, expected %0d sat %0d",
                 wsum.sb.seq, row, core, wsum.et[position], wsum.sat[position],
                 expect_window[slot][row][core], expect_sat[slot][row][core]);
        end
      end
    end

    if (rst_n && jet_et.sb.valid) begin
      int slot;
      slot = int'(jet_et.sb.seq) % SLOTS_KEPT;
      for (int position = 0; position < POSITIONS; position++) begin
        int row;
        int core;
        row = ROWS_PER_GROUP * int'(jet_et.sb.group) + position / CORE_COLS;
        core = position % CORE_COLS;
        if (int'(jet_et.et[position]) != expect_jet[slot][row][core]) begin
          errors++;
          if (errors <= ERRORS_SHOWN)
            $error("crossing %0d row %0d phi %0d: jet ET %0d, expected %0d", jet_et.sb.seq, row,
                 core, jet_et.et[position], expect_jet[slot][row][core]);
        end
      end
      groups_checked++;
    end

    if (rst_n && rho.sb.valid) begin
      int slot;
      slot = int'(rho.sb.seq) % SLOTS_KEPT;
      for (int row = 0; row < ROWS_PER_GROUP; row++) begin
        int eta;
        eta = ROWS_PER_GROUP * int'(rho.sb.group) + row;
        if (int'(rho.rho[row]) != expect_rho[slot][eta]) begin
          errors++;
          if (errors <= ERRORS_SHOWN)
            $error("crossing %0d row %0d: density %0d, expected %0d", rho.sb.seq, eta,
                 rho.rho[row], expect_rho[slot][eta]);
        end
      end
      rho_groups_checked++;
    end
  end

  // Check one window by hand: a 20 GeV tower among towers of half-LSB parts
  int centre_window = -1;

  always @(posedge clk) begin
    if (rst_n && wsum.sb.valid && wsum.sb.seq == '0 && wsum.sb.group == 3'd4) begin
      centre_window = int'(wsum.et[8]);
    end
  end

  int crossings;

  initial begin
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 100;
    menu.shadow = MENU_RESET;
    cal.sb = '0;
    cal.rows = '0;
    cal.residual = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // A 7 x 7 window over one tower of EM count 40 and 48 towers of count 0, all parts at unit
    // gain and +16 offset: 20,512 + 48 x 32 exact, 689 rounded
    $display("case: unit gain with half-LSB offsets, one 20 GeV tower");
    fill_constant(16, 16, 1'b0);
    em_exact[16][12] = 512 * 40 + 16;
    send_crossing(2, 1'b0, XING_CYCLES - NUM_GROUPS);
    repeat (12) @(posedge clk);
    if (centre_window != 689) begin
      errors++;
      $error("window at row 16 phi 8 is %0d, expected 689", centre_window);
    end

    $display("case: every core tower saturated and below threshold");
    fill_constant(EXACT_FULL, EXACT_FULL, 1'b1);
    send_crossing(3, 1'b1, XING_CYCLES - NUM_GROUPS);
    $display("case: every part rounded up, every tower below threshold");
    fill_random(3, 16383, 0);
    send_crossing(0, 1'b1, XING_CYCLES - NUM_GROUPS);
    $display("case: zero towers only");
    fill_constant(0, 0, 1'b1);
    send_crossing(1, 1'b1, XING_CYCLES - NUM_GROUPS);

    $display("case: %0d random crossings", crossings);
    for (int index = 0; index < crossings; index++) begin
      int shape;
      int threshold;
      shape = $urandom_range(0, 3);
      case ($urandom_range(0, 3))
        0: threshold = 0;
        1: threshold = 16383;
        default: threshold = $urandom_range(1, 80);
      endcase
      fill_random(shape, threshold, $urandom_range(0, 20));
      send_crossing($urandom_range(0, 3), 1'($urandom_range(0, 1)),
                    XING_CYCLES - NUM_GROUPS + $urandom_range(0, 4));
    end
    repeat (20) @(posedge clk);

    $display("crossings sent %0d, jet groups checked %0d, density groups checked %0d",
             crossings_sent, groups_checked, rho_groups_checked);
    $display("rows with 16 towers below %0d, with none %0d, largest density %0d", rows_full_count,
             rows_empty_count, largest_rho);
    $display("residuals of -32 %0d, of 30 %0d, saturated windows %0d, jets clipped at 0 %0d",
             residuals_low, residuals_high, windows_saturated, jets_clipped);
    if (groups_checked != NUM_GROUPS * crossings_sent
        || rho_groups_checked != NUM_GROUPS * crossings_sent) begin
      errors++;
      $error("not every group of every crossing came out");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("errors %0d", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
