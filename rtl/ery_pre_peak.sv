// Peak compare, amplitude and outer difference

module ery_pre_peak #(
    parameter int W = 20
) (
    input logic signed [W-1:0] earlier,
    input logic signed [W-1:0] centre,
    input logic signed [W-1:0] later,

    output logic         peak,
    output logic [W-2:0] amplitude,
    output logic [W-1:0] difference
);

  logic signed [W:0] rise;
  logic signed [W:0] fall;

  // Rise above the crossing before and no rise after
  assign peak = centre > earlier && centre >= later;

  // Floor the amplitude at zero
  assign amplitude = centre[W-1] ? '0 : centre[W-2:0];

  // Take whichever outer difference is not negative
  assign rise = (W + 1)'(later) - (W + 1)'(earlier);
  assign fall = (W + 1)'(earlier) - (W + 1)'(later);
  assign difference = W'(rise[W] ? fall : rise);

endmodule
