// Stream sideband checker

module ery_stream_chk
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input sideband_t sb
);

  localparam logic [GROUP_W-1:0] FIRST_GROUP = '0;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_GROUPS - 1);
  localparam int MIN_IDLE = XING_CYCLES - NUM_GROUPS;

  // Check the group order
  a_first_group :
  assert property (@(posedge clk) disable iff (!rst_n) sb.valid && !$past(
      sb.valid
  ) |-> sb.group == FIRST_GROUP)
  else $error("stream starts a crossing at group %0d", sb.group);

  // Start no attempt at an edge that samples the reset. The tail of a crossing is cleared there,
  // and with a reset of one cycle the disable has already ended when the next edge is checked.
  a_next_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && sb.valid && sb.group != LAST_GROUP |=> sb.valid && sb.group == $past(
      sb.group
  ) + 1'b1)
  else $error("stream group sequence broken");

  // Check the gap after the last group
  a_idle_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && sb.valid && sb.group == LAST_GROUP |=> !sb.valid [* MIN_IDLE])
  else $error("stream gap after group %0d is shorter than %0d cycles", LAST_GROUP, MIN_IDLE);

  // Check the crossing fields
  a_crossing_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && sb.valid && sb.group != LAST_GROUP
    |=> $stable(
      sb.bcid
  ) && $stable(
      sb.seq
  ) && $stable(
      sb.bad_links
  ))
  else $error("stream crossing fields change within a crossing");

  a_marker_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    sb.valid && sb.menu_switch |-> sb.group == FIRST_GROUP)
  else $error("stream menu marker on group %0d", sb.group);

endmodule
