// Global shadow and active menu fan-out

interface ery_gl_menu_if;
  import ery_gl_pkg::*;

  gl_menu_t shadow;
  gl_menu_t active;

  // The active copy takes the shadow at the end of a cycle with load high
  logic load;

  modport regs(output shadow, output active, output load);
  modport unit(input shadow, input active, input load);
endinterface
