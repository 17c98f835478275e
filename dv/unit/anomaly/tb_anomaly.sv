// Anomaly score unit testbench

module tb_anomaly;
  import ery_pkg::*;

  localparam int BANKS = 2;
  localparam int ROW_WORDS = ANOMALY_ROW_WORDS;
  localparam int ACK_LIMIT = 24;
  localparam int WATCHDOG_CYCLES = 1000000;
  localparam int NORMAL_SPACE = XING_CYCLES - NUM_GROUPS + 1;
  localparam int REGION_FULL = (1 << ANOMALY_REGION_W) - 1;
  localparam int HIDDEN_FULL = (1 << ANOMALY_HIDDEN_W) - 1;
  localparam int SCORE_FULL = (1 << ANOMALY_SCORE_W) - 1;
  localparam int BIAS_MAX = (1 << (ANOMALY_BIAS_W - 1)) - 1;
  localparam int BIAS_MIN = -(1 << (ANOMALY_BIAS_W - 1));
  localparam int OFFSET_MAX = (1 << (ANOMALY_OFFSET_W - 1)) - 1;
  localparam int OFFSET_MIN = -(1 << (ANOMALY_OFFSET_W - 1));
  localparam int SHIFT_MAX = (1 << ANOMALY_SHIFT_W) - 1;
  localparam int WEIGHTS_PER_WORD = APB_DATA_W / ANOMALY_WEIGHT_W;
  localparam int REGION_WORDS = ANOMALY_HIDDEN / WEIGHTS_PER_WORD;
  localparam int WEIGHT_MAX = (1 << (ANOMALY_WEIGHT_W - 1)) - 1;
  localparam int WEIGHT_MIN = -(1 << (ANOMALY_WEIGHT_W - 1));

  typedef cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] group_rows_t;
  typedef group_rows_t [NUM_GROUPS-1:0] image_t;
  typedef int region_values_t[ANOMALY_REGIONS];
  typedef longint hidden_sums_t[ANOMALY_HIDDEN];

  typedef struct {
    int cycle;
    sideband_t sb;
    anomaly_t result;
  } expected_t;

  typedef struct {
    int cycle;
    sideband_t sb;
    group_rows_t rows;
    bit load_shadow;
    menu_t shadow;
    bit bank;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   crossings_sent = 0;
  int   crossings_checked = 0;
  int   crossings_cut = 0;
  int   resets = 0;

  ery_menu_if menu ();
  ery_cal_if cal ();
  ery_ram_access_if #(
      .ROW_INDEX_W (GROUP_W),
      .WORD_INDEX_W(ANOMALY_WORD_W)
  ) weight_access ();
  ery_score_if score ();

  ery_anomaly u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu.unit),
      .cal(cal.dst),
      .weight_access(weight_access.owner),
      .score(score.src)
  );

  always #5 clk = ~clk;

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  // Count cycles for the schedule
  always @(posedge clk) cycle <= cycle + 1;

  // Hold the weight RAM, the active menu and the scores due
  logic [APB_DATA_W-1:0] weight_model[BANKS][NUM_GROUPS][ROW_WORDS];
  bit written[BANKS][NUM_GROUPS][ROW_WORDS];
  menu_t model_active;
  expected_t expected_queue[$];
  beat_t beat_queue[$];
  int last_group_cycle = -100;
  int short_first = -100;
  int short_last = -100;
  logic [SEQ_W-1:0] next_seq = '0;

  // Track a menu switch as the register file does
  bit armed = 1'b0;
  bit armed_bank = 1'b0;
  bit switch_pending = 1'b0;
  menu_t pending_menu;
  bit pending_early = 1'b0;

  // Count the shapes that the reference met, to show each case did its work
  int regions_clipped = 0;
  int regions_saturated = 0;
  int hidden_relu_zero = 0;
  int hidden_clipped = 0;
  int hidden_mid = 0;
  int scores_zero = 0;
  int scores_clipped = 0;
  int scores_mid = 0;
  int scores_on_threshold = 0;
  int flags_set = 0;
  int flags_clear = 0;
  int crossings_saturated = 0;
  int crossings_disabled = 0;
  int other_spaces = 0;
  int bank_switches = 0;
  int weight_reads = 0;
  int weight_writes = 0;
  int writes_skipped = 0;
  int racing_ops = 0;
  int short_lock_ops = 0;
  int worst_ack = 0;

  // Reference score model
  function automatic longint round_shift(longint value, int shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic int weight_of(bit bank, int unit, int region);
    int row;
    int word;
    int lane;
    row  = region / ANOMALY_REGIONS_PER_GROUP;
    word = REGION_WORDS * (region % ANOMALY_REGIONS_PER_GROUP) + unit / WEIGHTS_PER_WORD;
    lane = unit % WEIGHTS_PER_WORD;
    return int'($signed(weight_model[bank][row][word][ANOMALY_WEIGHT_W*lane+:ANOMALY_WEIGHT_W]));
  endfunction

  function automatic int region_value(image_t image, int region, output bit sat);
    int row_group;
    int first;
    int sum;
    int value;
    row_group = region / ANOMALY_REGIONS_PER_GROUP;
    first = CORE_COL_FIRST + ANOMALY_REGION_SIDE * (region % ANOMALY_REGIONS_PER_GROUP);
    sum = 0;
    sat = 1'b0;
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = first; col < first + ANOMALY_REGION_SIDE; col++) begin
        cal_tower_t tower;
        tower = image[row_group][row][col];
        sum += int'(tower.em) + int'(tower.had);
        sat |= tower.sat;
      end
    end
    if (sat) begin
      return REGION_FULL;
    end
    value = int'(round_shift(sum, ANOMALY_REGION_SHIFT));
    return value > REGION_FULL ? REGION_FULL : value;
  endfunction

  function automatic void regions_of(input image_t image, output region_values_t x, output bit sat);
    sat = 1'b0;
    for (int i = 0; i < ANOMALY_REGIONS; i++) begin
      bit region_sat;
      x[i] = region_value(image, i, region_sat);
      sat |= region_sat;
    end
  endfunction

  function automatic void layer1_sums(input region_values_t x, input menu_t menu_cfg,
                                      output hidden_sums_t a);
    for (int j = 0; j < ANOMALY_HIDDEN; j++) begin
      a[j] = longint'($signed(menu_cfg.anomaly_bias[j]));
      for (int i = 0; i < ANOMALY_REGIONS; i++) begin
        a[j] += longint'(weight_of(menu_cfg.anomaly_bank, j, i)) * longint'(x[i]);
      end
    end
  endfunction

  function automatic int hidden_value(longint a, int shift1);
    longint h;
    h = round_shift(a > 0 ? a : 0, shift1);
    return h > HIDDEN_FULL ? HIDDEN_FULL : int'(h);
  endfunction

  function automatic longint layer2_sum(hidden_sums_t a, menu_t menu_cfg);
    longint z;
    z = longint'($signed(menu_cfg.anomaly_offset));
    for (int j = 0; j < ANOMALY_HIDDEN; j++) begin
      z += longint'($signed(menu_cfg.anomaly_out_weight[j])) *
          longint'(hidden_value(a[j], menu_cfg.anomaly_shift1));
    end
    return z;
  endfunction

  function automatic int score_value(longint z, int shift2);
    longint s;
    s = round_shift(z > 0 ? z : 0, shift2);
    return s > SCORE_FULL ? SCORE_FULL : int'(s);
  endfunction

  function automatic int raw_score(image_t image, menu_t menu_cfg);
    region_values_t x;
    hidden_sums_t a;
    bit sat;
    regions_of(image, x, sat);
    layer1_sums(x, menu_cfg, a);
    return score_value(layer2_sum(a, menu_cfg), menu_cfg.anomaly_shift2);
  endfunction

  // Score a crossing and count every clip it meets
  function automatic anomaly_t model_crossing(image_t image, menu_t menu_cfg);
    anomaly_t result;
    region_values_t x;
    hidden_sums_t a;
    longint z;
    bit sat;
    int value;
    result = '0;
    if (!menu_cfg.anomaly_enable) begin
      crossings_disabled++;
      return result;
    end
    regions_of(image, x, sat);
    for (int i = 0; i < ANOMALY_REGIONS; i++) begin
      bit region_sat;
      void'(region_value(image, i, region_sat));
      if (region_sat) begin
        regions_saturated++;
      end else if (x[i] == REGION_FULL) begin
        regions_clipped++;
      end
    end
    layer1_sums(x, menu_cfg, a);
    for (int j = 0; j < ANOMALY_HIDDEN; j++) begin
      if (a[j] >= longint'(1) <<< (ANOMALY_LAYER1_W - 1) || a[j] < -(longint'(1) <<< (ANOMALY_LAYER1_W - 1))) begin
        errors++;
        $error("reference: layer 1 sum %0d of unit %0d is outside %0d bits", a[j], j,
               ANOMALY_LAYER1_W);
      end
      if (a[j] <= 0) begin
        hidden_relu_zero++;
      end else if (round_shift(a[j], menu_cfg.anomaly_shift1) > HIDDEN_FULL) begin
        hidden_clipped++;
      end else begin
        hidden_mid++;
      end
    end
    z = layer2_sum(a, menu_cfg);
    if (z >= longint'(1) <<< (ANOMALY_LAYER2_W - 1) || z < -(longint'(1) <<< (ANOMALY_LAYER2_W - 1))) begin
      errors++;
      $error("reference: layer 2 sum %0d is outside %0d bits", z, ANOMALY_LAYER2_W);
    end
    value = score_value(z, menu_cfg.anomaly_shift2);
    if (value == 0) begin
      scores_zero++;
    end else if (round_shift(z, menu_cfg.anomaly_shift2) > SCORE_FULL) begin
      scores_clipped++;
    end else begin
      scores_mid++;
    end
    result.score = ANOMALY_SCORE_W'(value);
    result.flag  = value >= int'(menu_cfg.anomaly_thr);
    result.sat   = sat;
    if (value == int'(menu_cfg.anomaly_thr)) begin
      scores_on_threshold++;
    end
    if (result.flag) begin
      flags_set++;
    end else begin
      flags_clear++;
    end
    if (sat) begin
      crossings_saturated++;
    end
    return result;
  endfunction

  // Draw random towers
  function automatic cal_tower_t random_tower(int kind);
    cal_tower_t tower;
    tower = '0;
    tower.pu_below = 1'($urandom);
    case (kind)
      0: ;
      1: begin
        tower.em  = CAL_ET_W'($urandom_range(0, 63));
        tower.had = CAL_ET_W'($urandom_range(0, 31));
      end
      2: begin
        tower.em  = CAL_ET_W'($urandom_range(0, 1023));
        tower.had = CAL_ET_W'($urandom_range(0, 1023));
      end
      3: begin
        tower.em  = CAL_ET_W'($urandom_range(0, 8191));
        tower.had = CAL_ET_W'($urandom_range(0, 8191));
      end
      default: begin
        tower.sat = 1'b1;
        if ($urandom_range(0, 1) == 0) begin
          tower.em  = CAL_FULL_SCALE;
          tower.had = CAL_ET_W'($urandom_range(0, 8191));
        end else begin
          tower.em  = CAL_ET_W'($urandom_range(0, 8191));
          tower.had = CAL_FULL_SCALE;
        end
      end
    endcase
    return tower;
  endfunction

  function automatic group_rows_t random_rows();
    group_rows_t rows;
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        rows[row][col] = random_tower($urandom_range(0, 4));
      end
    end
    return rows;
  endfunction

  // Drive one beat a cycle from the queue, and random rows when idle
  bit stream_bank = 1'b0;

  always @(negedge clk) begin
    if (beat_queue.size() > 0 && beat_queue[0].cycle == cycle) begin
      beat_t beat;
      beat = beat_queue.pop_front();
      if (beat.load_shadow) begin
        menu.shadow <= beat.shadow;
      end
      cal.sb      <= beat.sb;
      cal.rows    <= beat.rows;
      stream_bank <= beat.bank;
    end else begin
      cal.sb   <= '0;
      cal.rows <= random_rows();
    end
  end

  // Send one crossing, its first group space cycles after the last group of the previous one.
  // A marked crossing loads the shadow with its menu unless arming already wrote it.
  task automatic send_crossing(input image_t image, input int space = NORMAL_SPACE);
    int start;
    bit marked;
    sideband_t sb;
    expected_t expected;
    start = last_group_cycle + space;
    if (start < cycle + 1) begin
      start = cycle + 1;
    end
    if (start - last_group_cycle != NORMAL_SPACE && last_group_cycle >= 0) begin
      other_spaces++;
    end
    marked = switch_pending;
    if (marked) begin
      if (pending_menu.anomaly_bank != model_active.anomaly_bank) begin
        bank_switches++;
      end
      model_active   = pending_menu;
      switch_pending = 1'b0;
    end
    if (start - last_group_cycle < NORMAL_SPACE) begin
      short_first = last_group_cycle;
      short_last  = start + NUM_GROUPS - 1;
    end
    sb = '0;
    sb.valid = 1'b1;
    sb.seq = next_seq;
    sb.bcid = BCID_W'($urandom);
    sb.bad_links = NUM_LINKS'($urandom);
    sb.bcid_locked = 1'($urandom);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      beat_t beat;
      beat.cycle = start + g;
      beat.sb = sb;
      beat.sb.group = GROUP_W'(g);
      beat.sb.menu_switch = marked && g == 0;
      beat.rows = image[g];
      beat.load_shadow = marked && g == 0 && !pending_early;
      beat.shadow = model_active;
      beat.bank = model_active.anomaly_bank;
      beat_queue.push_back(beat);
    end
    expected.cycle = start + NUM_GROUPS - 1 + ANOMALY_DEPTH;
    expected.sb = sb;
    expected.sb.group = GROUP_W'(NUM_GROUPS - 1);
    expected.sb.menu_switch = marked;
    expected.result = model_crossing(image, model_active);
    expected_queue.push_back(expected);
    crossings_sent++;
    next_seq++;
    last_group_cycle = start + NUM_GROUPS - 1;

    // Return up to six groups early, so that a shadow write can fall inside this crossing
    while (cycle < last_group_cycle - int'($urandom_range(0, 6))) begin
      @(negedge clk);
    end
  endtask

  // Check every score, its cycle and tag, and zero between scores
  always @(posedge clk) begin
    if (rst_n) begin
      if (expected_queue.size() > 0 && expected_queue[0].cycle == cycle) begin
        expected_t expected;
        expected = expected_queue.pop_front();
        crossings_checked++;
        if (score.sb !== expected.sb) begin
          errors++;
          $error("crossing %0d: sideband %h, expected %h", expected.sb.seq, score.sb, expected.sb);
        end
        if (score.result !== expected.result) begin
          errors++;
          $error("crossing %0d: sat %b flag %b score %0d, expected sat %b flag %b score %0d",
                 expected.sb.seq, score.result.sat, score.result.flag, score.result.score,
                 expected.result.sat, expected.result.flag, expected.result.score);
        end
        if (expected.sb.menu_switch) begin
          armed <= 1'b0;
        end
      end else if (score.sb !== '0 || score.result !== '0) begin
        errors++;
        $error("cycle %0d: score port %h %h without a crossing due", cycle, score.sb, score.result);
      end
    end
  end

  // Check the active bank against the last crossing on the stream, from its third group on
  always @(posedge clk) begin
    if (rst_n && !(cal.sb.valid && cal.sb.group < 2) && weight_access.active_bank !== stream_bank) begin
      errors++;
      $error("cycle %0d: active bank %b, expected %b", cycle, weight_access.active_bank,
             stream_bank);
    end
  end

  // Act as the register file on the weight port
  bit access_busy = 1'b0;

  task automatic acquire_access();
    while (access_busy) begin
      @(negedge clk);
    end
    access_busy = 1'b1;
  endtask

  task automatic weight_op(input bit write, input bit bank, input int row, input int word,
                           input logic [APB_DATA_W-1:0] wdata, input logic [APB_STRB_W-1:0] wstrb);
    int start;
    int waited;
    bit raced;
    bit short_lock;
    logic [APB_DATA_W-1:0] expected_word;
    acquire_access();
    @(negedge clk);

    // Skip a write that the register file would refuse
    if (write && (bank === weight_access.active_bank || (armed && bank == armed_bank))) begin
      writes_skipped++;
      access_busy = 1'b0;
      return;
    end

    weight_access.req   <= 1'b1;
    weight_access.write <= write;
    weight_access.bank  <= bank;
    weight_access.row   <= GROUP_W'(row);
    weight_access.word  <= ANOMALY_WORD_W'(word);
    weight_access.wdata <= wdata;
    weight_access.wstrb <= wstrb;
    start = cycle;
    raced = 1'b0;
    short_lock = 1'b0;
    do begin
      @(negedge clk);
      if (cal.sb.valid) begin
        raced = 1'b1;
      end
      if (cycle >= short_first && cycle <= short_last) begin
        short_lock = 1'b1;
      end
    end while (weight_access.ack !== 1'b1 && cycle - start <= ACK_LIMIT + 4);
    waited = cycle - start;
    if (waited > worst_ack) begin
      worst_ack = waited;
    end
    if (weight_access.ack !== 1'b1 || waited > ACK_LIMIT) begin
      errors++;
      $error("weight %s bank %0d row %0d word %0d: acknowledged after %0d cycles",
             write ? "write" : "read", bank, row, word, waited);
    end
    expected_word = weight_model[bank][row][word];
    if (write) begin
      for (int lane = 0; lane < APB_STRB_W; lane++) begin
        if (wstrb[lane]) begin
          weight_model[bank][row][word][8*lane+:8] = wdata[8*lane+:8];
        end
      end
      written[bank][row][word] = 1'b1;
      weight_writes++;
    end else begin
      weight_reads++;
      if (weight_access.rdata !== expected_word) begin
        errors++;
        $error("weight read bank %0d row %0d word %0d: %h, expected %h", bank, row, word,
               weight_access.rdata, expected_word);
      end
    end
    if (raced) begin
      racing_ops++;
    end
    if (raced && short_lock) begin
      short_lock_ops++;
    end

    // Hold the request through the acknowledge cycle
    @(negedge clk);
    weight_access.req   <= 1'b0;
    weight_access.write <= 1'b0;
    weight_access.wdata <= '0;
    weight_access.wstrb <= '0;
    access_busy = 1'b0;
  endtask

  // Stop a run that has already failed many times
  always @(posedge clk) begin
    if (errors > 100) begin
      $display("TEST FAILED");
      $fatal(1, "stopped after %0d errors", errors);
    end
  end

  // Acknowledge only a request
  always @(posedge clk) begin
    if (rst_n && weight_access.ack === 1'b1 && weight_access.req !== 1'b1) begin
      errors++;
      $error("cycle %0d: weight acknowledge without a request", cycle);
    end
  end

  // Wait for a bank that neither the unit nor a switch uses
  task automatic wait_writable(output bit bank);
    forever begin
      @(negedge clk);
      bank = !weight_access.active_bank;
      if (weight_access.active_bank !== stream_bank) begin
        continue;
      end
      if (armed && armed_bank == bank) begin
        continue;
      end
      if (switch_pending) begin
        continue;
      end
      return;
    end
  endtask

  typedef enum int {
    FILL_RANDOM,
    FILL_MAX,
    FILL_MIN,
    FILL_SMALL,
    FILL_DIAGONAL
  } fill_e;

  // Build one word of weights. The diagonal fill gives unit j the weight 1 on regions j and
  // j + 16 and 0 elsewhere, so each region value shows alone in the score.
  function automatic logic [APB_DATA_W-1:0] fill_word(fill_e fill, int row, int word);
    logic [APB_DATA_W-1:0] value;
    for (int lane = 0; lane < WEIGHTS_PER_WORD; lane++) begin
      int unit;
      int region;
      logic [ANOMALY_WEIGHT_W-1:0] weight;
      unit   = WEIGHTS_PER_WORD * (word % REGION_WORDS) + lane;
      region = ANOMALY_REGIONS_PER_GROUP * row + word / REGION_WORDS;
      case (fill)
        FILL_MAX: weight = ANOMALY_WEIGHT_W'(WEIGHT_MAX);
        FILL_MIN: weight = ANOMALY_WEIGHT_W'(WEIGHT_MIN);
        FILL_SMALL: weight = ANOMALY_WEIGHT_W'($urandom_range(0, 15) - 7);
        FILL_DIAGONAL: weight = ANOMALY_WEIGHT_W'(region % ANOMALY_HIDDEN == unit);
        default: weight = ANOMALY_WEIGHT_W'($urandom);
      endcase
      value[ANOMALY_WEIGHT_W*lane+:ANOMALY_WEIGHT_W] = weight;
    end
    return value;
  endfunction

  // Fill every word of the free bank
  task automatic fill_bank(input fill_e fill, output bit bank);
    wait_writable(bank);
    for (int row = 0; row < NUM_GROUPS; row++) begin
      for (int word = 0; word < ROW_WORDS; word++) begin
        weight_op(1'b1, bank, row, word, fill_word(fill, row, word), '1);
      end
    end
  endtask

  // Read both banks and write bytes of the free bank in the background
  bit traffic_on = 1'b0;

  initial begin
    forever begin
      @(negedge clk);
      if (traffic_on) begin
        int row;
        int word;
        row  = $urandom_range(0, NUM_GROUPS - 1);
        word = $urandom_range(0, ROW_WORDS - 1);
        if ($urandom_range(0, 1) == 0) begin
          bit bank;
          bank = !weight_access.active_bank;
          weight_op(1'b1, bank, row, word, fill_word(FILL_RANDOM, row, word),
                    APB_STRB_W'($urandom_range(1, 15)));
          if ($urandom_range(0, 3) == 0) begin
            weight_op(1'b0, bank, row, word, '0, '0);
          end
        end else begin
          weight_op(1'b0, 1'($urandom), row, word, '0, '0);
        end
        repeat ($urandom_range(0, 3)) @(negedge clk);
      end
    end
  end

  // Read back every word of both banks
  task automatic read_back_all();
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int row = 0; row < NUM_GROUPS; row++) begin
        for (int word = 0; word < ROW_WORDS; word++) begin
          if (written[bank][row][word]) begin
            weight_op(1'b0, 1'(bank), row, word, '0, '0);
          end
        end
      end
    end
  endtask

  // Arm a switch, so that the next crossing sent carries the marker
  task automatic arm_switch(input menu_t menu_cfg);
    while (armed || switch_pending) begin
      @(negedge clk);
    end
    acquire_access();
    menu_cfg.menu_id = 16'(crossings_sent);
    armed = 1'b1;
    armed_bank = menu_cfg.anomaly_bank;
    pending_menu = menu_cfg;
    switch_pending = 1'b1;
    pending_early = $urandom_range(0, 1);
    if (pending_early) begin
      menu.shadow = menu_cfg;
    end
    access_busy = 1'b0;
  endtask

  // Build tower images
  function automatic image_t random_image(int mode);
    image_t image;
    int sat_towers;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      image[g] = random_rows();
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int row = 0; row < ROWS_PER_GROUP; row++) begin
        for (int col = CORE_COL_FIRST; col < CORE_COL_FIRST + CORE_COLS; col++) begin
          int kind;
          case (mode)
            0: kind = $urandom_range(0, 9) < 6 ? 1 : ($urandom_range(0, 3) == 0 ? 0 : 2);
            1: kind = $urandom_range(0, 3) == 0 ? 3 : 1;
            default: kind = $urandom_range(0, 1) == 0 ? 0 : 1;
          endcase
          image[g][row][col] = random_tower(kind);
        end
      end
    end
    sat_towers = $urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0;
    for (int n = 0; n < sat_towers; n++) begin
      image[$urandom_range(0, NUM_GROUPS-1)][$urandom_range(0, ROWS_PER_GROUP-1)]
           [$urandom_range(CORE_COL_FIRST, CORE_COL_FIRST + CORE_COLS - 1)] = random_tower(4);
    end
    return image;
  endfunction

  // Put each wanted region sum in one random tower of its region
  function automatic image_t image_of_sums(region_values_t sums);
    image_t image;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      image[g] = random_rows();
    end
    for (int i = 0; i < ANOMALY_REGIONS; i++) begin
      int row_group;
      int first;
      int pick;
      row_group = i / ANOMALY_REGIONS_PER_GROUP;
      first = CORE_COL_FIRST + ANOMALY_REGION_SIDE * (i % ANOMALY_REGIONS_PER_GROUP);
      pick = $urandom_range(0, ANOMALY_REGION_SIDE * ANOMALY_REGION_SIDE - 1);
      for (int row = 0; row < ROWS_PER_GROUP; row++) begin
        for (int col = first; col < first + ANOMALY_REGION_SIDE; col++) begin
          cal_tower_t tower;
          tower = '0;
          tower.pu_below = 1'($urandom);
          if (ANOMALY_REGION_SIDE * row + col - first == pick) begin
            tower.em  = CAL_ET_W'(sums[i] > CAL_FULL_SCALE ? CAL_FULL_SCALE : sums[i]);
            tower.had = CAL_ET_W'(sums[i] > CAL_FULL_SCALE ? sums[i] - CAL_FULL_SCALE : 0);
          end
          image[row_group][row][col] = tower;
        end
      end
    end
    return image;
  endfunction

  // Give exact region values, each sum anywhere in its rounding interval
  function automatic image_t image_of_regions(region_values_t x);
    region_values_t sums;
    for (int i = 0; i < ANOMALY_REGIONS; i++) begin
      sums[i] = 16 * x[i];
      if (x[i] > 0) begin
        sums[i] += int'($urandom_range(0, 15)) - 8;
      end
      if (sums[i] > 2 * CAL_FULL_SCALE) begin
        sums[i] = 2 * CAL_FULL_SCALE;
      end
    end
    return image_of_sums(sums);
  endfunction

  function automatic image_t uniform_image(int em, int had, bit sat);
    image_t image;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      image[g] = random_rows();
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int row = 0; row < ROWS_PER_GROUP; row++) begin
        for (int col = CORE_COL_FIRST; col < CORE_COL_FIRST + CORE_COLS; col++) begin
          image[g][row][col] = '0;
          image[g][row][col].em = CAL_ET_W'(em);
          image[g][row][col].had = CAL_ET_W'(had);
          image[g][row][col].sat = sat;
          image[g][row][col].pu_below = 1'($urandom);
        end
      end
    end
    return image;
  endfunction

  // Build menus
  function automatic menu_t anomaly_menu(bit bank, int shift1, int shift2, int bias, int out_weight,
                                         int offset, int threshold);
    menu_t menu_cfg;
    menu_cfg = MENU_RESET;
    menu_cfg.anomaly_enable = 1'b1;
    menu_cfg.anomaly_bank = bank;
    menu_cfg.anomaly_shift1 = ANOMALY_SHIFT_W'(shift1);
    menu_cfg.anomaly_shift2 = ANOMALY_SHIFT_W'(shift2);
    menu_cfg.anomaly_thr = ANOMALY_SCORE_W'(threshold);
    menu_cfg.anomaly_offset = ANOMALY_OFFSET_W'(offset);
    for (int j = 0; j < ANOMALY_HIDDEN; j++) begin
      menu_cfg.anomaly_bias[j] = ANOMALY_BIAS_W'(bias);
      menu_cfg.anomaly_out_weight[j] = ANOMALY_WEIGHT_W'(out_weight);
    end
    return menu_cfg;
  endfunction

  function automatic int clamp(longint value, longint low, longint high);
    if (value < low) begin
      return int'(low);
    end
    if (value > high) begin
      return int'(high);
    end
    return int'(value);
  endfunction

  // Find the smallest shift that brings a value near the wanted size
  function automatic int fitted_shift(longint value, int size);
    int shift;
    shift = 0;
    while (shift < SHIFT_MAX && (value >>> shift) > size) begin
      shift++;
    end
    return shift;
  endfunction

  // Draw a menu on a bank, with shifts fitted to a sample image half the time and a
  // threshold near its score
  function automatic menu_t random_menu(bit bank, image_t sample);
    menu_t menu_cfg;
    region_values_t x;
    hidden_sums_t a;
    longint largest;
    bit sat;
    int value;
    menu_cfg =
        anomaly_menu(bank, $urandom_range(0, SHIFT_MAX), $urandom_range(0, SHIFT_MAX), 0, 0, 0, 0);
    menu_cfg.anomaly_enable = $urandom_range(0, 7) != 0;
    menu_cfg.anomaly_offset =
        ANOMALY_OFFSET_W'($urandom_range(0, 3) == 0 ? $urandom : $urandom_range(0, 4000) - 2000);
    for (int j = 0; j < ANOMALY_HIDDEN; j++) begin
      menu_cfg.anomaly_bias[j] =
          ANOMALY_BIAS_W'($urandom_range(0, 3) == 0 ? $urandom : $urandom_range(0, 100000) - 50000);
      menu_cfg.anomaly_out_weight[j] = ANOMALY_WEIGHT_W'($urandom);
    end
    if ($urandom_range(0, 1) == 0) begin
      regions_of(sample, x, sat);
      layer1_sums(x, menu_cfg, a);
      largest = 0;
      foreach (a[j]) begin
        if (a[j] > largest) begin
          largest = a[j];
        end
      end
      menu_cfg.anomaly_shift1 = ANOMALY_SHIFT_W'(fitted_shift(largest, 300));
      menu_cfg.anomaly_shift2 = ANOMALY_SHIFT_W'(fitted_shift(layer2_sum(a, menu_cfg), 40000));
    end
    value = raw_score(sample, menu_cfg);
    case ($urandom_range(0, 7))
      0: menu_cfg.anomaly_thr = '0;
      1: menu_cfg.anomaly_thr = ANOMALY_SCORE_W'($urandom);
      default: begin
        menu_cfg.anomaly_thr =
            ANOMALY_SCORE_W'(clamp(value + int'($urandom_range(0, 6)) - 3, 0, SCORE_FULL));
      end
    endcase
    return menu_cfg;
  endfunction

  // Switch to a menu and send one crossing, the threshold on, below or above its score
  task automatic send_with_menu(input image_t image, input menu_t menu_cfg,
                                input int threshold_step);
    menu_cfg.anomaly_thr =
        ANOMALY_SCORE_W'(clamp(raw_score(image, menu_cfg) + threshold_step, 0, SCORE_FULL));
    arm_switch(menu_cfg);
    send_crossing(image);
  endtask

  // Run the directed cases
  task automatic case_reset_values();
    $display("case: crossings with the reset menu give zero");
    for (int n = 0; n < 3; n++) begin
      send_crossing(random_image(1));
    end
  endtask

  task automatic case_fill_banks();
    bit bank;
    menu_t menu_cfg;
    $display("case: fill both weight banks, the active one after a switch away from it");
    fill_bank(FILL_RANDOM, bank);
    menu_cfg = MENU_RESET;
    menu_cfg.anomaly_bank = bank;
    arm_switch(menu_cfg);
    send_crossing(random_image(0));
    for (int n = 0; n < 3; n++) begin
      send_crossing(random_image(0));
    end
    fill_bank(FILL_RANDOM, bank);
    for (int n = 0; n < 32; n++) begin
      weight_op(1'b0, 1'($urandom), $urandom_range(0, NUM_GROUPS - 1),
                $urandom_range(0, ROW_WORDS - 1), '0, '0);
    end
  endtask

  task automatic case_extremes();
    bit bank;
    image_t full_sat;
    image_t full_et;
    $display("case: accumulators at their extremes, weights 127 then -128");
    full_sat = uniform_image(8191, 8191, 1'b1);
    full_et  = uniform_image(8191, 8191, 1'b0);
    fill_bank(FILL_MAX, bank);

    // Reach the largest sums with every pair of extreme shifts
    for (int shifts = 0; shifts < 4; shifts++) begin
      menu_t menu_cfg;
      menu_cfg = anomaly_menu(bank, shifts[0] ? SHIFT_MAX : 0, shifts[1] ? SHIFT_MAX : 0, BIAS_MAX,
                              127, OFFSET_MAX, 0);
      send_with_menu(full_sat, menu_cfg, 0);
      send_crossing(full_et);
    end
    send_with_menu(full_et, anomaly_menu(bank, 12, 4, BIAS_MAX, 127, OFFSET_MAX, 0), -1);

    // Reach the lowest output sums
    send_with_menu(full_sat, anomaly_menu(bank, 0, 0, BIAS_MAX, -128, OFFSET_MIN, 0), 0);
    send_with_menu(full_sat, anomaly_menu(bank, 0, 0, BIAS_MIN, -128, OFFSET_MAX, 0), 1);

    // Reach the lowest hidden sums with the weights -128
    fill_bank(FILL_MIN, bank);
    for (int shifts = 0; shifts < 4; shifts++) begin
      menu_t menu_cfg;
      menu_cfg = anomaly_menu(bank, shifts[0] ? SHIFT_MAX : 0, shifts[1] ? 4 : 0, BIAS_MIN, 127,
                              OFFSET_MAX, 0);
      send_with_menu(full_sat, menu_cfg, 0);
      send_crossing(full_et);
    end
    send_with_menu(full_sat, anomaly_menu(bank, 0, 0, BIAS_MAX, 127, OFFSET_MIN, 0), 0);
  endtask

  // Put region sums on the rounding and clip edges
  task automatic case_region_edges();
    bit bank;
    region_values_t sums;
    int high_sums[8] = '{16343, 16344, 16359, 16360, 16375, 16376, 16382, 16368};
    int low_sums[8] = '{0, 7, 8, 23, 24, 9, 1000, 4095};
    $display("case: region sums on the rounding and 1023 edges");
    fill_bank(FILL_DIAGONAL, bank);
    for (int n = 0; n < 4; n++) begin
      foreach (sums[i]) begin
        sums[i] = high_sums[$urandom_range(0, 7)];
      end
      if (n == 0) begin
        send_with_menu(image_of_sums(sums), anomaly_menu(bank, 0, 0, -1900, 1, 0, 0), 0);
      end else begin
        send_crossing(image_of_sums(sums));
      end
    end
    send_crossing(uniform_image(1022, 1, 1'b0));
    send_crossing(uniform_image(1023, 1, 1'b0));
    send_crossing(uniform_image(1024, 0, 1'b0));
    for (int n = 0; n < 4; n++) begin
      foreach (sums[i]) begin
        sums[i] = low_sums[$urandom_range(0, 7)];
      end
      if (n == 0) begin
        send_with_menu(image_of_sums(sums), anomaly_menu(bank, 0, 0, 0, 1, 0, 0), 0);
      end else begin
        send_crossing(image_of_sums(sums));
      end
    end

    // Saturate one tower in a region of small sums
    foreach (sums[i]) begin
      sums[i] = low_sums[$urandom_range(0, 7)];
    end
    for (int n = 0; n < 3; n++) begin
      image_t image;
      int region;
      region = $urandom_range(0, ANOMALY_REGIONS - 1);
      image = image_of_sums(sums);
      image[region / 4][$urandom_range(0, 3)][CORE_COL_FIRST + 4 * (region % 4) + $urandom_range(0, 3)] =
          '{pu_below: 1'b0, sat: 1'b1, had: '0, em: CAL_FULL_SCALE};
      send_crossing(image);
    end
  endtask

  // Set each bias so that its hidden sum lands on a clip or rounding edge
  task automatic case_hidden_edges();
    bit bank;
    int shifts[5] = '{0, 1, 3, 6, 10};
    $display("case: hidden sums on the ReLU, rounding and 255 edges");
    fill_bank(FILL_SMALL, bank);
    foreach (shifts[k]) begin
      int shift1;
      region_values_t x;
      image_t image;
      menu_t menu_cfg;
      hidden_sums_t a;
      bit sat;
      longint half;
      longint targets[ANOMALY_HIDDEN];
      shift1 = shifts[k];
      half = shift1 == 0 ? 0 : longint'(1) << (shift1 - 1);
      targets = '{-1, 0, 1, half - 1, half, half + 1, (longint'(509) << shift1) / 2 - 1,
                  (longint'(509) << shift1) / 2, (longint'(511) << shift1) / 2 - 1,
                  (longint'(511) << shift1) / 2, longint'(256) << shift1,
                  (longint'(256) << shift1) + 1, longint'(300) << shift1, -300000, 200000,
                  longint'(37) << shift1};
      foreach (x[i]) begin
        x[i] = $urandom_range(0, 3) == 0 ? $urandom_range(0, REGION_FULL) : 0;
      end
      image = image_of_regions(x);
      menu_cfg = anomaly_menu(bank, shift1, 0, 0, 0, 0, 0);
      regions_of(image, x, sat);
      layer1_sums(x, menu_cfg, a);
      for (int j = 0; j < ANOMALY_HIDDEN; j++) begin
        menu_cfg.anomaly_bias[j] = ANOMALY_BIAS_W'(clamp(targets[j] - a[j], BIAS_MIN, BIAS_MAX));
        menu_cfg.anomaly_out_weight[j] = ANOMALY_WEIGHT_W'(j + 1);
      end
      menu_cfg.anomaly_shift2 = ANOMALY_SHIFT_W'($urandom_range(0, 3));
      send_with_menu(image, menu_cfg, 0);
    end
  endtask

  // Set the offset so that the output sum lands on a clip or rounding edge
  task automatic case_score_edges();
    bit bank;
    image_t image;
    $display("case: output sums on the zero, rounding and 65535 edges, threshold on the score");
    fill_bank(FILL_RANDOM, bank);
    image = random_image(0);
    for (int shift2 = 0; shift2 < 4; shift2++) begin
      longint half;
      longint targets[9];
      half = shift2 == 0 ? 0 : longint'(1) << (shift2 - 1);
      targets = '{-1, 0, 1, half - 1, half, (longint'(131071) << shift2) / 2 - 1,
                  (longint'(131071) << shift2) / 2, longint'(65536) << shift2,
                  (longint'(65536) << shift2) + 1};
      foreach (targets[t]) begin
        menu_t menu_cfg;
        hidden_sums_t a;
        region_values_t x;
        bit sat;
        menu_cfg = anomaly_menu(bank, 0, shift2, 0, 0, 0, 0);
        regions_of(image, x, sat);
        layer1_sums(x, menu_cfg, a);
        menu_cfg.anomaly_shift1 = ANOMALY_SHIFT_W'(fitted_shift(a[0] > a[1] ? a[0] : a[1], 255));
        for (int j = 0; j < ANOMALY_HIDDEN; j++) begin
          menu_cfg.anomaly_out_weight[j] = ANOMALY_WEIGHT_W'($urandom);
        end
        menu_cfg.anomaly_offset = '0;
        menu_cfg.anomaly_offset =
            ANOMALY_OFFSET_W'(clamp(targets[t] - layer2_sum(a, menu_cfg), OFFSET_MIN, OFFSET_MAX));
        send_with_menu(image, menu_cfg, int'(t % 3) - 1);
      end
    end
  endtask

  // Switch banks at markers while the free bank is written
  task automatic case_bank_switch();
    $display("case: a switch to a bank just after a write to each of its rows");
    for (int row = 0; row < NUM_GROUPS; row++) begin
      image_t image;
      bit bank;
      image = random_image(1);
      while (armed) begin
        @(negedge clk);
      end
      wait_writable(bank);
      for (int n = 0; n < 2; n++) begin
        weight_op(1'b1, bank, row, $urandom_range(0, ROW_WORDS - 1), fill_word(FILL_RANDOM, row, 0),
                  APB_STRB_W'($urandom_range(1, 15)));
      end
      arm_switch(random_menu(bank, image));
      send_crossing(image, 2);
      send_crossing(random_image(0));
    end
    $display("case: bank switches at markers with writes to the free bank");
    traffic_on = 1'b1;
    for (int n = 0; n < 12; n++) begin
      image_t image;
      image = random_image($urandom_range(0, 2));
      arm_switch(random_menu(n % 3 == 2 ? model_active.anomaly_bank : !model_active.anomaly_bank,
                             image));
      for (int k = 0; k < 4; k++) begin
        send_crossing(k == 0 ? image : random_image(0));
      end
    end
    traffic_on = 1'b0;
  endtask

  // Start crossings 2 to 9 cycles after the last group of the previous one
  task automatic case_short_lock();
    $display("case: short locks with weight accesses in flight");
    foreach (written[b, r, w]) begin
      written[b][r][w] = 1'b0;
    end
    traffic_on = 1'b1;
    for (int round = 0; round < 6; round++) begin
      for (int space = 2; space <= 9; space++) begin
        image_t image;
        image = random_image(0);
        if ((space == 5 || (space == 2 && round % 2 == 1)) && !armed) begin
          arm_switch(random_menu(!model_active.anomaly_bank, image));
        end
        send_crossing(image, space);
        for (int k = 0; k < 2; k++) begin
          send_crossing(random_image(0));
        end
      end
      for (int k = 0; k < 20; k++) begin
        send_crossing(random_image(0), 2);
      end
    end
    traffic_on = 1'b0;
    while (access_busy) begin
      @(negedge clk);
    end
    read_back_all();
  endtask

  // Reset the unit inside a crossing, with scores in flight. Nothing in flight gets a score,
  // the active menu returns to its reset value and the weight RAM keeps its words.
  task automatic case_reset();
    $display("case: reset inside a crossing with scores in flight");
    for (int n = 0; n < 4; n++) begin
      arm_switch(anomaly_menu(!model_active.anomaly_bank, 8, 2, 1000, 50, 100, 500));
      send_crossing(random_image(0));
      send_crossing(random_image(0), n == 0 ? 2 : NORMAL_SPACE);
      while (access_busy) begin
        @(negedge clk);
      end
      repeat ($urandom_range(0, 14)) @(negedge clk);
      rst_n = 1'b0;
      $display("  reset from cycle %0d with %0d scores in flight", cycle, expected_queue.size());
      crossings_cut += expected_queue.size();
      expected_queue.delete();
      beat_queue.delete();
      armed = 1'b0;
      switch_pending = 1'b0;
      model_active = MENU_RESET;
      menu.shadow = MENU_RESET;
      stream_bank = 1'b0;
      repeat ($urandom_range(1, 4)) @(negedge clk);
      rst_n = 1'b1;
      $display("  reset released in cycle %0d", cycle);
      for (int k = 0; k < 2; k++) begin
        send_crossing(random_image(1));
      end
      arm_switch(random_menu(1'b1, random_image(0)));
      for (int k = 0; k < 3; k++) begin
        send_crossing(random_image(0));
      end
    end
  endtask

  // Send random crossings with menu switches, gaps, short locks and weight traffic
  task automatic case_random(input int count);
    $display("case: %0d random crossings with weight traffic", count);
    traffic_on = 1'b1;
    for (int n = 0; n < count; n++) begin
      image_t image;
      int space;
      image = random_image($urandom_range(0, 2));
      if (!armed && !switch_pending && $urandom_range(0, 3) == 0) begin
        arm_switch(random_menu($urandom_range(0, 1) == 0 ? model_active.anomaly_bank
                                                         : !model_active.anomaly_bank, image));
      end
      case ($urandom_range(0, 19))
        0: space = $urandom_range(2, NORMAL_SPACE - 1);
        1: space = $urandom_range(NORMAL_SPACE + 1, 40);
        default: space = NORMAL_SPACE;
      endcase
      send_crossing(image, space);
      if (n % 100 == 99) begin
        $display("  %0d crossings sent", n + 1);
      end
    end
    traffic_on = 1'b0;
  endtask

  // Run the sequence
  initial begin
    int random_count;
    if (!$value$plusargs("crossings=%d", random_count)) begin
      random_count = 300;
    end
    if (!$value$plusargs("resets=%d", resets)) begin
      resets = 0;
    end
    menu.shadow = MENU_RESET;
    model_active = MENU_RESET;
    pending_menu = MENU_RESET;
    cal.sb = '0;
    cal.rows = '0;
    weight_access.req = 1'b0;
    weight_access.write = 1'b0;
    weight_access.bank = 1'b0;
    weight_access.row = '0;
    weight_access.word = '0;
    weight_access.wdata = '0;
    weight_access.wstrb = '0;
    foreach (weight_model[b, r, w]) begin
      weight_model[b][r][w] = 'x;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if (weight_access.active_bank !== 1'b0) begin
      errors++;
      $error("active bank after reset is %b", weight_access.active_bank);
    end

    case_reset_values();
    case_fill_banks();
    case_extremes();
    case_region_edges();
    case_hidden_edges();
    case_score_edges();
    case_bank_switch();
    case_short_lock();
    if (resets) begin
      case_reset();
    end
    case_random(random_count);

    repeat (ANOMALY_DEPTH + 2 * XING_CYCLES) @(negedge clk);
    while (access_busy) begin
      @(negedge clk);
    end
    foreach (written[b, r, w]) begin
      written[b][r][w] = 1'b1;
    end
    read_back_all();

    $display(
        "crossings sent %0d, checked %0d, cut by a reset %0d; disabled %0d, saturated %0d, off the %0d-cycle spacing %0d, bank switches %0d",
        crossings_sent, crossings_checked, crossings_cut, crossings_disabled, crossings_saturated,
        XING_CYCLES, other_spaces, bank_switches);
    $display("regions clipped %0d, saturated %0d; hidden zero %0d, clipped %0d, between %0d",
             regions_clipped, regions_saturated, hidden_relu_zero, hidden_clipped, hidden_mid);
    $display(
        "scores zero %0d, clipped %0d, between %0d, on the threshold %0d; flags set %0d, clear %0d",
        scores_zero, scores_clipped, scores_mid, scores_on_threshold, flags_set, flags_clear);
    $display(
        "weight reads %0d, writes %0d, skipped %0d, racing the network %0d, in short locks %0d, slowest acknowledge %0d cycles",
        weight_reads, weight_writes, writes_skipped, racing_ops, short_lock_ops, worst_ack);
    if (crossings_checked + crossings_cut != crossings_sent || expected_queue.size() != 0) begin
      errors++;
      $error("%0d crossings sent but %0d checked and %0d cut by a reset", crossings_sent,
             crossings_checked, crossings_cut);
    end
    if (regions_clipped == 0 || regions_saturated == 0 || hidden_relu_zero == 0 ||
        hidden_clipped == 0 || hidden_mid == 0 || scores_zero == 0 || scores_clipped == 0 ||
        scores_mid == 0 || scores_on_threshold == 0 || flags_set == 0 || flags_clear == 0 ||
        crossings_disabled == 0 || bank_switches == 0 || (resets != 0 && crossings_cut == 0) || racing_ops == 0 || short_lock_ops == 0) begin
      errors++;
      $error("a case did not exercise what it was built for");
    end
    if (weight_access.active_bank !== model_active.anomaly_bank) begin
      errors++;
      $error("active bank %b, expected %b", weight_access.active_bank, model_active.anomaly_bank);
    end
    $display(
        "summary: %0d crossings checked, %0d weight reads and %0d writes, slowest acknowledge %0d cycles, %0d errors",
        crossings_checked, weight_reads, weight_writes, worst_ack, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
