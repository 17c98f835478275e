// Delta-eta table RAM and register-file access

module ery_olr_table
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active_bank,
    input logic matrix_read,
    input logic [DETA_RAM_ADDR_W-1:0] matrix_address,
    output logic [DETA_RAM_W-1:0] row_data,
    ery_table_if.olr table_access
);

  logic access_read;
  logic access_write;
  logic [DETA_RAM_W-1:0] merged_row;

  // The matrix owns the RAM in its cycles; requests take the others
  ery_ram_1p #(
      .DEPTH(DETA_RAM_WORDS),
      .WIDTH(DETA_RAM_W)
  ) u_ram (
      .clk(clk),
      .en(matrix_read || access_read || access_write),
      .we(access_write),
      .addr(matrix_read ? matrix_address : {table_access.bank, table_access.row}),
      .wdata(merged_row),
      .rdata(row_data)
  );

  ery_ram_rmw #(
      .ROW_W(DETA_RAM_W)
  ) u_access (
      .clk(clk),
      .rst_n(rst_n),
      .owner_read(matrix_read),
      .req(table_access.req),
      .write(table_access.write),
      .word(table_access.word),
      .wdata(table_access.wdata),
      .wstrb(table_access.wstrb),
      .ack(table_access.ack),
      .rdata(table_access.rdata),
      .ram_read(access_read),
      .ram_write(access_write),
      .ram_wdata(merged_row),
      .ram_rdata(row_data)
  );

  assign table_access.active_bank = active_bank;

endmodule
