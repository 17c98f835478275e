// Global list merges with plain ports

module ery_gl_rank_ports
  import ery_pkg::*;
  import ery_gl_pkg::*;
#(
    localparam int LANES = GL_BEAT_W / 32,
    localparam int JET_GROUP_W = $clog2(GL_JETS / LANES),
    localparam int EG_GROUP_W = $clog2(GL_EGS / LANES)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   jet_valid,
    input  logic [JET_GROUP_W-1:0]                                 jet_group,
    input  logic [  GL_INPUTS-1:0][LANES-1:0]                      jet_present,
    input  logic [  GL_INPUTS-1:0][LANES-1:0][       WSUM_W-1:0]   jet_et,
    input  logic [  GL_INPUTS-1:0][LANES-1:0][GL_JET_SLOT_W-1:0]   jet_item,
    output logic                                                   jet_out_valid,
    output logic [GL_JET_COUNT_W-1:0]                              jet_count,
    output logic [    GL_JETS-1:0][GL_JET_SLOT_W-1:0]              jets,
    input  logic                                                   eg_valid,
    input  logic [ EG_GROUP_W-1:0]                                 eg_group,
    input  logic [  GL_INPUTS-1:0][LANES-1:0]                      eg_present,
    input  logic [  GL_INPUTS-1:0][LANES-1:0][      EG_ET_W-1:0]   eg_et,
    input  logic [  GL_INPUTS-1:0][LANES-1:0][ GL_EG_SLOT_W-1:0]   eg_item,
    output logic                                                   eg_out_valid,
    output logic [ GL_EG_COUNT_W-1:0]                              eg_count,
    output logic [     GL_EGS-1:0][ GL_EG_SLOT_W-1:0]              egs,
    input  logic                                                   tau_valid,
    input  logic [  GL_INPUTS-1:0][LANES-1:0]                      tau_present,
    input  logic [  GL_INPUTS-1:0][LANES-1:0][     TAU_ET_W-1:0]   tau_et,
    input  logic [  GL_INPUTS-1:0][LANES-1:0][GL_TAU_SLOT_W-1:0]   tau_item,
    output logic                                                   tau_out_valid,
    output logic [GL_TAU_COUNT_W-1:0]                              tau_count,
    output logic [    GL_TAUS-1:0][GL_TAU_SLOT_W-1:0]              taus,
    input  logic                                                   lrj_valid,
    input  logic [  GL_INPUTS-1:0][LANES-1:0]                      lrj_present,
    input  logic [  GL_INPUTS-1:0][LANES-1:0][     LRJ_ET_W-1:0]   lrj_et,
    input  logic [  GL_INPUTS-1:0][LANES-1:0][GL_LRJ_SLOT_W-1:0]   lrj_item,
    output logic                                                   lrj_out_valid,
    output logic [GL_LRJ_COUNT_W-1:0]                              lrj_count,
    output logic [    GL_LRJS-1:0][GL_LRJ_SLOT_W-1:0]              lrjs
);

  ery_gl_rank #(
      .N(GL_INPUTS),
      .S(GL_JETS),
      .K(GL_JETS),
      .LANES(LANES),
      .ET_W(WSUM_W),
      .ITEM_W(GL_JET_SLOT_W)
  ) u_jet (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(jet_valid),
      .in_group(jet_group),
      .in_present(jet_present),
      .in_et(jet_et),
      .in_item(jet_item),
      .out_valid(jet_out_valid),
      .out_count(jet_count),
      .out_item(jets)
  );

  ery_gl_rank #(
      .N(GL_INPUTS),
      .S(GL_EGS),
      .K(GL_EGS),
      .LANES(LANES),
      .ET_W(EG_ET_W),
      .ITEM_W(GL_EG_SLOT_W)
  ) u_eg (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(eg_valid),
      .in_group(eg_group),
      .in_present(eg_present),
      .in_et(eg_et),
      .in_item(eg_item),
      .out_valid(eg_out_valid),
      .out_count(eg_count),
      .out_item(egs)
  );

  ery_gl_rank #(
      .N(GL_INPUTS),
      .S(GL_TAUS),
      .K(GL_TAUS),
      .LANES(LANES),
      .ET_W(TAU_ET_W),
      .ITEM_W(GL_TAU_SLOT_W)
  ) u_tau (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tau_valid),
      .in_group(1'b0),
      .in_present(tau_present),
      .in_et(tau_et),
      .in_item(tau_item),
      .out_valid(tau_out_valid),
      .out_count(tau_count),
      .out_item(taus)
  );

  ery_gl_rank #(
      .N(GL_INPUTS),
      .S(GL_LRJS),
      .K(GL_LRJS),
      .LANES(LANES),
      .ET_W(LRJ_ET_W),
      .ITEM_W(GL_LRJ_SLOT_W)
  ) u_lrj (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(lrj_valid),
      .in_group(1'b0),
      .in_present(lrj_present),
      .in_et(lrj_et),
      .in_item(lrj_item),
      .out_valid(lrj_out_valid),
      .out_count(lrj_count),
      .out_item(lrjs)
  );

endmodule
