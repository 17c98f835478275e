// Cone window sums with flat ports

module ery_win_sum_cone
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shadow menu
    input menu_t shadow,

    // Calibrated towers
    input sideband_t                                     cal_sb,
    input cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] cal_rows,

    // Cone sums
    output sideband_t                             cone_sb,
    output logic      [POSITIONS-1:0][WSUM_W-1:0] cone_et,
    output logic      [POSITIONS-1:0]             cone_sat
);

  // Build the interfaces of the cone instance
  ery_menu_if menu ();
  ery_cal_if cal ();
  ery_win_if cone ();

  assign menu.shadow = shadow;
  assign cal.sb      = cal_sb;
  assign cal.rows    = cal_rows;

  // Tie off the residual, which only the jet windows read
  assign cal.residual = '0;

  ery_win_sum #(
      .CONE(1'b1)
  ) u_win_sum (
      .clk  (clk),
      .rst_n(rst_n),
      .menu (menu.unit),
      .cal  (cal.dst),
      .wsum (cone.src)
  );

  assign cone_sb  = cone.sb;
  assign cone_et  = cone.et;
  assign cone_sat = cone.sat;

endmodule
