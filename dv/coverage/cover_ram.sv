// Shared RAM access cover points

module ery_ram_rmw_cov
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic owner_read,
    input logic req,
    input logic write,
    input logic ack,
    input ram_access_e state
);

  logic running;
  logic acked_write;
  logic reset_start;

  // Mark the first cycle of each reset and the cycle after a write's acknowledge
  // Clear the flags in an initial block, not by reset, so that the first cycle of the run is
  // not taken for the start of a reset.
  initial begin
    running = 1'b0;
    acked_write = 1'b0;
  end

  always @(posedge clk) begin
    running <= rst_n;
    acked_write <= rst_n && ack && write;
  end

  assign reset_start = !rst_n && running;

  // A write cut by a reset that starts in each of its cycles
  // The access starts no RAM cycle in a reset, so the row read and the row write are the
  // cycles in which they were due.
  ram_reset_read_held :
  cover property (@(posedge clk)
      reset_start && req && write && state == RAM_ACCESS_IDLE && owner_read);
  ram_reset_on_read :
  cover property (@(posedge clk)
      reset_start && req && write && state == RAM_ACCESS_IDLE && !owner_read);
  ram_reset_after_read :
  cover property (@(posedge clk) reset_start && write && state == RAM_ACCESS_READ);
  ram_reset_write_held :
  cover property (@(posedge clk) reset_start && state == RAM_ACCESS_WRITE && owner_read);
  ram_reset_on_write :
  cover property (@(posedge clk) reset_start && state == RAM_ACCESS_WRITE && !owner_read);
  ram_reset_on_ack :
  cover property (@(posedge clk) reset_start && ack && write);
  ram_reset_on_pready :
  cover property (@(posedge clk) reset_start && acked_write);

endmodule

bind ery_ram_rmw ery_ram_rmw_cov u_ram_rmw_cov (
    .clk(clk),
    .rst_n(rst_n),
    .owner_read(owner_read),
    .req(req),
    .write(write),
    .ack(ack),
    .state(state)
);
