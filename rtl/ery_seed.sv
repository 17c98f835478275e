// Jet seed finder

module ery_seed
  import ery_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic            [INSTANCE_W-1:0] instance_id,
          ery_menu_if.unit                  menu,
          ery_hood_if.dst                   hood,
          ery_win_if.dst                    jet_et,
          ery_cand_if.src                   cand
);

  localparam int CENTRE_ROWS = ROWS_PER_GROUP;
  localparam int TAPS = WIN_HALF_MAX;
  localparam int LOCAL_POS_W = $clog2(POSITIONS);
  localparam int QUADS = POSITIONS / 4;
  localparam int QUAD_COLS = CORE_COLS / 2;

  // Cycles after the neighbourhood at which each stage is registered
  localparam int STAGE_SEED = 2;
  localparam int STAGE_JET = WIN_SUM_DEPTH + PILEUP_DEPTH - LINE_BUF_DEPTH;
  localparam int STAGE_QUAD = STAGE_JET + 1;

  if (STAGE_JET < STAGE_SEED || SEED_DEPTH < STAGE_QUAD) begin : g_depth_error
    $error("jet ET at stage %0d does not fit between the seeds and the unit depth", STAGE_JET);
  end

  typedef logic [TOWER_ET_W-1:0] et_t;

  // One candidate of a 2 x 2 quad, which holds at most one seed
  typedef struct packed {
    logic              sat;
    logic [WSUM_W-1:0] et;
    logic [1:0]        corner;
  } quad_value_t;

  function automatic et_t larger(et_t a, et_t b);
    return (a > b) ? a : b;
  endfunction

  // Tap d+1 of each side is inside the window when d <= size code
  function automatic logic [TAPS-1:0] taps_inside(logic [SIZE_CODE_W-1:0] size);
    logic [TAPS-1:0] enabled;
    for (int d = 0; d < TAPS; d++) begin
      enabled[d] = d <= int'(size);
    end
    return enabled;
  endfunction

  // Delay the sideband
  sideband_t [SEED_DEPTH:0] sideband;
  logic      [SEED_DEPTH:0] switch_marker;

  ery_sb_delay #(
      .DEPTH(SEED_DEPTH)
  ) u_sb_delay (
      .clk(clk),
      .rst_n(rst_n),
      .sb(hood.sb),
      .sideband(sideband),
      .switch_marker(switch_marker)
  );

  // Load each active menu copy the cycle before the marker reaches the stage that uses it
  logic [SIZE_CODE_W-1:0] window_size;
  et_t                    seed_thr;
  logic [     WSUM_W-1:0] jet_thr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_size <= MENU_RESET.jet_size;
      seed_thr    <= MENU_RESET.jet_seed_thr;
      jet_thr     <= MENU_RESET.jet_thr;
    end else begin
      if (switch_marker[STAGE_SEED-2]) begin
        window_size <= menu.shadow.jet_size;
        seed_thr    <= menu.shadow.jet_seed_thr;
      end
      if (switch_marker[STAGE_QUAD-2]) begin
        jet_thr <= menu.shadow.jet_thr;
      end
    end
  end

  logic [TAPS-1:0] taps;
  logic            instance_zero;

  assign taps = taps_inside(window_size);
  assign instance_zero = instance_id == '0;

  // Add tower ET
  et_t [HOOD_ROWS-1:0][NUM_COLS-1:0] tower_et;

  always_ff @(posedge clk) begin
    for (int row = 0; row < HOOD_ROWS; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        tower_et[row][col] <= TOWER_ET_W'(hood.rows[row][col].em)
                            + TOWER_ET_W'(hood.rows[row][col].had);
      end
    end
  end

  // Reduce each side of every row, choosing the window size last
  et_t [HOOD_ROWS-1:0][CORE_COLS-1:0] left_max;
  et_t [HOOD_ROWS-1:0][CORE_COLS-1:0] right_max;

  function automatic et_t side_within(et_t [TAPS-1:0] tap, logic [SIZE_CODE_W-1:0] size);
    et_t near_pair;
    et_t far_pair;
    near_pair = larger(tap[0], tap[1]);
    far_pair  = larger(tap[2], tap[3]);
    case (size)
      2'd0: return tap[0];
      2'd1: return near_pair;
      2'd2: return larger(near_pair, tap[2]);
      default: return larger(near_pair, far_pair);
    endcase
  endfunction

  always_comb begin
    for (int row = 0; row < HOOD_ROWS; row++) begin
      for (int phi = 0; phi < CORE_COLS; phi++) begin
        et_t [TAPS-1:0] left_tap;
        et_t [TAPS-1:0] right_tap;
        for (int d = 0; d < TAPS; d++) begin
          left_tap[d]  = tower_et[row][phi+CORE_COL_FIRST-d-1];
          right_tap[d] = tower_et[row][phi+CORE_COL_FIRST+d+1];
        end
        left_max[row][phi]  = side_within(left_tap, window_size);
        right_max[row][phi] = side_within(right_tap, window_size);
      end
    end
  end

  // Flag centre rows whose towers are all equal
  logic [CENTRE_ROWS-1:0] row_equal;

  always_comb begin
    for (int row = 0; row < CENTRE_ROWS; row++) begin
      row_equal[row] = 1'b1;
      for (int col = 1; col < NUM_COLS; col++) begin
        if (tower_et[HOOD_ROW_CENTRE+row][col] != tower_et[HOOD_ROW_CENTRE+row][0]) begin
          row_equal[row] = 1'b0;
        end
      end
    end
  end

  // Compare the centre with every part of its window
  logic [POSITIONS-1:0] seed_next;

  always_comb begin
    for (int row = 0; row < CENTRE_ROWS; row++) begin
      for (int phi = 0; phi < CORE_COLS; phi++) begin
        automatic int   hood_row = HOOD_ROW_CENTRE + row;
        automatic int   col = phi + CORE_COL_FIRST;
        automatic et_t  centre = tower_et[hood_row][col];
        automatic logic row_pass = 1'b1;
        automatic logic col_pass = 1'b1;

        // A full equal row seeds only at core phi 0 of instance 0, to give one seed per ring
        if (instance_zero && row_equal[row]) begin
          row_pass = phi == 0;
        end else begin
          for (int d = 0; d < TAPS; d++) begin
            if (taps[d]) begin
              row_pass &= (centre > tower_et[hood_row][col-d-1])
                       && (centre >= tower_et[hood_row][col+d+1]);
            end
          end
        end

        for (int d = 0; d < TAPS; d++) begin
          if (taps[d]) begin
            col_pass &= (centre > left_max[hood_row-d-1][phi])
                     && (centre > right_max[hood_row-d-1][phi])
                     && (centre > tower_et[hood_row-d-1][col])
                     && (centre >= left_max[hood_row+d+1][phi])
                     && (centre >= right_max[hood_row+d+1][phi])
                     && (centre >= tower_et[hood_row+d+1][col]);
          end
        end

        seed_next[row*CORE_COLS+phi] = (centre != '0) && (centre >= seed_thr)
                                    && row_pass && col_pass;
      end
    end
  end

  // Hold the seeds until the jet ET arrives
  logic [STAGE_JET:STAGE_SEED][POSITIONS-1:0] seed;

  always_ff @(posedge clk) begin
    seed[STAGE_SEED] <= seed_next;
    for (int stage = STAGE_SEED + 1; stage <= STAGE_JET; stage++) begin
      seed[stage] <= seed[stage-1];
    end
  end

  // Apply the jet threshold and keep the one candidate of each quad
  logic        [QUADS-1:0][3:0] quad_hits;
  logic        [QUADS-1:0]      quad_valid_next;
  quad_value_t [QUADS-1:0]      quad_value_next;

  always_comb begin
    for (int quad = 0; quad < QUADS; quad++) begin
      quad_valid_next[quad] = 1'b0;
      quad_value_next[quad] = '0;
      for (int corner = 0; corner < 4; corner++) begin
        automatic
        int
        pos = (2 * (quad / QUAD_COLS) + corner / 2) * CORE_COLS
                          + 2 * (quad % QUAD_COLS) + corner % 2;
        quad_hits[quad][corner] = seed[STAGE_JET][pos] && (jet_et.et[pos] >= jet_thr);
        if (quad_hits[quad][corner]) begin
          quad_valid_next[quad] = sideband[STAGE_JET].valid;
          quad_value_next[quad].et = jet_et.et[pos];
          quad_value_next[quad].sat = jet_et.sat[pos];
          quad_value_next[quad].corner = 2'(corner);
        end
      end
    end
  end

  // Wait in quads to the unit depth
  logic        [SEED_DEPTH:STAGE_QUAD][QUADS-1:0] quad_valid;
  quad_value_t [SEED_DEPTH:STAGE_QUAD][QUADS-1:0] quad_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quad_valid <= '0;
    end else begin
      quad_valid[STAGE_QUAD] <= quad_valid_next;
      for (int stage = STAGE_QUAD + 1; stage <= SEED_DEPTH; stage++) begin
        quad_valid[stage] <= quad_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    quad_value[STAGE_QUAD] <= quad_value_next;
    for (int stage = STAGE_QUAD + 1; stage <= SEED_DEPTH; stage++) begin
      quad_value[stage] <= quad_value[stage-1];
    end
  end

  // Format items and sort keys
  always_comb begin
    for (int pos = 0; pos < POSITIONS; pos++) begin
      automatic int quad = (pos / CORE_COLS / 2) * QUAD_COLS + (pos % CORE_COLS) / 2;
      automatic logic [1:0] corner = 2'(2 * ((pos / CORE_COLS) % 2) + pos % 2);
      automatic logic [POS_W-1:0] index = {sideband[SEED_DEPTH].group, LOCAL_POS_W'(pos)};
      automatic quad_value_t value = quad_value[SEED_DEPTH][quad];
      automatic jet_t item = '0;

      if (quad_valid[SEED_DEPTH][quad] && value.corner == corner) begin
        item.valid = 1'b1;
        item.et = value.et;
        item.phi = index[PHI_W-1:0];
        item.eta = index[POS_W-1:PHI_W];
        item.sat = value.sat;
        cand.key[pos] = {item.et, ~index};
      end else begin
        cand.key[pos] = '0;
      end
      cand.item[pos] = item;
    end
  end

  assign cand.sb = sideband[SEED_DEPTH];

endmodule
