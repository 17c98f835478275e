// Spy RAM port proof

module fv_pre_spy
  import ery_pkg::*;
  import ery_pre_pkg::*;
(
    input logic                      clk,
    input logic                      frame_go,
    input logic                      arm,
    input logic [        BCID_W-1:0] arm_bcid,
    input logic [        BCID_W-1:0] frame_bcid,
    input logic                      read_go,
    input logic [PRE_SPY_ADDR_W-1:0] read_word,
    input logic [PRE_SPY_PART_W-1:0] read_part
);

  // Cycles from a read request to its answer: eight beats in the way, then the RAM read
  localparam int READ_BOUND = PRE_BEATS + 2;
  localparam int AGE_W = $clog2(READ_BOUND + 2);
  localparam int GAP = 2;

  logic rst_n = 1'b0;
  logic [PRE_BEAT_W:0] beat_q;
  logic [1:0] gap_q;
  logic sending;
  logic [BCID_W-1:0] bcid_q;
  logic read;
  logic open;
  logic [AGE_W-1:0] age;

  ery_pre_beat_if beats ();
  ery_pre_spy_if spy ();

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Send frames of eight beats with at least two free cycles between them
  assign sending = beat_q != '0 || (frame_go && gap_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
      gap_q  <= '0;
      bcid_q <= '0;
    end else if (sending) begin
      beat_q <= beat_q == PRE_BEATS - 1 ? '0 : beat_q + 1'b1;
      gap_q  <= beat_q == PRE_BEATS - 1 ? 2'(GAP) : '0;
      if (beat_q == '0) begin
        bcid_q <= frame_bcid;
      end
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  assign beats.valid = rst_n && sending;
  assign beats.beat = PRE_BEAT_W'(beat_q);
  assign beats.samples = '0;
  assign beats.error = 1'b0;
  assign beats.in_order = 1'b1;
  assign beats.first = 1'b0;
  assign beats.send = 1'b1;
  assign beats.bcid = beat_q == '0 ? frame_bcid : bcid_q;
  assign beats.decision_bcid = '0;

  // Arm at will, and read one word at a time as the register file does
  assign read = rst_n && read_go && !open;
  assign spy.arm = rst_n && arm;
  assign spy.bcid = arm_bcid;
  assign spy.read = read;
  assign spy.read_word = read_word;
  assign spy.read_part = read_part;

  ery_pre_spy u_spy (
      .clk  (clk),
      .rst_n(rst_n),
      .beats(beats),
      .spy  (spy)
  );

  // Keep the age of the open read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      age  <= '0;
    end else if (read) begin
      open <= 1'b1;
      age  <= '0;
    end else if (spy.read_done) begin
      open <= 1'b0;
    end else if (open && age != '1) begin
      age <= age + 1'b1;
    end
  end

  // One side of the RAM port per cycle, and every read answered once within its bound
  always_comb begin
    if (rst_n) begin
      assert (!(u_spy.write && u_spy.read_now));
      assert (u_spy.ram_en == (u_spy.write || u_spy.read_now));
      assert (!(open && age >= AGE_W'(READ_BOUND)));
      assert (!spy.read_done || open);
      assert (open == (u_spy.read_pending || u_spy.reading || u_spy.answer_zero));
    end
  end

  // Tie the wait to the beats that caused it, which makes the bound inductive
  // A read still waiting after a cycles has seen a writes of one frame, so the frame is at least
  // at beat a, or has just ended and leaves the RAM free in this cycle.
  always_comb begin
    if (rst_n) begin
      if (u_spy.read_pending && age != '0) begin
        assert (age <= AGE_W'(beat_q) || (beat_q == '0 && gap_q == 2'(GAP) && age <= AGE_W'(PRE_BEATS)));
      end
      if (u_spy.reading || u_spy.answer_zero) begin
        assert (age <= AGE_W'(READ_BOUND - 1));
      end
      assert (gap_q <= 2'(GAP));
      assert (gap_q == '0 || beat_q == '0);
    end
  end

  // Reach a read that waited behind a whole frame, and an arm during a capture
  always_comb begin
    if (rst_n) begin
      cover (spy.read_done && age == AGE_W'(READ_BOUND - 1));
      cover (spy.arm && u_spy.capturing);
    end
  end

endmodule
