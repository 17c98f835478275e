// APB4 slave port

module ery_apb_port
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    // verilator lint_off UNUSEDSIGNAL
    // Bits 1:0 of the byte address are ignored
    input  logic [APB_ADDR_W-1:0] paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Register file
    ery_apb_req_if.port request
);

  localparam int WORD_LSB = 2;
  localparam logic [APB_STRB_W-1:0] FULL_STRB = '1;

  logic setup;
  logic access;
  logic refused;
  logic commit;
  logic setup_seen;
  logic orphan;

  assign setup = psel && !penable;
  assign access = psel && penable;

  // Refuse an access phase with no setup phase since reset
  // A host that is not reset with the block may still wait in a transfer that the reset cut, so
  // the port ends that transfer with an error instead of leaving the host waiting.
  assign orphan = access && !setup_seen && !pready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_seen <= 1'b0;
    end else if (setup) begin
      setup_seen <= 1'b1;
    end
  end

  // Refuse a write with byte strobes outside the windows that take them
  assign refused = request.refused || (pwrite && !request.byte_writes && pstrb != FULL_STRB);

  // Pass the setup phase on
  assign request.setup = setup;
  assign request.accept = setup && !refused;
  assign request.write = pwrite;
  assign request.addr = {paddr[APB_ADDR_W-1:WORD_LSB], {WORD_LSB{1'b0}}};
  assign request.wdata = pwdata;
  assign request.strb = pstrb;

  // Answer a register in the cycle after its setup phase, a held transfer after done and an
  // access phase without its setup phase in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
      commit  <= 1'b0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
      commit  <= 1'b0;

      if (setup) begin
        if (refused) begin
          pready  <= 1'b1;
          pslverr <= 1'b1;
        end else if (!request.hold) begin
          pready <= 1'b1;
          prdata <= pwrite ? '0 : request.rdata;
          commit <= pwrite;
        end
      end

      if (request.done) begin
        pready <= 1'b1;
        prdata <= request.done_rdata;
      end

      if (orphan) begin
        pready  <= 1'b1;
        pslverr <= 1'b1;
      end
    end
  end

  // Write in the access phase
  assign request.commit = commit && access && pwrite;

endmodule
