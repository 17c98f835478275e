// Register request of an APB4 port

interface ery_apb_req_if;
  import ery_pkg::*;

  // Request in the setup phase
  logic setup;
  logic accept;
  logic write;
  logic [APB_ADDR_W-1:0] addr;
  logic [APB_DATA_W-1:0] wdata;
  logic [APB_STRB_W-1:0] strb;

  // Accepted register write in its access phase
  logic commit;

  // Answer of the register file
  logic refused;
  logic byte_writes;
  logic [APB_DATA_W-1:0] rdata;

  // Held transfer, answered when done is high
  logic hold;
  logic done;
  logic [APB_DATA_W-1:0] done_rdata;

  modport port(
      output setup,
      output accept,
      output write,
      output addr,
      output wdata,
      output strb,
      output commit,
      input refused,
      input byte_writes,
      input rdata,
      input hold,
      input done,
      input done_rdata
  );

  modport regs(
      input setup,
      input accept,
      input write,
      input addr,
      input wdata,
      input strb,
      input commit,
      output refused,
      output byte_writes,
      output rdata,
      output hold,
      output done,
      output done_rdata
  );
endinterface
