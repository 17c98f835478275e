// Dijet pair arithmetic

module ery_gl_mass
  import ery_pkg::*;
  import ery_gl_pkg::*;
#(
    parameter int TAG_W = GL_TAG_W,
    parameter int PAIRS = MASS_JETS * (MASS_JETS - 1) / 2,
    parameter int MASS_Q_W = 2 * WSUM_W + DM_W - GL_MASS_SHIFT
) (
    input logic clk,
    input logic rst_n,

    // Leading jets and eta tables
    input logic                                     in_valid,
    input logic    [         TAG_W-1:0]             in_tag,
    input gl_jet_t [     MASS_JETS-1:0]             jets,
    input logic    [GL_JET_COUNT_W-1:0]             jet_count,
    input logic    [     COSH_ROWS-1:0][COSH_W-1:0] cosh,
    input logic    [     COSH_ROWS-1:0][COSH_W-1:0] sinh,

    // Pairs of the crossing
    output logic                           out_valid,
    output logic [TAG_W-1:0]               out_tag,
    output logic [PAIRS-1:0]               pair_valid,
    output logic [PAIRS-1:0][   ETA_W-1:0] pair_deta,
    output logic [PAIRS-1:0][  WSUM_W-1:0] pair_et,
    output logic [PAIRS-1:0][MASS_Q_W-1:0] pair_mass
);

  localparam int DEPTH = 6;
  localparam int HALF_PHI = RING_PHI / 2;
  localparam int DIST_W = $clog2(HALF_PHI + 1);
  localparam int COSD_FRAC = 14;
  localparam int DM_FRAC = 12;
  localparam int CH_FRAC = 2 * COSH_FRAC;
  localparam int DIFF_W = 2 * COSH_W + 2;
  localparam int DM_SHIFT = CH_FRAC - DM_FRAC;
  localparam int ETET_W = 2 * WSUM_W;
  localparam int COSH_LOW_W = COSH_W / 2;
  localparam int ET_LOW_W = (WSUM_W + 1) / 2;
  localparam int DM_LOW_W = DM_W / 2;
  localparam int PARTIAL_W = GL_MASS_SHIFT + DM_W - DM_LOW_W;
  localparam int Q_W = ETET_W + DM_W;
  localparam logic [DM_W-1:0] DM_MAX = '1;

  // Number the pairs (0,1), (0,2), ... (2,3)
  function automatic int pair_jet(input int pair, input bit second);
    int p;
    p = 0;
    for (int a = 0; a < MASS_JETS; a++) begin
      for (int b = a + 1; b < MASS_JETS; b++) begin
        if (p == pair) begin
          return second ? b : a;
        end
        p++;
      end
    end
    return 0;
  endfunction

  // Carry valid and tag
  logic [DEPTH:1] valid_pipe;
  logic [DEPTH:1][TAG_W-1:0] tag_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[DEPTH-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe <= {tag_pipe[DEPTH-1:1], in_tag};
  end

  // Look up rows and distances
  logic [MASS_JETS-1:0][COSH_W-1:0] row_cosh;
  logic [MASS_JETS-1:0][COSH_W-1:0] row_sinh;
  logic [MASS_JETS-1:0][WSUM_W-1:0] jet_et;
  logic [PAIRS-1:0][DIST_W-1:0] dist_1;
  logic [PAIRS-1:0] valid_1;
  logic [PAIRS-1:0][ETA_W-1:0] deta_1;
  logic [PAIRS-1:0][WSUM_W-1:0] et_1;

  always_ff @(posedge clk) begin
    for (int j = 0; j < MASS_JETS; j++) begin
      row_cosh[j] <= cosh[jets[j].eta];
      row_sinh[j] <= sinh[jets[j].eta];
      jet_et[j]   <= jets[j].et;
    end
    for (int p = 0; p < PAIRS; p++) begin
      int a;
      int b;
      logic [GL_PHI_W-1:0] dphi;
      a = pair_jet(p, 1'b0);
      b = pair_jet(p, 1'b1);
      dphi = jets[a].phi > jets[b].phi ? jets[a].phi - jets[b].phi : jets[b].phi - jets[a].phi;
      dist_1[p] <= DIST_W'(dphi > GL_PHI_W'(HALF_PHI) ? GL_PHI_W'(RING_PHI) - dphi : dphi);
      deta_1[p] <= jets[a].eta > jets[b].eta ? jets[a].eta - jets[b].eta : jets[b].eta - jets[a].eta;
      et_1[p] <= jets[a].et < jets[b].et ? jets[a].et : jets[b].et;
      valid_1[p] <= GL_JET_COUNT_W'(pair_jet(p, 1'b1)) < jet_count;
    end
  end

  // Multiply partial products
  logic [PAIRS-1:0][COSD_W-1:0] cosd_1;
  logic [PAIRS-1:0][COSH_W+COSH_LOW_W-1:0] cc_low_2;
  logic [PAIRS-1:0][COSH_W+COSH_LOW_W-1:0] cc_high_2;
  logic [PAIRS-1:0][COSH_W+COSH_LOW_W:0] ss_low_2;
  logic [PAIRS-1:0][COSH_W+COSH_LOW_W-1:0] ss_high_2;
  logic [PAIRS-1:0][WSUM_W+ET_LOW_W-1:0] et_low_2;
  logic [PAIRS-1:0][WSUM_W+ET_LOW_W-1:0] et_high_2;
  logic [PAIRS-1:0][COSD_W-1:0] cosd_2;
  logic [PAIRS-1:0] valid_2;
  logic [PAIRS-1:0][ETA_W-1:0] deta_2;
  logic [PAIRS-1:0][WSUM_W-1:0] et_2;

  for (genvar p = 0; p < PAIRS; p++) begin : g_cos
    ery_gl_cos_rom u_cos_rom (
        .index(dist_1[p]),
        .value(cosd_1[p])
    );
  end

  // Split the second factor so that every product is about 20 by 10 bits. The high part of a
  // sinh keeps the sign, and the low part is unsigned.
  always_ff @(posedge clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      int a;
      int b;
      a = pair_jet(p, 1'b0);
      b = pair_jet(p, 1'b1);
      cc_low_2[p] <= (COSH_W + COSH_LOW_W)'(row_cosh[a])
                   * (COSH_W + COSH_LOW_W)'(row_cosh[b][COSH_LOW_W-1:0]);
      cc_high_2[p] <= (COSH_W + COSH_LOW_W)'(row_cosh[a])
                    * (COSH_W + COSH_LOW_W)'(row_cosh[b][COSH_W-1:COSH_LOW_W]);
      ss_low_2[p] <= (COSH_W + COSH_LOW_W + 1)'(signed'(row_sinh[a]))
                   * (COSH_W + COSH_LOW_W + 1)'(row_sinh[b][COSH_LOW_W-1:0]);
      ss_high_2[p] <= (COSH_W + COSH_LOW_W)'(signed'(row_sinh[a]))
                    * (COSH_W + COSH_LOW_W)'(signed'(row_sinh[b][COSH_W-1:COSH_LOW_W]));
      et_low_2[p] <= (WSUM_W + ET_LOW_W)'(jet_et[a]) * (WSUM_W + ET_LOW_W)'(jet_et[b][ET_LOW_W-1:0]);
      et_high_2[p] <= (WSUM_W + ET_LOW_W)'(jet_et[a])
                    * (WSUM_W + ET_LOW_W)'(jet_et[b][WSUM_W-1:ET_LOW_W]);
    end
    cosd_2  <= cosd_1;
    valid_2 <= valid_1;
    deta_2  <= deta_1;
    et_2    <= et_1;
  end

  // Sum CH - COSD * 2^10 + 2^11 and ETa * ETb
  logic [PAIRS-1:0][DIFF_W-1:0] diff_3;
  logic [PAIRS-1:0][ETET_W-1:0] etet_3;
  logic [PAIRS-1:0] valid_3;
  logic [PAIRS-1:0][ETA_W-1:0] deta_3;
  logic [PAIRS-1:0][WSUM_W-1:0] et_3;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      diff_3[p] <= (DIFF_W'(cc_high_2[p]) << COSH_LOW_W) + DIFF_W'(cc_low_2[p])
                 - (DIFF_W'(signed'(ss_high_2[p])) << COSH_LOW_W) - DIFF_W'(signed'(ss_low_2[p]))
                 - (DIFF_W'(signed'(cosd_2[p])) << (CH_FRAC - COSD_FRAC))
                 + (DIFF_W'(1) << (DM_SHIFT - 1));
      etet_3[p] <= (ETET_W'(et_high_2[p]) << ET_LOW_W) + ETET_W'(et_low_2[p]);
    end
    valid_3 <= valid_2;
    deta_3  <= deta_2;
    et_3    <= et_2;
  end

  // Shift and clamp DM
  logic [PAIRS-1:0][DM_W-1:0] dm_4;
  logic [PAIRS-1:0][ETET_W-1:0] etet_4;
  logic [PAIRS-1:0] valid_4;
  logic [PAIRS-1:0][ETA_W-1:0] deta_4;
  logic [PAIRS-1:0][WSUM_W-1:0] et_4;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      if (diff_3[p][DIFF_W-1]) begin
        dm_4[p] <= '0;
      end else if (|diff_3[p][DIFF_W-2:DM_SHIFT+DM_W]) begin
        dm_4[p] <= DM_MAX;
      end else begin
        dm_4[p] <= diff_3[p][DM_SHIFT+:DM_W];
      end
    end
    etet_4  <= etet_3;
    valid_4 <= valid_3;
    deta_4  <= deta_3;
    et_4    <= et_3;
  end

  // Multiply ETa * ETb by DM in parts
  logic [PAIRS-1:0][3:0][PARTIAL_W-1:0] partial_5;
  logic [PAIRS-1:0] valid_5;
  logic [PAIRS-1:0][ETA_W-1:0] deta_5;
  logic [PAIRS-1:0][WSUM_W-1:0] et_5;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      logic [PARTIAL_W-1:0] etet_low;
      logic [PARTIAL_W-1:0] etet_high;
      logic [PARTIAL_W-1:0] dm_low;
      logic [PARTIAL_W-1:0] dm_high;
      etet_low = PARTIAL_W'(etet_4[p][GL_MASS_SHIFT-1:0]);
      etet_high = PARTIAL_W'(etet_4[p][ETET_W-1:GL_MASS_SHIFT]);
      dm_low = PARTIAL_W'(dm_4[p][DM_LOW_W-1:0]);
      dm_high = PARTIAL_W'(dm_4[p][DM_W-1:DM_LOW_W]);
      partial_5[p][0] <= etet_low * dm_low;
      partial_5[p][1] <= etet_low * dm_high;
      partial_5[p][2] <= etet_high * dm_low;
      partial_5[p][3] <= etet_high * dm_high;
    end
    valid_5 <= valid_4;
    deta_5  <= deta_4;
    et_5    <= et_4;
  end

  // Sum the parts and drop 21 bits
  always_ff @(posedge clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      logic [Q_W-1:0] q;
      q = Q_W'(partial_5[p][0]) + (Q_W'(partial_5[p][1]) << DM_LOW_W)
        + (Q_W'(partial_5[p][2]) << GL_MASS_SHIFT)
        + (Q_W'(partial_5[p][3]) << (GL_MASS_SHIFT + DM_LOW_W));
      pair_mass[p] <= MASS_Q_W'(q >> GL_MASS_SHIFT);
    end
    pair_valid <= valid_5;
    pair_deta  <= deta_5;
    pair_et    <= et_5;
  end

  assign out_valid = valid_pipe[DEPTH];
  assign out_tag   = tag_pipe[DEPTH];

endmodule
