// Tau finder with isolation cone

module ery_tau
  import ery_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic            [INSTANCE_W-1:0] instance_id,
          ery_menu_if.unit                  menu,
          ery_hood_if.dst                   hood,
          ery_win_if.dst                    cone,
          ery_rho_if.dst                    rho,
          ery_cand_if.src                   cand
);

endmodule
