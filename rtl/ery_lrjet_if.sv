// Large-radius jet list, once per crossing

interface ery_lrjet_if;
  import ery_pkg::*;

  // Entry 0 is the best; sb.valid marks the one cycle of the list
  sideband_t sb;
  lrjet_t [OUT_LRJETS-1:0] jets;

  modport src(output sb, output jets);
  modport dst(input sb, input jets);
endinterface
