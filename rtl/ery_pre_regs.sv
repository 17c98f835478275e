// Preprocessor registers

module ery_pre_regs
  import ery_pkg::*;
  import ery_pre_pkg::*;
  import ery_pre_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes carry no meaning for this slave
    input  logic [           2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    ery_pre_ctrl_if.regs    ctrl,
    ery_pre_set_if.regs     settings,
    ery_pre_count_if.regs   counts,
    ery_pre_spy_if.regs     spy
);

endmodule
