// Crossing context of a sent crossing, at its taking and after its last beat

interface ery_gl_xing_if;
  import ery_pkg::*;
  import ery_gl_pkg::*;

  // Taking, one cycle per sent crossing
  logic start;
  logic [GL_TAG_W-1:0] start_tag;
  logic [BCID_W-1:0] bcid;
  logic bcid_locked;
  logic first;
  logic new_menu;
  logic [GL_INPUTS-1:0] absent;

  // Cut inputs, once the last beat is in
  logic done;
  logic [GL_TAG_W-1:0] done_tag;
  logic [GL_INPUTS-1:0] cut;

  modport source(
      output start,
      output start_tag,
      output bcid,
      output bcid_locked,
      output first,
      output new_menu,
      output absent,
      output done,
      output done_tag,
      output cut
  );

  modport sink(
      input start,
      input start_tag,
      input bcid,
      input bcid_locked,
      input first,
      input new_menu,
      input absent,
      input done,
      input done_tag,
      input cut
  );
endinterface
