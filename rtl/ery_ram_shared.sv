// One-port RAM shared by its owner and the register file

module ery_ram_shared
  import ery_pkg::*;
#(
    parameter  int DEPTH        = 64,
    parameter  int ROW_W        = 256,
    localparam int ADDR_W       = $clog2(DEPTH),
    localparam int ROW_WORDS    = ROW_W / APB_DATA_W,
    localparam int WORD_INDEX_W = $clog2(ROW_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Owner reads, which take the RAM in their cycle
    input  logic              owner_read,
    input  logic [ADDR_W-1:0] owner_address,
    output logic [ ROW_W-1:0] row_data,

    // Register-file request, held until ack
    input  logic                    req,
    input  logic                    write,
    input  logic [      ADDR_W-1:0] address,
    input  logic [WORD_INDEX_W-1:0] word,
    input  logic [  APB_DATA_W-1:0] wdata,
    input  logic [  APB_STRB_W-1:0] wstrb,
    output logic                    ack,
    output logic [  APB_DATA_W-1:0] rdata
);

  logic access_read;
  logic access_write;
  logic [ROW_W-1:0] merged_row;

  ery_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk(clk),
      .en(owner_read || access_read || access_write),
      .we(access_write),
      .addr(owner_read ? owner_address : address),
      .wdata(merged_row),
      .rdata(row_data)
  );

  ery_ram_rmw #(
      .ROW_W(ROW_W)
  ) u_access (
      .clk(clk),
      .rst_n(rst_n),
      .owner_read(owner_read),
      .req(req),
      .write(write),
      .word(word),
      .wdata(wdata),
      .wstrb(wstrb),
      .ack(ack),
      .rdata(rdata),
      .ram_read(access_read),
      .ram_write(access_write),
      .ram_wdata(merged_row),
      .ram_rdata(row_data)
  );

endmodule
