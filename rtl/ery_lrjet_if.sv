// Large-radius jet list, once per crossing

interface ery_lrjet_if;
  import ery_pkg::*;

  // Entry 0 is the best; sb.valid marks the one cycle of the list
  sideband_t sb;
  lrjet_t [OUT_LRJETS-1:0] jets;
  // Neighbour sides absent for the crossing, bit SIDE_LOW and bit SIDE_HIGH
  logic [LRM_SIDES-1:0] absent;

  modport src(output sb, output jets, output absent);
  modport dst(input sb, input jets, input absent);
endinterface
