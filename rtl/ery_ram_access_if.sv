// Register-file access to a shared RAM

interface ery_ram_access_if #(
    parameter int ROW_INDEX_W  = 1,
    parameter int WORD_INDEX_W = 1
);
  import ery_pkg::*;

  // One request at a time; req holds until ack
  logic req;
  logic write;
  logic bank;
  logic [ROW_INDEX_W-1:0] row;
  logic [WORD_INDEX_W-1:0] word;
  logic [APB_DATA_W-1:0] wdata;
  logic [APB_STRB_W-1:0] wstrb;
  logic ack;
  logic [APB_DATA_W-1:0] rdata;
  logic active_bank;

  modport regs(
      output req,
      output write,
      output bank,
      output row,
      output word,
      output wdata,
      output wstrb,
      input ack,
      input rdata,
      input active_bank
  );

  modport owner(
      input req,
      input write,
      input bank,
      input row,
      input word,
      input wdata,
      input wstrb,
      output ack,
      output rdata,
      output active_bank
  );
endinterface
