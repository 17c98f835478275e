// Calibrated tower row-group stream

interface ery_cal_if;
  import ery_pkg::*;

  sideband_t sb;
  cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] rows;
  cal_residual_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] residual;

  modport src(output sb, output rows, output residual);
  modport dst(input sb, input rows, input residual);
endinterface
