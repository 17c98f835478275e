// Out-of-time counts of each row group, OOT_COUNT_DEPTH cycles after its calibrated beat

interface ery_oot_if;
  import ery_pkg::*;

  sideband_t sb;
  oot_group_t counts;

  modport src(output sb, output counts);
  modport dst(input sb, input counts);
endinterface
