// Lane results of one beat slot

interface ery_pre_result_if;
  import ery_pre_pkg::*;

  // Lane l drives element l of every array
  logic                valid   [PRE_LANES];
  logic [PRE_ET_W-1:0] et      [PRE_LANES];
  logic                timing  [PRE_LANES];
  logic                bad     [PRE_LANES];
  logic                sat     [PRE_LANES];

  modport lane(output valid, output et, output timing, output bad, output sat);
  modport frame(input valid, input et, input timing, input bad, input sat);
endinterface
