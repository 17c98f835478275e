// Jet seed unit checker

module ery_seed_chk
  import ery_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input menu_t                                      shadow,
    input sideband_t                                  hood_sb,
    input cal_tower_t [  HOOD_ROWS-1:0][NUM_COLS-1:0] hood_rows,
    input sideband_t                                  jet_sb,
    input logic       [  POSITIONS-1:0][  WSUM_W-1:0] jet_value,
    input logic       [  POSITIONS-1:0]               jet_sat,
    input sideband_t                                  cand_sb,
    input logic       [  POSITIONS-1:0][   KEY_W-1:0] cand_key,
    input logic       [  POSITIONS-1:0][   JET_W-1:0] cand_item,
    input logic       [POSITIONS/4-1:0][         3:0] quad_hits
);

  localparam int JET_ET_DELAY = WIN_SUM_DEPTH + PILEUP_DEPTH - LINE_BUF_DEPTH;
  localparam int LOCAL_POS_W = $clog2(POSITIONS);

  // Count cycles since reset
  int warm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm <= 0;
    end else if (warm <= SEED_DEPTH) begin
      warm <= warm + 1;
    end
  end

  // Track the thresholds in force for the beat entering the unit
  logic [TOWER_ET_W-1:0] seed_thr_active;
  logic [TOWER_ET_W-1:0] seed_thr_now;
  logic [    WSUM_W-1:0] jet_thr_active;
  logic [    WSUM_W-1:0] jet_thr_now;
  logic                  marker;

  assign marker = hood_sb.valid && hood_sb.menu_switch;
  assign seed_thr_now = marker ? shadow.jet_seed_thr : seed_thr_active;
  assign jet_thr_now = marker ? shadow.jet_thr : jet_thr_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seed_thr_active <= MENU_RESET.jet_seed_thr;
      jet_thr_active  <= MENU_RESET.jet_thr;
    end else begin
      seed_thr_active <= seed_thr_now;
      jet_thr_active  <= jet_thr_now;
    end
  end

  // Add the centre tower ET
  logic [POSITIONS-1:0][TOWER_ET_W-1:0] centre_et;

  for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_centre
    assign centre_et[pos] =
      TOWER_ET_W'(hood_rows[HOOD_ROW_CENTRE+pos/CORE_COLS][CORE_COL_FIRST+pos%CORE_COLS].em)
      + TOWER_ET_W'(hood_rows[HOOD_ROW_CENTRE+pos/CORE_COLS][CORE_COL_FIRST+pos%CORE_COLS].had);
  end

  // Sideband timing
  assert property (@(posedge clk) disable iff (!rst_n) warm > SEED_DEPTH |-> cand_sb == $past(
      hood_sb, SEED_DEPTH
  ))
  else
    $error("candidate sideband is not the neighbourhood sideband %0d cycles earlier", SEED_DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n)
    (warm > JET_ET_DELAY) && (jet_sb.valid || $past(
      hood_sb.valid, JET_ET_DELAY
  )) |-> jet_sb == $past(
      hood_sb, JET_ET_DELAY
  ))
  else $error("jet ET sideband is not the neighbourhood sideband %0d cycles earlier", JET_ET_DELAY);

  // A 2 x 2 quad carries one candidate, which the tie rule guarantees
  for (genvar quad = 0; quad < POSITIONS / 4; quad++) begin : g_quad
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(quad_hits[quad]))
    else $error("quad %0d holds more than one seed", quad);
  end

  for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_position
    jet_t item;
    logic [POS_W-1:0] index;

    assign item  = cand_item[pos];
    assign index = {cand_sb.group, LOCAL_POS_W'(pos)};

    // Empty slots and agreement of key and item
    assert property (@(posedge clk) disable iff (!rst_n)
      !item.valid |-> (cand_item[pos] == '0) && (cand_key[pos] == '0))
    else $error("position %0d: slot without a candidate is not zero", pos);

    assert property (@(posedge clk) disable iff (!rst_n)
      item.valid |-> cand_sb.valid && ({item.eta, item.phi} == index)
                     && (cand_key[pos] == {item.et, ~index}))
    else $error("position %0d: key or position disagrees with the item", pos);

    // Seed conditions on the centre tower and jet threshold
    assert property (@(posedge clk) disable iff (!rst_n)
      (warm > SEED_DEPTH) && item.valid
      |-> ($past(
        centre_et[pos], SEED_DEPTH
    ) != '0) && ($past(
        centre_et[pos], SEED_DEPTH
    ) >= $past(
        seed_thr_now, SEED_DEPTH
    )) && (item.et >= $past(
        jet_thr_now, SEED_DEPTH
    )))
    else $error("position %0d: candidate below a threshold", pos);

    assert property (@(posedge clk) disable iff (!rst_n)
      (warm > SEED_DEPTH) && item.valid
      |-> (item.et == $past(
        jet_value[pos], SEED_DEPTH - JET_ET_DELAY
    )) && (item.sat == $past(
        jet_sat[pos], SEED_DEPTH - JET_ET_DELAY
    )))
    else $error("position %0d: candidate ET or saturation is not the window's", pos);

    // No two touching seeds among the group's rows
    if (pos % CORE_COLS != CORE_COLS - 1) begin : g_right
      assert property (@(posedge clk) disable iff (!rst_n)
        !(cand_item[pos][0] && cand_item[pos+1][0]))
      else $error("positions %0d and %0d are both seeds", pos, pos + 1);
    end
    if (pos / CORE_COLS != ROWS_PER_GROUP - 1) begin : g_below
      for (genvar step = -1; step <= 1; step++) begin : g_step
        if (pos % CORE_COLS + step >= 0 && pos % CORE_COLS + step < CORE_COLS) begin : g_inside
          assert property (@(posedge clk) disable iff (!rst_n)
            !(cand_item[pos][0] && cand_item[pos+CORE_COLS+step][0]))
          else $error("positions %0d and %0d are both seeds", pos, pos + CORE_COLS + step);
        end
      end
    end
  end

endmodule

bind ery_seed ery_seed_chk u_seed_chk (
    .clk(clk),
    .rst_n(rst_n),
    .shadow(menu.shadow),
    .hood_sb(hood.sb),
    .hood_rows(hood.rows),
    .jet_sb(jet_et.sb),
    .jet_value(jet_et.et),
    .jet_sat(jet_et.sat),
    .cand_sb(cand.sb),
    .cand_key(cand.key),
    .cand_item(cand.item),
    .quad_hits(quad_hits)
);
