// Anomaly score of a crossing, ANOMALY_DEPTH cycles after its last calibrated group

interface ery_score_if;
  import ery_pkg::*;

  // Valid for one cycle per crossing; sb.seq tags the crossing
  sideband_t sb;
  anomaly_t  result;

  modport src(output sb, output result);
  modport dst(input sb, input result);
endinterface
