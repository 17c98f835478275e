// Raw tower row-group stream

interface ery_raw_if;
  import ery_pkg::*;

  sideband_t sb;
  raw_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows;
  group_timing_t timing;

  modport src(output sb, output rows, output timing);
  modport dst(input sb, input rows, input timing);
endinterface
