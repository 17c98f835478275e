// One-port RAM shared by its owner and the register file

module ery_ram_shared #(
    parameter  int DEPTH  = 64,
    parameter  int ROW_W  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Owner reads, which take the RAM in their cycle
    input  logic              owner_read,
    input  logic [ADDR_W-1:0] owner_address,
    input  logic              active_bank,
    output logic [ ROW_W-1:0] row_data,

    // Register-file access
    ery_ram_access_if.owner access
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
      .addr(owner_read ? owner_address : {access.bank, access.row}),
      .wdata(merged_row),
      .rdata(row_data)
  );

  ery_ram_rmw #(
      .ROW_W(ROW_W)
  ) u_access (
      .clk(clk),
      .rst_n(rst_n),
      .owner_read(owner_read),
      .req(access.req),
      .write(access.write),
      .word(access.word),
      .wdata(access.wdata),
      .wstrb(access.wstrb),
      .ack(access.ack),
      .rdata(access.rdata),
      .ram_read(access_read),
      .ram_write(access_write),
      .ram_wdata(merged_row),
      .ram_rdata(row_data)
  );

  assign access.active_bank = active_bank;

endmodule
