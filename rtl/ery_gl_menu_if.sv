// Global shadow menu fan-out

interface ery_gl_menu_if;
  import ery_gl_pkg::*;

  gl_menu_t shadow;

  modport regs(output shadow);
  modport unit(input shadow);
endinterface
