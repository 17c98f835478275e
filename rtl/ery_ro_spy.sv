// Tower spy

module ery_ro_spy
  import ery_pkg::*;
  import ery_regs_pkg::*;
#(
    localparam int SPY_INDEX_W = $clog2(SPY_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Raw rows after link zeroing
    ery_raw_if.dst raw,

    // Capture control
    input  logic [BCID_W-1:0] spy_bcid,
    input  logic              spy_arm,
    output logic              spy_armed,
    output logic              spy_done,

    // Register read
    input  logic                   rd_req,
    input  logic [SPY_INDEX_W-1:0] rd_index,
    output logic                   rd_valid,
    output logic [ APB_DATA_W-1:0] rd_data
);

  localparam int GROUP_W_BITS = ROWS_PER_GROUP * NUM_COLS * RAW_W;
  localparam int GROUP_WORDS = GROUP_W_BITS / APB_DATA_W;
  localparam int SUB_W = $clog2(GROUP_WORDS);
  localparam int AGE_W = $clog2(LINK_RX_READ_DEPTH + 1);
  localparam int COLUMN_W = $clog2(SPY_TIMING_WORDS);

  // Reciprocal of GROUP_WORDS, exact for every word index
  localparam int RECIP_SHIFT = 15;
  localparam int RECIP = (2 ** RECIP_SHIFT + GROUP_WORDS - 1) / GROUP_WORDS;
  localparam int PRODUCT_W = SPY_INDEX_W + RECIP_SHIFT;

  logic [AGE_W-1:0] arm_age;
  logic capturing;
  logic start;
  logic write;

  logic [SPY_INDEX_W-1:0] index_q;
  logic [GROUP_W-1:0] group_next;
  logic [GROUP_W-1:0] group_q;
  logic [SPY_INDEX_W-1:0] group_base;
  logic [SUB_W-1:0] sub_q;
  logic read_valid;
  logic read_issued;
  logic [GROUP_W_BITS-1:0] ram_rdata;

  // Timing bits of the captured crossing
  group_timing_t [NUM_GROUPS-1:0] timing_q;
  logic [COLUMN_W-1:0] column;
  logic [APB_DATA_W-1:0] column_bits;
  logic timing_read;
  logic [APB_DATA_W-1:0] timing_word;

  // Wait out crossings whose read started before the arm
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_age <= '0;
    end else if (spy_arm) begin
      arm_age <= '0;
    end else if (arm_age != AGE_W'(LINK_RX_READ_DEPTH)) begin
      arm_age <= arm_age + 1'b1;
    end
  end

  // Capture the next crossing with the chosen ID
  assign start = spy_armed && !capturing && arm_age == AGE_W'(LINK_RX_READ_DEPTH) && raw.sb.valid
              && raw.sb.group == '0 && raw.sb.bcid == spy_bcid;
  assign write = raw.sb.valid && (start || capturing);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spy_armed <= 1'b0;
      spy_done  <= 1'b0;
      capturing <= 1'b0;
    end else if (spy_arm) begin
      spy_armed <= 1'b1;
      spy_done  <= 1'b0;
      capturing <= 1'b0;
    end else if (write && raw.sb.group == GROUP_W'(NUM_GROUPS - 1)) begin
      spy_armed <= 1'b0;
      spy_done  <= 1'b1;
      capturing <= 1'b0;
    end else if (start) begin
      capturing <= 1'b1;
    end
  end

  ery_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(GROUP_W_BITS)
  ) u_ram (
      .clk(clk),
      .we(write),
      .waddr(raw.sb.group),
      .wdata(raw.rows),
      .re(read_issued),
      .raddr(group_q),
      .rdata(ram_rdata)
  );

  // Keep the timing bits in flops, because a column word gathers bits of every group
  always_ff @(posedge clk) begin
    if (write) begin
      timing_q[raw.sb.group] <= raw.timing;
    end
  end

  // Split the word index into row group and word
  assign group_next = GROUP_W'((PRODUCT_W'(rd_index) * PRODUCT_W'(RECIP)) >> RECIP_SHIFT);
  assign group_base = SPY_INDEX_W'(group_q) * SPY_INDEX_W'(GROUP_WORDS);

  // Gather the timing bits of one column, eta row r in bit r
  assign column = COLUMN_W'(index_q - SPY_INDEX_W'(SPY_TOWER_WORDS));

  always_comb begin
    column_bits = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int row = 0; row < ROWS_PER_GROUP; row++) begin
        for (int col = 0; col < NUM_COLS; col++) begin
          if (column == COLUMN_W'(col)) begin
            column_bits[ROWS_PER_GROUP*group+row] = timing_q[group][row][col];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q     <= '0;
      group_q     <= '0;
      read_issued <= 1'b0;
      sub_q       <= '0;
      read_valid  <= 1'b0;
      timing_read <= 1'b0;
      timing_word <= '0;
    end else begin
      read_issued <= rd_req;
      read_valid  <= read_issued;
      if (rd_req) begin
        index_q <= rd_index;
        group_q <= group_next;
      end
      if (read_issued) begin
        sub_q       <= SUB_W'(index_q - group_base);
        timing_read <= index_q >= SPY_INDEX_W'(SPY_TOWER_WORDS);
        timing_word <= column_bits;
      end
    end
  end

  // Select the word of the group or the timing word
  assign rd_valid = read_valid;
  always_comb begin
    rd_data = '0;
    for (int word = 0; word < GROUP_WORDS; word++) begin
      if (sub_q == SUB_W'(word)) begin
        rd_data = ram_rdata[APB_DATA_W*word+:APB_DATA_W];
      end
    end
    if (timing_read) begin
      rd_data = timing_word;
    end
  end

endmodule
