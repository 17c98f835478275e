// Anomaly score

module ery_anomaly
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ery_menu_if.unit menu,
    ery_cal_if.dst cal,
    ery_weight_if.anomaly weight_access,
    ery_score_if.src score
);

  // Not yet built
  assign weight_access.ack = 1'b0;
  assign weight_access.rdata = '0;
  assign weight_access.active_bank = 1'b0;
  assign score.sb = '0;
  assign score.result = '0;

endmodule
