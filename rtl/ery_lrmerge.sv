// Large-radius jet merging across instance boundaries

module ery_lrmerge
  import ery_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [INSTANCE_W-1:0] instance_id,

          ery_menu_if.unit    menu,
          ery_olr_if.dst      objects,
          ery_lrpiece_if.dst  pieces,
          ery_lrjet_if.src    lrjets,

    // Neighbour words, from flops and into flops
    output nb_word_t nb_low_out,
    output nb_word_t nb_high_out,
    input  nb_word_t nb_low_in,
    input  nb_word_t nb_high_in
);

endmodule
