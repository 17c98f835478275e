// Register-file access to the anomaly weight RAM

interface ery_weight_if;
  import ery_pkg::*;

  // One request at a time; req holds until ack
  logic req;
  logic write;
  logic bank;
  logic [GROUP_W-1:0] row;
  logic [ANOMALY_WORD_W-1:0] word;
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

  modport anomaly(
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
