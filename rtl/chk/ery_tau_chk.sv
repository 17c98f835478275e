// Tau unit checker

module ery_tau_chk
  import ery_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic       [    INSTANCE_W-1:0]               instance_id,
    input menu_t                                         shadow,
    input sideband_t                                     hood_sb,
    input cal_tower_t [     HOOD_ROWS-1:0][NUM_COLS-1:0] hood_rows,
    input sideband_t                                     cone_sb,
    input logic       [     POSITIONS-1:0][  WSUM_W-1:0] cone_et,
    input sideband_t                                     rho_sb,
    input logic       [ROWS_PER_GROUP-1:0][   RHO_W-1:0] rho_value,
    input sideband_t                                     cand_sb,
    input logic       [     POSITIONS-1:0][   KEY_W-1:0] cand_key,
    input logic       [     POSITIONS-1:0][   TAU_W-1:0] cand_item,
    // Active menu copies and ring pileup of the unit
    input logic       [    TOWER_ET_W-1:0]               seed_thr,
    input logic       [      TAU_ET_W-1:0]               tau_thr,
    input logic       [     TAU_CUT_W-1:0]               iso_cut,
    input logic       [   SIZE_CODE_W-1:0]               ring_cone,
    input logic                                          ring_enable,
    input logic       [   TAU_SHIFT_W-1:0]               iso_shift,
    input logic                                          iso_only,
    input logic       [ROWS_PER_GROUP-1:0][  WSUM_W-1:0] ring_pileup,
    input logic       [   POSITIONS/4-1:0][         3:0] quad_hits
);

  localparam int LOCAL_POS_W = $clog2(POSITIONS);
  localparam int CONE_DELAY = WIN_SUM_DEPTH - LINE_BUF_DEPTH;
  localparam int RHO_DELAY = 1;
  localparam int COPY_ROW_FIRST = HOOD_ROW_CENTRE - 1;
  localparam int COPY_ROWS = ROWS_PER_GROUP + 2;
  localparam int USE_SEED = 1;
  localparam int USE_CUT = 3;
  localparam int USE_SHIFT = 4;
  localparam int USE_ISO_ONLY = 5;
  localparam int RING_READY = 3;
  localparam logic [GROUP_W-1:0] FIRST_GROUP = '0;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_GROUPS - 1);

  typedef logic [TOWER_ET_W-1:0] et_t;

  typedef struct packed {
    logic [TOWER_ET_W-1:0]  seed_thr;
    logic [TAU_ET_W-1:0]    thr;
    logic [SIZE_CODE_W-1:0] cone;
    logic                   pu_enable;
    logic                   iso_only;
    logic [TAU_CUT_W-1:0]   iso_cut;
    logic [TAU_SHIFT_W-1:0] iso_shift;
  } tau_menu_t;

  function automatic tau_menu_t tau_fields(input menu_t menu);
    tau_menu_t fields;
    fields.seed_thr = menu.tau_seed_thr;
    fields.thr = menu.tau_thr;
    fields.cone = menu.tau_cone;
    fields.pu_enable = menu.tau_pu_enable;
    fields.iso_only = menu.tau_iso_only;
    fields.iso_cut = menu.tau_iso_cut;
    fields.iso_shift = menu.tau_iso_shift;
    return fields;
  endfunction

  // Count cycles since reset
  int warm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm <= 0;
    end else if (warm <= TAU_DEPTH) begin
      warm <= warm + 1;
    end
  end

  // Track the menu in force for the beat entering the unit
  tau_menu_t menu_active;
  tau_menu_t menu_now;
  logic      marker;

  assign marker   = hood_sb.valid && hood_sb.menu_switch;
  assign menu_now = marker ? tau_fields(shadow) : menu_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      menu_active <= tau_fields(MENU_RESET);
    end else begin
      menu_active <= menu_now;
    end
  end

  // Copy the towers, cone sums, densities and menu of each beat until its candidates appear
  et_t       [           TAU_DEPTH-1:0][     COPY_ROWS-1:0][NUM_COLS-1:0] et_copy;
  logic      [           TAU_DEPTH-1:0][     COPY_ROWS-1:0][NUM_COLS-1:0] sat_copy;
  tau_menu_t [           TAU_DEPTH-1:0]                                   menu_copy;
  logic      [TAU_DEPTH-CONE_DELAY-1:0][     POSITIONS-1:0][  WSUM_W-1:0] cone_copy;
  logic      [           TAU_DEPTH-1:0][ROWS_PER_GROUP-1:0][   RHO_W-1:0] rho_copy;

  always_ff @(posedge clk) begin
    for (int row = 0; row < COPY_ROWS; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        et_copy[0][row][col] <= TOWER_ET_W'(hood_rows[COPY_ROW_FIRST+row][col].em)
                              + TOWER_ET_W'(hood_rows[COPY_ROW_FIRST+row][col].had);
        sat_copy[0][row][col] <= hood_rows[COPY_ROW_FIRST+row][col].sat;
      end
    end
    menu_copy[0] <= menu_now;
    cone_copy[0] <= cone_et;
    rho_copy[0]  <= rho_value;
    for (int stage = 1; stage < TAU_DEPTH; stage++) begin
      et_copy[stage]   <= et_copy[stage-1];
      sat_copy[stage]  <= sat_copy[stage-1];
      menu_copy[stage] <= menu_copy[stage-1];
      rho_copy[stage]  <= rho_copy[stage-1];
    end
    for (int stage = 1; stage < TAU_DEPTH - CONE_DELAY; stage++) begin
      cone_copy[stage] <= cone_copy[stage-1];
    end
  end

  // Recompute every position of the beat now at the output
  et_t       [     COPY_ROWS-1:0][NUM_COLS-1:0] tower;
  logic      [     COPY_ROWS-1:0][NUM_COLS-1:0] tower_sat;
  tau_menu_t                                    beat_menu;
  logic      [     POSITIONS-1:0]               ref_seed;
  logic      [     POSITIONS-1:0][TAU_ET_W-1:0] ref_et;
  logic      [     POSITIONS-1:0]               ref_sat;
  logic      [     POSITIONS-1:0]               ref_iso;
  logic      [ROWS_PER_GROUP-1:0][  WSUM_W-1:0] ref_ring;

  assign tower     = et_copy[TAU_DEPTH-1];
  assign tower_sat = sat_copy[TAU_DEPTH-1];
  assign beat_menu = menu_copy[TAU_DEPTH-1];

  always_comb begin
    longint unsigned density[3*ROWS_PER_GROUP];
    int half;
    int size;

    // Densities of the group before, the centre group and the group after
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      density[row] = cand_sb.group == FIRST_GROUP ? 0 : 64'(rho_copy[TAU_DEPTH-1][row]);
      density[ROWS_PER_GROUP+row] = 64'(rho_copy[TAU_DEPTH-1-RHO_DELAY][row]);
      density[2*ROWS_PER_GROUP+row] =
          cand_sb.group == LAST_GROUP ? 0 : 64'(rho_copy[TAU_DEPTH-1-2*RHO_DELAY][row]);
    end

    half = int'(beat_menu.cone) + 1;
    size = 2 * half + 1;
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      automatic longint unsigned cone_rows = 0;
      automatic longint unsigned core_rows = 0;
      for (int offset = -half; offset <= half; offset++) begin
        cone_rows += density[ROWS_PER_GROUP+row+offset];
      end
      for (int offset = -1; offset <= 1; offset++) begin
        core_rows += density[ROWS_PER_GROUP+row+offset];
      end
      ref_ring[row] = beat_menu.pu_enable
          ? WSUM_W'((longint'(size) * cone_rows - 3 * core_rows + 128) >> 8) : '0;
    end

    for (int pos = 0; pos < POSITIONS; pos++) begin
      automatic int row = pos / CORE_COLS + 1;
      automatic int phi = pos % CORE_COLS;
      automatic int col = CORE_COL_FIRST + phi;
      automatic et_t centre = tower[row][col];
      automatic logic full_row = 1'b1;
      automatic logic pass = 1'b1;
      automatic longint core_sum = 0;
      automatic logic core_sat = 1'b0;
      automatic longint outer;

      for (int other = 1; other < NUM_COLS; other++) begin
        full_row &= tower[row][other] == tower[row][0];
      end

      // Earlier positions must be strictly below the centre, later ones not above it
      for (int row_step = -1; row_step <= 1; row_step++) begin
        for (int col_step = -1; col_step <= 1; col_step++) begin
          automatic et_t other = tower[row+row_step][col+col_step];
          core_sum += longint'(other);
          core_sat |= tower_sat[row+row_step][col+col_step];
          if (row_step == 0 && (col_step == 0 || (instance_id == '0 && full_row))) begin
            continue;
          end
          if (row_step < 0 || (row_step == 0 && col_step < 0)) begin
            pass &= centre > other;
          end else begin
            pass &= centre >= other;
          end
        end
      end
      if (instance_id == '0 && full_row) begin
        pass &= phi == 0;
      end

      ref_seed[pos] = pass && centre != '0 && centre >= beat_menu.seed_thr;
      ref_et[pos] = TAU_ET_W'(core_sum);
      ref_sat[pos] = core_sat;

      outer = longint'(cone_copy[TAU_DEPTH-CONE_DELAY-1][pos]) - core_sum
            - longint'(ref_ring[pos/CORE_COLS]);
      if (outer < 0) begin
        outer = 0;
      end
      ref_iso[pos] = (outer << beat_menu.iso_shift) <= longint'(beat_menu.iso_cut) * core_sum;
    end
  end

  // Input alignment and depth
  a_cone_alignment :
  assert property (@(posedge clk) disable iff (!rst_n) warm > CONE_DELAY |-> cone_sb == $past(
      hood_sb, CONE_DELAY
  ))
  else $error("cone sums are not %0d cycles behind the neighbourhood", CONE_DELAY);

  a_rho_alignment :
  assert property (@(posedge clk) disable iff (!rst_n) warm > RHO_DELAY |-> rho_sb == $past(
      hood_sb, RHO_DELAY
  ))
  else $error("densities are not %0d cycle behind the neighbourhood", RHO_DELAY);

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) warm > TAU_DEPTH |-> cand_sb == $past(
      hood_sb, TAU_DEPTH
  ))
  else $error("candidate sideband is not the neighbourhood sideband %0d cycles earlier", TAU_DEPTH);

  ery_stream_chk u_cand_stream (
      .clk(clk),
      .rst_n(rst_n),
      .sb(cand_sb)
  );

  // Ring pileup of every row of a valid beat
  a_ring_pileup :
  assert property (@(posedge clk) disable iff (!rst_n) (warm > TAU_DEPTH) && cand_sb.valid |->
    $past(
      ring_pileup, TAU_DEPTH - RING_READY
  ) == ref_ring)
  else $error("ring pileup of group %0d differs", cand_sb.group);

  // Menu copies change only with the marker of their stage
  a_menu_seed :
  assert property (@(posedge clk) disable iff (!rst_n) warm > USE_SEED |-> seed_thr == $past(
      menu_now.seed_thr, USE_SEED
  ) && ring_cone == $past(
      menu_now.cone, USE_SEED
  ) && ring_enable == $past(
      menu_now.pu_enable, USE_SEED
  ))
  else $error("tau seed threshold or cone is not the menu of its beat");

  a_menu_cut :
  assert property (@(posedge clk) disable iff (!rst_n) warm > USE_CUT |-> tau_thr == $past(
      menu_now.thr, USE_CUT
  ) && iso_cut == $past(
      menu_now.iso_cut, USE_CUT
  ))
  else $error("tau threshold or cut is not the menu of its beat");

  a_menu_shift :
  assert property (@(posedge clk) disable iff (!rst_n) warm > USE_SHIFT |-> iso_shift == $past(
      menu_now.iso_shift, USE_SHIFT
  ))
  else $error("tau isolation shift is not the menu of its beat");

  a_menu_iso_only :
  assert property (@(posedge clk) disable iff (!rst_n) warm > USE_ISO_ONLY |-> iso_only == $past(
      menu_now.iso_only, USE_ISO_ONLY
  ))
  else $error("tau isolated-only bit is not the menu of its beat");

  // A 2 x 2 quad carries one candidate, which the tie rule guarantees
  for (genvar quad = 0; quad < POSITIONS / 4; quad++) begin : g_quad
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(quad_hits[quad]))
    else $error("quad %0d holds more than one seed", quad);
  end

  for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_position
    tau_t             item;
    logic [POS_W-1:0] index;
    logic             expected;

    assign item = cand_item[pos];
    assign index = {cand_sb.group, LOCAL_POS_W'(pos)};
    assign expected = cand_sb.valid && ref_seed[pos] && (ref_et[pos] >= menu_copy[TAU_DEPTH-1].thr)
        && (ref_iso[pos] || !menu_copy[TAU_DEPTH-1].iso_only);

    // Empty slots and agreement of key and item
    assert property (@(posedge clk) disable iff (!rst_n)
      !item.valid |-> (cand_item[pos] == '0) && (cand_key[pos] == '0))
    else $error("position %0d: slot without a candidate is not zero", pos);

    assert property (@(posedge clk) disable iff (!rst_n)
      item.valid |-> cand_sb.valid && ({item.eta, item.phi} == index)
                     && (cand_key[pos] == {WSUM_W'(item.et), ~index}))
    else $error("position %0d: key or position disagrees with the item", pos);

    // Seeds are local maxima under the tie rule
    assert property (@(posedge clk) disable iff (!rst_n)
      (warm > TAU_DEPTH) && item.valid |-> ref_seed[pos])
    else $error("position %0d: candidate is not a tau seed", pos);

    assert property (@(posedge clk) disable iff (!rst_n)
      (warm > TAU_DEPTH) && item.valid |-> (item.et == ref_et[pos]) && (item.sat == ref_sat[pos])
                                           && (item.iso == ref_iso[pos]))
    else $error("position %0d: tau ET, saturation or isolation differs", pos);

    assert property (@(posedge clk) disable iff (!rst_n)
      (warm > TAU_DEPTH) |-> item.valid == expected)
    else
      $error("position %0d: tau candidate %s", pos, $sampled(expected) ? "missing" : "unexpected");
  end

endmodule

bind ery_tau ery_tau_chk u_tau_chk (
    .clk(clk),
    .rst_n(rst_n),
    .instance_id(instance_id),
    .shadow(menu.shadow),
    .hood_sb(hood.sb),
    .hood_rows(hood.rows),
    .cone_sb(cone.sb),
    .cone_et(cone.et),
    .rho_sb(rho.sb),
    .rho_value(rho.rho),
    .cand_sb(cand.sb),
    .cand_key(cand.key),
    .cand_item(cand.item),
    .seed_thr(seed_thr),
    .tau_thr(tau_thr),
    .iso_cut(iso_cut),
    .ring_cone(ring_cone),
    .ring_enable(ring_enable),
    .iso_shift(iso_shift),
    .iso_only(iso_only),
    .ring_pileup(ring_pileup),
    .quad_hits(quad_hits)
);
