// APB4 configuration master

module tb_apb_master
  import ery_pkg::*;
#(
    parameter int MAX_WAIT = 64
) (
    input  logic                    clk,
    input  longint                  cycle,
    output logic                    psel,
    output logic                    penable,
    output logic                    pwrite,
    output logic   [APB_ADDR_W-1:0] paddr,
    output logic   [APB_DATA_W-1:0] pwdata,
    output logic   [APB_STRB_W-1:0] pstrb,
    output logic   [           2:0] pprot,
    input  logic   [APB_DATA_W-1:0] prdata,
    input  logic                    pready,
    input  logic                    pslverr
);

  typedef struct {
    bit                    write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_STRB_W-1:0] strb;
    bit                    error;
    longint                earliest;
    int                    probe_cycles;
    bit                    exact;
    bit                    either;
    logic [APB_DATA_W-1:0] other;
    int                    cut_cycles;
    int                    held_waits;
  } transfer_t;

  transfer_t queue           [$];
  bit        active = 0;
  longint    writes = 0;
  longint    reads = 0;
  longint    refused = 0;
  longint    probes = 0;
  longint    cut_writes = 0;
  longint    cut_completed = 0;
  longint    held = 0;
  longint    either_reads = 0;
  longint    either_other = 0;
  longint    wait_states = 0;
  int        errors = 0;
  bit        trace = 0;

  initial begin
    trace = $test$plusargs("apb_trace");
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Queue transfers that start no earlier than cycle earliest
  task automatic post_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                            input logic [APB_STRB_W-1:0] strb, input bit error,
                            input longint earliest);
    queue.push_back('{write: 1, addr: addr, data: data, mask: '0, strb: strb, error: error,
                    earliest: earliest, probe_cycles: 0, exact: 0, either: 0, other: '0,
                    cut_cycles: 0, held_waits: 0});
  endtask

  task automatic post_read(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input logic [APB_DATA_W-1:0] mask, input bit error,
                           input longint earliest);
    queue.push_back('{write: 0, addr: addr, data: data, mask: mask, strb: '0, error: error,
                    earliest: earliest, probe_cycles: 0, exact: 0, either: 0, other: '0,
                    cut_cycles: 0, held_waits: 0});
  endtask

  // Queue a read of a table word that a reset left undecided, which must return data or other
  task automatic post_read_either(input logic [APB_ADDR_W-1:0] addr,
                                  input logic [APB_DATA_W-1:0] data,
                                  input logic [APB_DATA_W-1:0] other,
                                  input logic [APB_DATA_W-1:0] mask, input bit error,
                                  input longint earliest);
    queue.push_back('{write: 0, addr: addr, data: data, mask: mask, strb: '0, error: error,
                    earliest: earliest, probe_cycles: 0, exact: 0, either: 1, other: other,
                    cut_cycles: 0, held_waits: 0});
  endtask

  // Queue a table write whose setup phase is exactly at cycle at and whose access phase is held
  // for at most cycles cycles, into a reset that starts while it waits
  task automatic post_cut_write(input logic [APB_ADDR_W-1:0] addr,
                                input logic [APB_DATA_W-1:0] data,
                                input logic [APB_STRB_W-1:0] strb, input bit error,
                                input longint at, input int cycles);
    queue.push_back('{write: 1, addr: addr, data: data, mask: '0, strb: strb, error: error,
                    earliest: at, probe_cycles: 0, exact: 1, either: 0, other: '0,
                    cut_cycles: cycles, held_waits: 0});
  endtask

  // Queue a transfer whose setup phase is exactly at cycle at and whose access phase is held
  // through a reset, to be answered after exactly waits wait states
  task automatic post_held(input bit write, input logic [APB_ADDR_W-1:0] addr,
                           input logic [APB_DATA_W-1:0] data, input logic [APB_STRB_W-1:0] strb,
                           input bit error, input longint at, input int waits);
    queue.push_back('{write: write, addr: addr, data: data, mask: '1, strb: strb, error: error,
                    earliest: at, probe_cycles: 0, exact: 1, either: 0, other: '0, cut_cycles: 0,
                    held_waits: waits});
  endtask

  // Require the last queued transfer to have its setup phase exactly at its earliest cycle
  function automatic void pin_last();
    if (queue.size() != 0) queue[queue.size()-1].exact = 1;
  endfunction

  // Queue a read whose setup phase is exactly at cycle at and whose access phase lasts cycles
  // cycles without completing; the bus is then released
  task automatic post_probe(input logic [APB_ADDR_W-1:0] addr, input longint at, input int cycles);
    queue.push_back('{write: 0, addr: addr, data: '0, mask: '0, strb: '0, error: 0,
                    earliest: at, probe_cycles: cycles, exact: 1, either: 0, other: '0,
                    cut_cycles: 0, held_waits: 0});
  endtask

  function automatic bit idle();
    return queue.size() == 0 && !active;
  endfunction

  // One transfer, called at a rising edge: setup in the next cycle, then access until pready.
  // It returns at the edge that completes it and leaves the bus to the caller, so that every
  // signal gets one assignment per edge.
  task automatic transfer(input transfer_t item);
    int waits;
    if (item.exact && item.earliest != cycle + 1) begin
      $error("apb: %s %04h for cycle %0d starts at cycle %0d", item.write ? "write" : "read",
             item.addr, item.earliest, cycle + 1);
      errors++;
    end
    active = 1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= item.write;
    paddr <= item.addr;
    pwdata <= item.write ? item.data : '0;
    pstrb <= item.strb;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
      if (pready !== 1'b0) begin
        $error("apb: pready is %b at %04h", pready, item.addr);
        errors++;
      end
      waits++;
      if (waits > (item.held_waits != 0 ? item.held_waits : MAX_WAIT)) begin
        $error("apb: no pready within %0d wait states at %04h", waits - 1, item.addr);
        errors++;
        break;
      end
    end
    wait_states += longint'(waits);

    // Check the answer to a transfer held through a reset
    if (item.held_waits != 0) begin
      held++;
      if (waits != item.held_waits) begin
        $error("apb: %s %04h held through a reset answered after %0d wait states, expected %0d (cycle %0d)",
               item.write ? "write" : "read", item.addr, waits, item.held_waits, cycle);
        errors++;
      end
      $display("apb: cycle %0d %s %04h held through a reset answered after %0d wait states, pslverr %b",
               cycle, item.write ? "write" : "read", item.addr, waits, pslverr);
    end

    // Check the response
    if (pslverr !== item.error) begin
      $error("apb: %s %04h data %08h strb %h: pslverr %b, expected %0d (cycle %0d)",
             item.write ? "write" : "read", item.addr, item.data, item.strb, pslverr, item.error,
             cycle);
      errors++;
    end
    if (pslverr === 1'b1) refused++;
    if (trace) begin
      $display("apb: cycle %0d %s %04h data %08h strb %h: pslverr %b, prdata %08h, %0d wait states",
               cycle, item.write ? "write" : "read", item.addr, item.data, item.strb, pslverr,
               prdata, waits);
    end
    if (item.write) begin
      writes++;
    end else begin
      reads++;
      if (item.either) begin
        either_reads++;
        if ((prdata & item.mask) === (item.other & item.mask)) begin
          either_other++;
          $display("apb: cycle %0d read %04h returned %08h, the value of the write cut by the reset",
                   cycle, item.addr, prdata);
        end else if ((prdata & item.mask) === (item.data & item.mask)) begin
          $display("apb: cycle %0d read %04h returned %08h, the value before the write cut by the reset",
                   cycle, item.addr, prdata);
        end else begin
          $error("apb: read %04h returned %08h, expected %08h or %08h under mask %08h (cycle %0d)",
                 item.addr, prdata, item.data, item.other, item.mask, cycle);
          errors++;
        end
      end else if ((prdata & item.mask) !== (item.data & item.mask)) begin
        $error("apb: read %04h returned %08h, expected %08h under mask %08h (cycle %0d)",
               item.addr, prdata, item.data, item.mask, cycle);
        errors++;
      end
    end
    active = 0;
  endtask

  // Drive a transfer that the slave must not complete, then drop psel without a response. This
  // breaks the APB sequence on purpose, so it is only used while the slave is in reset.
  task automatic probe(input transfer_t item);
    if (item.earliest != cycle + 1) begin
      $error("apb: probe for cycle %0d starts at cycle %0d", item.earliest, cycle + 1);
      errors++;
    end
    active = 1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= item.addr;
    pwdata <= '0;
    pstrb <= '0;
    @(posedge clk);
    penable <= 1'b1;
    for (int waits = 0; waits < item.probe_cycles; waits++) begin
      @(posedge clk);
      if (pready !== 1'b0) begin
        $error("apb: read %04h in reset has pready %b at cycle %0d", item.addr, pready, cycle);
        errors++;
      end
    end
    if (trace) begin
      $display("apb: cycle %0d probe %04h held %0d cycles without pready", cycle, item.addr,
               item.probe_cycles);
    end
    probes++;
    active = 0;
  endtask

  // Drive a table write and hold its access phase for at most cut_cycles cycles, across the start
  // of a reset. It may complete while the slave still runs. Otherwise psel is dropped without a
  // response, which is only done while the slave is in reset.
  task automatic cut_write(input transfer_t item);
    int waits;
    bit completed;
    if (item.earliest != cycle + 1) begin
      $error("apb: write %04h cut by reset for cycle %0d starts at cycle %0d", item.addr,
             item.earliest, cycle + 1);
      errors++;
    end
    active = 1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= item.addr;
    pwdata <= item.data;
    pstrb <= item.strb;
    @(posedge clk);
    penable <= 1'b1;
    completed = 0;
    for (waits = 0; waits < item.cut_cycles; waits++) begin
      @(posedge clk);
      if (pready === 1'b1) begin
        completed = 1;
        break;
      end
      if (pready !== 1'b0) begin
        $error("apb: pready is %b at %04h", pready, item.addr);
        errors++;
      end
    end

    // Check a response that came before the reset
    if (completed) begin
      cut_completed++;
      if (pslverr !== item.error) begin
        $error("apb: write %04h data %08h strb %h before the reset: pslverr %b, expected %0d (cycle %0d)",
               item.addr, item.data, item.strb, pslverr, item.error, cycle);
        errors++;
      end
      $display("apb: cycle %0d write %04h data %08h strb %h completed after %0d wait states, before the reset",
               cycle, item.addr, item.data, item.strb, waits);
    end else begin
      $display("apb: cycle %0d write %04h data %08h strb %h held %0d cycles without pready into the reset",
               cycle, item.addr, item.data, item.strb, item.cut_cycles);
    end
    cut_writes++;
    writes++;
    active = 0;
  endtask

  // Blocking transfers for direct use
  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input logic [APB_STRB_W-1:0] strb, input bit error);
    post_write(addr, data, strb, error, 0);
    do @(posedge clk); while (!idle());
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                      input logic [APB_DATA_W-1:0] mask, input bit error);
    post_read(addr, data, mask, error, 0);
    do @(posedge clk); while (!idle());
  endtask

  // Serve the queue in order, back to back when transfers are waiting
  initial begin
    @(posedge clk);
    forever begin
      if (queue.size() != 0 && queue[0].earliest <= cycle + 1) begin
        if (queue[0].probe_cycles != 0) probe(queue.pop_front());
        else if (queue[0].cut_cycles != 0) cut_write(queue.pop_front());
        else transfer(queue.pop_front());
      end else begin
        psel <= 1'b0;
        penable <= 1'b0;
        pwrite <= 1'b0;
        pwdata <= '0;
        pstrb <= '0;
        @(posedge clk);
      end
    end
  end

endmodule
