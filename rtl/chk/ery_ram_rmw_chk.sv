// Register-file RAM access checker

module ery_ram_rmw_chk
  import ery_pkg::*;
#(
    parameter int WORD_INDEX_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic owner_read,
    input logic req,
    input logic write,
    input logic [WORD_INDEX_W-1:0] word,
    input logic [APB_DATA_W-1:0] wdata,
    input logic [APB_STRB_W-1:0] wstrb,
    input logic ack,
    input logic ram_read,
    input logic ram_write
);

  // Wait states a delta-eta table or weight RAM transfer may take
  localparam int ACCESS_WAIT_MAX = 24;

  int unsigned wait_cycles;
  logic held_in_reset;

  // Count the cycles a request has waited
  always_ff @(posedge clk) begin
    if (!rst_n || !req || ack) begin
      wait_cycles <= 0;
    end else begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  // Mark the cycles of a reset after its first
  // Clear the flag in an initial block, not by reset, so that a two-state run also skips the
  // first cycle. It is set in a plain always block, because always_ff allows no other writer.
  initial begin
    held_in_reset = 1'b0;
  end

  always @(posedge clk) begin
    held_in_reset <= !rst_n;
  end

  // Nothing is acknowledged or written from the second cycle of a reset on
  a_idle_in_reset :
  assert property (@(posedge clk) held_in_reset && !rst_n |-> !ack && !ram_write);

  // No RAM cycle starts in a reset
  a_no_ram_cycle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ram_read && !ram_write)
  else $error("RAM %s in reset", ram_write ? "write" : "read");

  // The owner has the RAM in its read cycles
  a_no_write_on_owner_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(owner_read && ram_write));

  a_no_read_on_owner_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(owner_read && ram_read));

  a_one_ram_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write));

  a_write_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> req && write);

  // Acknowledge each request in time, for one cycle
  a_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= ACCESS_WAIT_MAX)
  else $error("RAM access waited %0d cycles, limit %0d", wait_cycles, ACCESS_WAIT_MAX);

  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> req);

  a_ack_single :
  assert property (@(posedge clk) disable iff (!rst_n) ack |=> !ack);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) req && !ack |=> req && $stable(
      {write, word, wdata, wstrb}
  ));

endmodule

bind ery_ram_rmw ery_ram_rmw_chk #(
    .WORD_INDEX_W(WORD_INDEX_W)
) u_ram_rmw_chk (
    .clk(clk),
    .rst_n(rst_n),
    .owner_read(owner_read),
    .req(req),
    .write(write),
    .word(word),
    .wdata(wdata),
    .wstrb(wstrb),
    .ack(ack),
    .ram_read(ram_read),
    .ram_write(ram_write)
);
