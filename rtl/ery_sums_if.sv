// Energy sums and out-of-time counts, once per crossing

interface ery_sums_if;
  import ery_pkg::*;

  sideband_t sb;
  sums_t sums;
  oot_counts_t oot;

  modport src(output sb, output sums, output oot);
  modport dst(input sb, input sums, input oot);
endinterface
