// Spy control and reads

interface ery_pre_spy_if;
  import ery_pkg::*;
  import ery_pre_pkg::*;

  // Capture control
  logic arm;
  logic [BCID_W-1:0] bcid;
  logic armed;
  logic done;

  // Read of one APB word of a spy word, answered with read_done
  logic read;
  logic [PRE_SPY_ADDR_W-1:0] read_word;
  logic [PRE_SPY_PART_W-1:0] read_part;
  logic read_done;
  logic [31:0] read_data;

  modport regs(
      output arm,
      output bcid,
      input armed,
      input done,
      output read,
      output read_word,
      output read_part,
      input read_done,
      input read_data
  );

  modport spy(
      input arm,
      input bcid,
      output armed,
      output done,
      input read,
      input read_word,
      input read_part,
      output read_done,
      output read_data
  );
endinterface
