// Pileup and jet seed finder with plain ports

module ery_pileup_seed_ports
  import ery_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic       [    INSTANCE_W-1:0]               instance_id,
    input  menu_t                                         shadow,
    input  sideband_t                                     cal_sb,
    input  cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] cal_rows,
    input  cal_residual_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] cal_residual,
    input  sideband_t                                     wsum_sb,
    input  logic       [     POSITIONS-1:0][  WSUM_W-1:0] wsum_et,
    input  logic       [     POSITIONS-1:0]               wsum_sat,
    input  sideband_t                                     hood_sb,
    input  cal_tower_t [     HOOD_ROWS-1:0][NUM_COLS-1:0] hood_rows,
    output sideband_t                                     jet_sb,
    output logic       [     POSITIONS-1:0]               jet_sat,
    output sideband_t                                     rho_sb,
    output logic       [ROWS_PER_GROUP-1:0][   RHO_W-1:0] rho_rho,
    output sideband_t                                     cand_sb,
    output logic       [     POSITIONS-1:0][   KEY_W-1:0] cand_key,
    output logic       [     POSITIONS-1:0][   JET_W-1:0] cand_item
);

  ery_menu_if menu ();
  ery_cal_if cal ();
  ery_win_if wsum ();
  ery_win_if jet_et ();
  ery_rho_if rho ();
  ery_hood_if hood ();
  ery_cand_if cand ();

  assign menu.shadow = shadow;
  assign cal.sb = cal_sb;
  assign cal.rows = cal_rows;
  assign cal.residual = cal_residual;
  assign wsum.sb = wsum_sb;
  assign wsum.et = wsum_et;
  assign wsum.sat = wsum_sat;
  assign hood.sb = hood_sb;
  assign hood.rows = hood_rows;

  ery_pileup u_pileup (
      .clk(clk),
      .rst_n(rst_n),
      .menu(menu.unit),
      .cal(cal.dst),
      .wsum(wsum.dst),
      .jet_et(jet_et.src),
      .rho(rho.src)
  );

  ery_seed u_seed (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .menu(menu.unit),
      .hood(hood.dst),
      .jet_et(jet_et.dst),
      .cand(cand.src)
  );

  assign jet_sb = jet_et.sb;
  assign jet_sat = jet_et.sat;
  assign rho_sb = rho.sb;
  assign rho_rho = rho.rho;
  assign cand_sb = cand.sb;
  assign cand_key = cand.key;
  assign cand_item = cand.item;

endmodule
