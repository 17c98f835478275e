// Used input beats of a sent crossing, one beat index per cycle

interface ery_gl_beat_if;
  import ery_gl_pkg::*;

  logic valid;
  logic [GL_BEAT_IDX_W-1:0] beat;
  logic [GL_TAG_W-1:0] tag;
  logic first;
  logic new_menu;
  logic [GL_INPUTS-1:0][GL_BEAT_W-1:0] data;

  modport source(output valid, output beat, output tag, output first, output new_menu, output data);
  modport sink(input valid, input beat, input tag, input first, input new_menu, input data);
endinterface
