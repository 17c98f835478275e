// Preprocessor spy

module ery_pre_spy
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ery_pre_beat_if.sink beats,
    ery_pre_spy_if.spy   spy
);

  localparam int FRAME_W = $clog2(PRE_SPY_XINGS);
  localparam int PART_W = APB_DATA_W;
  localparam logic [PRE_BEAT_W-1:0] LAST_BEAT = PRE_BEAT_W'(PRE_BEATS - 1);
  localparam logic [FRAME_W-1:0] LAST_FRAME = FRAME_W'(PRE_SPY_XINGS - 1);

  logic armed;
  logic capturing;
  logic done;
  logic captured;
  logic [FRAME_W-1:0] frame;
  logic start;
  logic write;
  logic last_write;
  logic [PRE_SPY_W-1:0] write_word;

  logic read_pending;
  logic [PRE_SPY_ADDR_W-1:0] read_word;
  logic [PRE_SPY_PART_W-1:0] read_part;
  logic read_now;
  logic read_zero;
  logic reading;
  logic answer_zero;

  logic ram_en;
  logic [PRE_SPY_ADDR_W-1:0] ram_addr;
  logic [PRE_SPY_W-1:0] ram_rdata;
  logic [PRE_SPY_PARTS*PART_W-1:0] ram_parts;

  // Start at beat 0 of the first frame with the chosen crossing ID once the arm is released
  assign start = armed && !capturing && beats.valid && beats.beat == '0 && beats.bcid == spy.bcid;
  assign write = beats.valid && !spy.arm && (start || capturing);
  assign last_write = write && beats.beat == LAST_BEAT && frame == LAST_FRAME;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed     <= 1'b0;
      capturing <= 1'b0;
      done      <= 1'b0;
      captured  <= 1'b0;
      frame     <= '0;
    end else if (spy.arm) begin
      armed     <= 1'b1;
      capturing <= 1'b0;
      done      <= 1'b0;
      frame     <= '0;
    end else begin
      if (start) begin
        capturing <= 1'b1;
      end
      if (write && beats.beat == LAST_BEAT) begin
        frame <= frame + 1'b1;
      end
      if (last_write) begin
        armed     <= 1'b0;
        capturing <= 1'b0;
        done      <= 1'b1;
        captured  <= 1'b1;
      end
    end
  end

  assign spy.armed = armed;
  assign spy.done = done;

  // Lay out the word: samples, beat error, in-order bit
  always_comb begin
    write_word = '0;
    write_word[ADC_W-1:0] = beats.samples;
    write_word[PRE_SPY_ERROR_BIT] = beats.error;
    write_word[PRE_SPY_IN_ORDER_BIT] = beats.in_order;
  end

  // Take a read and serve it in a cycle the capture leaves free
  // Before the first capture since reset the RAM holds no written word, so the read answers
  // zero without reading it.
  assign read_now = read_pending && !write && captured;
  assign read_zero = read_pending && !captured;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_word    <= '0;
      read_part    <= '0;
      reading      <= 1'b0;
      answer_zero  <= 1'b0;
    end else begin
      if (spy.read) begin
        read_pending <= 1'b1;
        read_word    <= spy.read_word;
        read_part    <= spy.read_part;
      end else if (read_now || read_zero) begin
        read_pending <= 1'b0;
      end
      reading     <= read_now;
      answer_zero <= read_zero;
    end
  end

  // Drive the RAM port from one side per cycle
  assign ram_en = write || read_now;
  assign ram_addr = write ? {frame, beats.beat} : read_word;

  ery_ram_1p #(
      .DEPTH(PRE_SPY_WORDS),
      .WIDTH(PRE_SPY_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (write),
      .addr (ram_addr),
      .wdata(write_word),
      .rdata(ram_rdata)
  );

  // Answer with the addressed part
  assign ram_parts = (PRE_SPY_PARTS * PART_W)'(ram_rdata);
  assign spy.read_done = reading || answer_zero;

  always_comb begin
    spy.read_data = '0;
    for (int part = 0; part < PRE_SPY_PARTS; part++) begin
      if (reading && read_part == PRE_SPY_PART_W'(part)) begin
        spy.read_data = ram_parts[PART_W*part+:PART_W];
      end
    end
  end

endmodule
