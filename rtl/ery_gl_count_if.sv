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

  modport source(
      output sent,
      output passed,
      output accepted,
      output request,
      output menu_done
  );

  modport regs(
      input sent,
      input passed,
      input accepted,
      input request,
      input menu_done
  );
endinterface
