// Ring sums and anomaly summary, then missing ET and HT

interface ery_gl_sum_if;
  import ery_pkg::*;
  import ery_gl_pkg::*;

  // Ring sums and anomaly summary
  logic sums_valid;
  logic [GL_TAG_W-1:0] sums_tag;
  logic sums_first;
  logic sums_new_menu;
  logic [GL_ET_W-1:0] et;
  logic et_sat;
  logic [GL_HT_W-1:0] ht;
  logic ht_sat;
  logic signed [GL_EXY_W-1:0] ex;
  logic ex_sat;
  logic signed [GL_EXY_W-1:0] ey;
  logic ey_sat;
  logic [ANOMALY_SCORE_W-1:0] score;
  logic anomaly_flag;

  // Missing ET and missing HT
  logic miss_valid;
  logic [GL_TAG_W-1:0] miss_tag;
  logic miss_first;
  logic miss_new_menu;
  logic [GL_MET_W-1:0] met;
  logic [GL_ANGLE_W-1:0] met_phi;
  logic met_sat;
  logic [GL_MHT_W-1:0] mht;
  logic [GL_ANGLE_W-1:0] mht_phi;
  logic mht_sat;

  modport source(
      output sums_valid,
      output sums_tag,
      output sums_first,
      output sums_new_menu,
      output et,
      output et_sat,
      output ht,
      output ht_sat,
      output ex,
      output ex_sat,
      output ey,
      output ey_sat,
      output score,
      output anomaly_flag,
      output miss_valid,
      output miss_tag,
      output miss_first,
      output miss_new_menu,
      output met,
      output met_phi,
      output met_sat,
      output mht,
      output mht_phi,
      output mht_sat
  );

  modport sink(
      input sums_valid,
      input sums_tag,
      input sums_first,
      input sums_new_menu,
      input et,
      input et_sat,
      input ht,
      input ht_sat,
      input ex,
      input ex_sat,
      input ey,
      input ey_sat,
      input score,
      input anomaly_flag,
      input miss_valid,
      input miss_tag,
      input miss_first,
      input miss_new_menu,
      input met,
      input met_phi,
      input met_sat,
      input mht,
      input mht_phi,
      input mht_sat
  );
endinterface
