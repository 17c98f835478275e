// Local large-radius entries, once per crossing

interface ery_lrpiece_if;
  import ery_pkg::*;

  // Entry j is jet j of the objects' list; sb.valid marks the one cycle of the entries
  sideband_t sb;
  lrpiece_t [OUT_JETS-1:0] pieces;

  modport src(output sb, output pieces);
  modport dst(input sb, input pieces);
endinterface
