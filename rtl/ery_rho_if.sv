// Per-row pileup density stream

interface ery_rho_if;
  import ery_pkg::*;

  // Row j is eta 4 x sb.group + j, with RHO_FRAC fraction bits below the tower LSB
  sideband_t sb;
  logic [ROWS_PER_GROUP-1:0][RHO_W-1:0] rho;

  modport src(output sb, output rho);
  modport dst(input sb, input rho);
endinterface
