// APB4 port checker

module ery_apb_port_chk
  import ery_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  commit
);

  logic setup_seen;
  logic access;

  assign access = psel && penable;

  // Track a setup phase since the last reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_seen <= 1'b0;
    end else if (psel && !penable) begin
      setup_seen <= 1'b1;
    end
  end

  // Outputs in reset
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && prdata == '0)
  else $error("APB transfer answered in reset");

  // Access phase whose setup phase the port never saw
  a_orphan_refused :
  assert property (@(posedge clk) rst_n && access && !setup_seen && !pready |=> pready && pslverr
                                                                             && prdata == '0)
  else $error("access phase without a setup phase since reset not refused in the next cycle");

  a_orphan_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) access && !setup_seen |-> !commit)
  else $error("access phase without a setup phase since reset wrote a register");

endmodule

bind ery_apb_port ery_apb_port_chk u_apb_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .commit(request.commit)
);
