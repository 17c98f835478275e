// Frame-side events for the registers

interface ery_gl_count_if;
  import ery_gl_pkg::*;

  // Beat 0 of a global frame
  logic sent;
  logic [GL_CONDS-1:0] passed;
  logic [GL_CONDS-1:0] accepted;
  logic request;

  // Last beat of the first frame of a new menu
  logic menu_done;
  logic [15:0] menu_id;

  modport source(
      output sent,
      output passed,
      output accepted,
      output request,
      output menu_done,
      output menu_id
  );

  modport regs(
      input sent,
      input passed,
      input accepted,
      input request,
      input menu_done,
      input menu_id
  );
endinterface
