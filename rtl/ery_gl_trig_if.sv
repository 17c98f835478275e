// Trigger word of a sent crossing

interface ery_gl_trig_if;
  import ery_gl_pkg::*;

  logic valid;
  logic [GL_TAG_W-1:0] tag;
  logic [GL_CONDS-1:0] passed;
  logic [GL_CONDS-1:0] accepted;

  modport source(output valid, output tag, output passed, output accepted);
  modport sink(input valid, input tag, input passed, input accepted);
endinterface
