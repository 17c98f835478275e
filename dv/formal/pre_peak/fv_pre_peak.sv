// Peak finder proof harness

module fv_pre_peak
  import ery_pre_pkg::*;
#(
    parameter int W = PRE_FILTER_W + 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                step,
    input logic signed [W-1:0] filter_in
);

  // Start in reset
  logic armed_q = 1'b0;

  always_comb begin
    if (!armed_q) begin
      assume (!rst_n);
    end
  end

  // Keep the two outputs before the newest one
  logic signed [W-1:0] earlier_q;
  logic signed [W-1:0] centre_q;
  logic [1:0] filled_q;
  logic judged;
  logic flat;
  logic peak;
  logic [W-2:0] amplitude;
  logic [W-1:0] difference;

  ery_pre_peak #(
      .W(W)
  ) dut (
      .earlier(earlier_q),
      .centre(centre_q),
      .later(filter_in),
      .peak(peak),
      .amplitude(amplitude),
      .difference(difference)
  );

  assign judged = step && filled_q == 2'd2;
  assign flat = centre_q == earlier_q;

  // Count the peaks of the run of equal outputs that the judged crossing belongs to
  logic [1:0] run_peaks_q;
  logic [1:0] run_peaks;
  logic [2:0] plateau_length_q;

  assign run_peaks = (flat ? run_peaks_q : 2'd0) + 2'(peak);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
      filled_q <= '0;
      run_peaks_q <= '0;
      plateau_length_q <= '0;
    end else if (step) begin
      earlier_q <= centre_q;
      centre_q <= filter_in;
      if (filled_q != 2'd2) begin
        filled_q <= filled_q + 2'd1;
      end
      if (judged) begin
        run_peaks_q <= run_peaks;
        plateau_length_q <= !flat ? 3'd1 : plateau_length_q == 3'd7 ? 3'd7 : plateau_length_q + 3'd1;
      end
    end
  end

  // Allow at most one peak on a plateau
  always_comb begin
    if (armed_q && rst_n && judged) begin
      assert (run_peaks <= 2'd1);
      assert (!peak || !flat);
    end
  end

  // Reach a peak that opens a plateau, and the plateau three crossings on
  always_comb begin
    if (armed_q && rst_n && judged) begin
      cover (peak && centre_q == filter_in);
      cover (flat && plateau_length_q >= 3'd3 && run_peaks == 2'd1);
    end
  end

endmodule
