// Shared RAM access unit testbench

module tb_ram_shared #(
    parameter int DEPTH = 64,
    parameter int ROW_W = 256
);
  import ery_pkg::*;

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int ROWS = DEPTH / 2;
  localparam int ROW_INDEX_W = $clog2(ROWS);
  localparam int ROW_WORDS = ROW_W / APB_DATA_W;
  localparam int WORD_INDEX_W = $clog2(ROW_WORDS);
  localparam int ROW_BYTES = ROW_W / 8;
  localparam int ACK_LIMIT = 24;
  localparam int WATCHDOG_CYCLES = 2000000;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ROW_BYTES-1:0] byte_mask_t;

  // Step of the access in the first cycle of a reset
  typedef enum int {
    PLACE_IDLE,
    PLACE_READ_HELD,
    PLACE_READ,
    PLACE_MERGE,
    PLACE_WRITE_HELD,
    PLACE_WRITE,
    PLACE_ACK,
    PLACE_PREADY,
    PLACE_COUNT
  } place_e;

  function automatic string place_name(place_e place);
    case (place)
      PLACE_IDLE: return "idle";
      PLACE_READ_HELD: return "read held by the owner";
      PLACE_READ: return "row read";
      PLACE_MERGE: return "between read and write";
      PLACE_WRITE_HELD: return "write held by the owner";
      PLACE_WRITE: return "row write";
      PLACE_ACK: return "acknowledge";
      default: return "pready";
    endcase
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  logic owner_read = 1'b0;
  logic [ADDR_W-1:0] owner_address = '0;
  row_t row_data;

  ery_ram_access_if #(
      .ROW_INDEX_W (ROW_INDEX_W),
      .WORD_INDEX_W(WORD_INDEX_W)
  ) access ();

  ery_ram_shared #(
      .DEPTH(DEPTH),
      .ROW_W(ROW_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .owner_read(owner_read),
      .owner_address(owner_address),
      .active_bank(1'b0),
      .row_data(row_data),
      .access(access.owner)
  );

  always #5 clk = ~clk;

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  // Count cycles for the schedule
  always @(posedge clk) cycle <= cycle + 1;

  // The checkers' copy of the rows and of the bytes written, compared with the model
  logic [1:0][ROWS-1:0][ROW_BYTES-1:0] copy_written;
  logic [1:0][ROWS-1:0][ROW_W-1:0] copy_rows;

  ery_ram_written_chk #(
      .BANKS(2),
      .ROWS(ROWS),
      .ROW_BYTES(ROW_BYTES)
  ) u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .req(access.req),
      .write(access.write),
      .bank(access.bank),
      .row(access.row),
      .word(access.word),
      .wdata(access.wdata),
      .wstrb(access.wstrb),
      .ram_write(u_dut.u_ram.en && u_dut.u_ram.we),
      .ram_address(u_dut.u_ram.addr),
      .ram_row(u_dut.u_ram.wdata),
      .written(copy_written),
      .rows(copy_rows)
  );

  // Reference model of the RAM, with the bytes written since the start
  row_t model_rows[DEPTH];
  byte_mask_t model_known[DEPTH];

  // The row under access may hold its old or its new contents until the access is settled
  logic pending = 1'b0;
  logic [ADDR_W-1:0] pending_address;
  row_t pending_old;
  row_t pending_new;

  // Statistics that show each case did what it was built for
  int place_trials[2][PLACE_COUNT];
  int place_new[2][PLACE_COUNT];
  int writes_done = 0;
  int reads_done = 0;
  int reads_checked = 0;
  int owner_reads_checked = 0;
  int owner_held_ops = 0;
  int first_cycle_ops = 0;
  int first_writes = 0;
  int held_through_reset = 0;
  int worst_ack = 0;

  // Owner delays of the reset sweep, before the row read and after it
  int read_holds[4] = '{0, 1, 2, 5};
  int write_holds[5] = '{0, 1, 2, 3, 6};

  function automatic row_t merge_word(row_t row, int word, logic [APB_DATA_W-1:0] wdata,
                                      logic [APB_STRB_W-1:0] wstrb);
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      if (wstrb[lane]) row[APB_DATA_W*word+8*lane+:8] = wdata[8*lane+:8];
    end
    return row;
  endfunction

  function automatic byte_mask_t word_bytes(int word, logic [APB_STRB_W-1:0] wstrb);
    byte_mask_t mask;
    mask = '0;
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      if (wstrb[lane]) mask[APB_STRB_W*word+lane] = 1'b1;
    end
    return mask;
  endfunction

  function automatic bit same_bytes(row_t actual, row_t expected, byte_mask_t mask);
    for (int index = 0; index < ROW_BYTES; index++) begin
      if (mask[index] && actual[8*index+:8] !== expected[8*index+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic row_t ram_row(logic [ADDR_W-1:0] address);
    return u_dut.u_ram.u_model.mem[address];
  endfunction

  // Register-file side, held as the register file holds it: reset clears the request, a
  // setup phase loads it, and pready follows the acknowledge by a cycle
  logic setup = 1'b0;
  logic setup_write = 1'b0;
  logic [ADDR_W-1:0] setup_address = '0;
  logic [WORD_INDEX_W-1:0] setup_word = '0;
  logic [APB_DATA_W-1:0] setup_wdata = '0;
  logic [APB_STRB_W-1:0] setup_wstrb = '0;
  logic keep_request = 1'b0;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;

  always @(posedge clk) begin
    if (!rst_n && !keep_request) begin
      access.req <= 1'b0;
      access.write <= 1'b0;
      access.bank <= 1'b0;
      access.row <= '0;
      access.word <= '0;
      access.wdata <= '0;
      access.wstrb <= '0;
      pready <= 1'b0;
      prdata <= '0;
    end else begin
      pready <= 1'b0;
      prdata <= '0;
      if (setup) begin
        access.req <= 1'b1;
        access.write <= setup_write;
        {access.bank, access.row} <= setup_address;
        access.word <= setup_word;
        access.wdata <= setup_wdata;
        access.wstrb <= setup_write ? setup_wstrb : '0;
      end
      if (access.ack === 1'b1) begin
        access.req <= 1'b0;
        pready <= 1'b1;
        prdata <= access.write ? '0 : access.rdata;
      end
    end
  end

  // Follow the access through the RAM port
  wire access_read = u_dut.u_ram.en && !u_dut.u_ram.we && !owner_read;
  wire ram_write = u_dut.u_ram.en && u_dut.u_ram.we;

  // Step the access is due to take in this cycle, which a reset holds back
  wire read_due = u_dut.u_access.state == RAM_ACCESS_IDLE && access.req === 1'b1 && !owner_read;
  wire write_due = u_dut.u_access.state == RAM_ACCESS_WRITE && !owner_read;
  int reset_cycles = 0;
  logic read_done = 1'b0;
  logic write_done = 1'b0;
  int read_cycle = -1;
  place_e reset_place = PLACE_IDLE;

  function automatic place_e place_now();
    if (pready === 1'b1) return PLACE_PREADY;
    if (access.req !== 1'b1) return PLACE_IDLE;
    if (access.ack === 1'b1) return PLACE_ACK;
    if (write_due) return PLACE_WRITE;
    if (read_done) return owner_read ? PLACE_WRITE_HELD : PLACE_MERGE;
    if (read_due) return PLACE_READ;
    return PLACE_READ_HELD;
  endfunction

  always @(posedge clk) begin
    if (!rst_n && reset_cycles == 0) reset_place <= place_now();
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;

    // The access reads and writes the RAM in no cycle of a reset
    if (!rst_n && (access_read || ram_write !== 1'b0)) begin
      errors++;
      $error("RAM %s by the access in cycle %0d, the %0d. cycle of a reset",
             ram_write ? "write" : "read", cycle, reset_cycles + 1);
    end

    // Nothing is acknowledged or written from the second cycle of a reset on
    if (!rst_n && reset_cycles > 0) begin
      if (access.ack === 1'b1) begin
        errors++;
        $error("acknowledge in cycle %0d, the %0d. cycle of a reset", cycle, reset_cycles + 1);
      end
      if (ram_write !== 1'b0) begin
        errors++;
        $error("RAM write in cycle %0d, the %0d. cycle of a reset", cycle, reset_cycles + 1);
      end
    end

    if (access.req !== 1'b1 || access.ack === 1'b1) begin
      read_done  <= 1'b0;
      write_done <= 1'b0;
    end else begin
      if (access_read) begin
        read_done  <= 1'b1;
        read_cycle <= cycle;
      end
      if (ram_write) write_done <= 1'b1;
    end
  end

  // Owner reads see the model's row a cycle later
  logic owner_check = 1'b0;
  logic [ADDR_W-1:0] owner_check_address;

  always @(posedge clk) begin
    if (owner_check) begin
      byte_mask_t mask;
      mask = model_known[owner_check_address];
      owner_reads_checked++;
      if (!same_bytes(row_data, model_rows[owner_check_address], mask) && !(pending &&
          owner_check_address == pending_address && (same_bytes(row_data, pending_old, mask) ||
          same_bytes(row_data, pending_new, mask)))) begin
        errors++;
        $error("owner read of row %0d in cycle %0d: %h, expected %h", owner_check_address,
               cycle - 1, row_data, model_rows[owner_check_address]);
      end
    end
    owner_check <= owner_read === 1'b1;
    owner_check_address <= owner_address;
  end

  // Compare every row of the RAM and of the checkers' copy with the model
  task automatic check_all_rows(input string where);
    for (int address = 0; address < DEPTH; address++) begin
      row_t actual;
      row_t copy;
      byte_mask_t copy_known;
      actual = ram_row(ADDR_W'(address));
      copy = copy_rows[address/ROWS][address%ROWS];
      copy_known = copy_written[address/ROWS][address%ROWS];
      if (!same_bytes(actual, model_rows[address], model_known[address])) begin
        errors++;
        $error("%s: row %0d holds %h, expected %h", where, address, actual,
               model_rows[address]);
      end
      if (copy_known !== model_known[address]
          || !same_bytes(copy, model_rows[address], model_known[address])) begin
        errors++;
        $error("%s: checker copy of row %0d is %h with bytes %h written, expected %h and %h",
               where, address, copy, copy_known, model_rows[address], model_known[address]);
      end
    end
  endtask

  // One access from its setup phase: the owner reads in the first read_hold cycles of the
  // request and in write_hold cycles from the one after the row read, and a reset of
  // reset_length cycles starts reset_offset cycles after the request (none if negative)
  task automatic run_access(input bit write, input logic [ADDR_W-1:0] address, input int word,
                            input logic [APB_DATA_W-1:0] wdata,
                            input logic [APB_STRB_W-1:0] wstrb, input int read_hold,
                            input int write_hold, input int reset_offset,
                            input int reset_length, output bit completed,
                            output logic [APB_DATA_W-1:0] rdata);
    int offset;
    int read_at;
    bit done;
    completed = 1'b0;
    rdata = 'x;
    read_at = -1;
    done = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    owner_read = 1'b0;
    setup = 1'b1;
    setup_write = write;
    setup_address = address;
    setup_word = WORD_INDEX_W'(word);
    setup_wdata = wdata;
    setup_wstrb = wstrb;
    offset = 0;
    while (!done) begin
      bit in_reset;
      @(negedge clk);
      setup = 1'b0;
      if (pready === 1'b1 && !completed) begin
        completed = 1'b1;
        rdata = prdata;
        if (offset - 1 > worst_ack) worst_ack = offset - 1;
      end
      if (read_at < 0 && read_cycle == cycle - 1 && read_done) read_at = offset - 1;
      in_reset = reset_offset >= 0 && offset >= reset_offset
          && offset < reset_offset + reset_length;
      rst_n = !in_reset;

      // The owner reads as planned, and in a reset only in its first cycle
      owner_read = (offset < read_hold || (read_at >= 0 && offset > read_at
          && offset <= read_at + write_hold)) && !(in_reset && offset > reset_offset);
      owner_address = ADDR_W'($urandom);
      if ($urandom_range(0, 3) == 0) owner_address = address;
      if (owner_read && access.req === 1'b1) owner_held_ops++;

      if (reset_offset >= 0) begin
        done = offset >= reset_offset + reset_length - 1;
      end else begin
        done = completed;
      end
      if (offset > ACK_LIMIT + read_hold + write_hold + 8 && !completed && reset_offset < 0) begin
        errors++;
        $error("%s of row %0d word %0d not acknowledged after %0d cycles", write ? "write" : "read",
               address, word, offset);
        done = 1'b1;
      end
      offset++;
    end
  endtask

  // A whole access without reset, checked against the model
  task automatic plain_access(input bit write, input logic [ADDR_W-1:0] address, input int word,
                              input logic [APB_DATA_W-1:0] wdata,
                              input logic [APB_STRB_W-1:0] wstrb, input int read_hold = 0,
                              input int write_hold = 0);
    bit completed;
    logic [APB_DATA_W-1:0] rdata;
    pending = 1'b1;
    pending_address = address;
    pending_old = model_rows[address];
    pending_new = write ? merge_word(model_rows[address], word, wdata, wstrb) : model_rows[address];
    run_access(write, address, word, wdata, wstrb, read_hold, write_hold, -1, 0, completed, rdata);
    pending = 1'b0;
    if (!completed) return;
    if (write) begin
      model_rows[address] = pending_new;
      model_known[address] |= word_bytes(word, wstrb);
      writes_done++;
    end else begin
      byte_mask_t mask;
      mask = word_bytes(word, '1) & model_known[address];
      reads_done++;
      if (mask == word_bytes(word, '1)) reads_checked++;
      if (!same_bytes(ROW_W'(rdata) << (APB_DATA_W * word), model_rows[address], mask)) begin
        errors++;
        $error("read of row %0d word %0d: %h, expected %h", address, word, rdata,
               model_rows[address][APB_DATA_W*word+:APB_DATA_W]);
      end
    end
  endtask

  // Settle a cut access: the word holds its old value or the bytes written, and nothing else
  // changes. A transfer that gave pready must hold the bytes written.
  task automatic settle(input bit write, input logic [ADDR_W-1:0] address, input int word,
                        input logic [APB_STRB_W-1:0] wstrb, input bit completed,
                        input place_e place);
    row_t actual;
    byte_mask_t new_known;
    bit is_old;
    bit is_new;
    actual = ram_row(address);
    new_known = model_known[address] | (write ? word_bytes(word, wstrb) : '0);
    is_old = same_bytes(actual, pending_old, model_known[address]);
    is_new = same_bytes(actual, pending_new, new_known);

    // A word never written before matches its old value whatever it holds
    if (write && (word_bytes(word, wstrb) & ~model_known[address]) != '0 && is_new) is_old = 1'b0;
    place_trials[write][place]++;
    if (completed && !is_new) begin
      errors++;
      $error("%s of row %0d word %0d gave pready before a reset (%s) but the row holds %h, expected %h",
             write ? "write" : "read", address, word, place_name(place), actual, pending_new);
    end else if (!is_old && !is_new) begin
      errors++;
      $error("%s of row %0d word %0d cut by a reset (%s): row holds %h, old %h, new %h",
             write ? "write" : "read", address, word, place_name(place), actual, pending_old,
             pending_new);
    end
    if (is_new && !is_old) begin
      place_new[write][place]++;
      model_rows[address] = pending_new;
      model_known[address] = new_known;
    end
    pending = 1'b0;
    check_all_rows($sformatf("after a reset (%s)", place_name(place)));
  endtask

  function automatic logic [APB_STRB_W-1:0] random_strobes();
    return $urandom_range(0, 2) == 0 ? '1 : APB_STRB_W'($urandom_range(1, (1 << APB_STRB_W) - 1));
  endfunction

  // Give each strobed byte a value other than the one it holds, so old and new differ
  function automatic logic [APB_DATA_W-1:0] fresh_word(logic [ADDR_W-1:0] address, int word);
    logic [APB_DATA_W-1:0] value;
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      value[8*lane+:8] = 8'($urandom_range(1, 255));
      if (model_known[address][APB_STRB_W*word+lane]) begin
        value[8*lane+:8] ^= model_rows[address][APB_DATA_W*word+8*lane+:8];
      end
    end
    return value;
  endfunction

  // The last row of each bank is left unwritten until the reset sweep
  function automatic bit spare_row(logic [ADDR_W-1:0] address);
    return int'(address) % ROWS == ROWS - 1;
  endfunction

  function automatic logic [ADDR_W-1:0] filled_address();
    logic [ADDR_W-1:0] address;
    address = ADDR_W'($urandom);
    return spare_row(address) ? address - 1'b1 : address;
  endfunction

  // Fill both banks but the spare rows
  task automatic case_fill();
    $display("case: fill %0d rows of %0d bits with the owner reading at random", DEPTH, ROW_W);
    for (int address = 0; address < DEPTH; address++) begin
      if (spare_row(ADDR_W'(address))) continue;
      for (int word = 0; word < ROW_WORDS; word++) begin
        plain_access(1'b1, ADDR_W'(address), word, $urandom, '1, $urandom_range(0, 2),
                     $urandom_range(0, 2));
      end
    end
    check_all_rows("after the fill");
  endtask

  // Random reads and writes with owner reads that delay them
  task automatic case_traffic(input int count);
    $display("case: %0d random accesses delayed by owner reads", count);
    for (int n = 0; n < count; n++) begin
      logic [ADDR_W-1:0] address;
      int word;
      address = filled_address();
      word = $urandom_range(0, ROW_WORDS - 1);
      plain_access($urandom_range(0, 1), address, word, fresh_word(address, word),
                   random_strobes(), $urandom_range(0, 6), $urandom_range(0, 6));
    end
    check_all_rows("after random traffic");
  endtask

  // Reset placed in every cycle of an access, for every mix of owner delays. The first cycle
  // after each reset starts a read of the cut word or a write to it.
  task automatic case_reset_sweep(input bit write);
    int trials;
    trials = 0;
    $display("case: reset in every cycle of a %s, owner delays before the read and the write",
             write ? "write" : "read");
    foreach (read_holds[i]) begin
      foreach (write_holds[j]) begin
        for (int reset_offset = 0; reset_offset <= read_holds[i] + write_holds[j] + 6;
             reset_offset++) begin
          logic [ADDR_W-1:0] address;
          int word;
          logic [APB_DATA_W-1:0] wdata;
          logic [APB_STRB_W-1:0] wstrb;
          bit completed;
          logic [APB_DATA_W-1:0] rdata;
          int reset_length;
          address = filled_address();
          if (trials % 4 == 3) address = ADDR_W'(ROWS * $urandom_range(0, 1) + ROWS - 1);
          word = $urandom_range(0, ROW_WORDS - 1);
          wdata = fresh_word(address, word);
          wstrb = random_strobes();
          if ((word_bytes(word, wstrb) & ~model_known[address]) != '0) first_writes++;
          reset_length = 1 + (reset_offset + trials) % 3;
          pending = 1'b1;
          pending_address = address;
          pending_old = model_rows[address];
          pending_new = write ? merge_word(pending_old, word, wdata, wstrb) : pending_old;
          run_access(write, address, word, wdata, wstrb, read_holds[i], write_holds[j],
                     reset_offset, reset_length, completed, rdata);

          // Settle after the edge that ends the reset, before the next cycle's inputs are set
          @(posedge clk);
          #1;
          settle(write, address, word, wstrb, completed, reset_place);

          // Serve a transfer whose setup phase is in the first cycle after reset
          first_cycle_ops++;
          if (trials % 2 == 0) begin
            for (int other = 0; other < ROW_WORDS; other++) begin
              plain_access(1'b0, address, (word + other) % ROW_WORDS, '0, '0,
                           $urandom_range(0, 2), 0);
            end
          end else begin
            plain_access(1'b1, address, word, fresh_word(address, word), random_strobes(),
                         $urandom_range(0, 2), $urandom_range(0, 2));
            plain_access(1'b0, address, word, '0, '0);
          end
          check_all_rows("after the access in the first cycle after reset");
          trials++;
        end
      end
    end
    $display("  %0d accesses cut", trials);
  endtask

  // A request held through a reset is neither acknowledged nor written in the reset, and is
  // served from the first cycle after it
  task automatic case_request_in_reset(input int count);
    $display("case: %0d requests raised inside a reset and held through it", count);
    for (int n = 0; n < count; n++) begin
      logic [ADDR_W-1:0] address;
      int word;
      logic [APB_DATA_W-1:0] wdata;
      logic [APB_STRB_W-1:0] wstrb;
      int length;
      int start;
      int waited;
      address = ADDR_W'($urandom);
      word = $urandom_range(0, ROW_WORDS - 1);
      wdata = fresh_word(address, word);
      wstrb = random_strobes();
      length = $urandom_range(3, 6);
      start = $urandom_range(0, length - 2);
      pending = 1'b1;
      pending_address = address;
      pending_old = model_rows[address];
      pending_new = merge_word(pending_old, word, wdata, wstrb);
      @(negedge clk);
      rst_n = 1'b0;
      keep_request = 1'b1;
      for (int k = 0; k < length; k++) begin
        setup = k == start;
        setup_write = 1'b1;
        setup_address = address;
        setup_word = WORD_INDEX_W'(word);
        setup_wdata = wdata;
        setup_wstrb = wstrb;
        owner_read = $urandom_range(0, 1);
        owner_address = ADDR_W'($urandom);
        @(negedge clk);
      end
      setup = 1'b0;
      owner_read = 1'b0;
      rst_n = 1'b1;
      if (!same_bytes(ram_row(address), pending_old, model_known[address])) begin
        errors++;
        $error("row %0d changed in a reset: %h, expected %h", address, ram_row(address),
               pending_old);
      end
      if (access.req !== 1'b1) begin
        errors++;
        $error("request raised in a reset was not held");
      end
      waited = 0;
      while (pready !== 1'b1 && waited <= ACK_LIMIT + 2) begin
        @(negedge clk);
        waited++;
        if ($urandom_range(0, 2) == 0) owner_read = 1'b1;
        else owner_read = 1'b0;
        owner_address = ADDR_W'($urandom);
      end
      owner_read = 1'b0;
      keep_request = 1'b0;
      if (pready !== 1'b1) begin
        errors++;
        $error("request held through a reset not served after %0d cycles", waited);
      end else begin
        held_through_reset++;
        model_rows[address] = pending_new;
        model_known[address] |= word_bytes(word, wstrb);
      end
      pending = 1'b0;
      @(negedge clk);
      check_all_rows("after a request held through a reset");
    end
  endtask

  // Sequence
  initial begin
    int traffic_count;
    if (!$value$plusargs("accesses=%d", traffic_count)) traffic_count = 400;
    foreach (model_rows[address]) begin
      model_rows[address] = '0;
      model_known[address] = '0;
    end
    foreach (place_trials[write, place]) begin
      place_trials[write][place] = 0;
      place_new[write][place] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("RAM of %0d rows of %0d bits, %0d words a row", DEPTH, ROW_W, ROW_WORDS);

    case_fill();
    case_traffic(traffic_count);
    case_reset_sweep(1'b1);
    case_reset_sweep(1'b0);
    case_request_in_reset(20);
    case_traffic(traffic_count / 4);

    $display("writes %0d, reads %0d (%0d checked), owner reads checked %0d, cycles held by the owner %0d",
             writes_done, reads_done, reads_checked, owner_reads_checked, owner_held_ops);
    $display("accesses in the first cycle after a reset %0d, cut accesses to bytes never written %0d",
             first_cycle_ops, first_writes);
    $display("requests held through a reset %0d, slowest pready %0d cycles", held_through_reset,
             worst_ack);
    $display("writes cut, of them new, reads cut, by the step in the first cycle of reset:");
    for (int place = 0; place < PLACE_COUNT; place++) begin
      $display("  %5d %5d %5d  %s", place_trials[1][place], place_new[1][place],
               place_trials[0][place], place_name(place_e'(place)));
    end
    for (int place = PLACE_READ_HELD; place <= PLACE_PREADY; place++) begin
      if (place_trials[1][place] == 0) begin
        errors++;
        $error("no write was cut by a reset in its %s cycle", place_name(place_e'(place)));
      end
    end
    if (place_trials[0][PLACE_READ] == 0 || place_trials[0][PLACE_MERGE] == 0
        || place_trials[0][PLACE_ACK] == 0 || held_through_reset == 0 || owner_held_ops == 0
        || first_writes == 0) begin
      errors++;
      $error("a case did not exercise what it was built for");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
