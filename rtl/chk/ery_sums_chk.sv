// Energy sums checker

module ery_sums_chk
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [INSTANCE_W-1:0] instance_id,
    input menu_t shadow,
    input sideband_t cal_sb,
    input cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] cal_rows,
    input sideband_t cand_sb,
    input logic [POSITIONS-1:0][JET_W-1:0] cand_item,
    input sideband_t oot_sb,
    input oot_group_t oot_counts,
    input sideband_t sums_sb,
    input sums_t sums_value,
    input oot_counts_t sums_oot
);

  localparam int CHECK_DEPTH = SUMS_DEPTH;
  localparam real PI = 3.14159265358979323846;

  // Reference coefficient, round half away from zero
  function automatic longint coefficient(input bit sine, input int index);
    real angle;
    real value;
    angle = 2.0 * PI * (real'(index) + 0.5) / real'(RING_PHI);
    value = 32768.0 * (sine ? $sin(angle) : $cos(angle));
    return value < 0.0 ? -longint'($floor(-value + 0.5)) : longint'($floor(value + 0.5));
  endfunction

  // Reference sums of each crossing
  logic [TOWER_ET_W-1:0] tower_thr;
  logic [WSUM_W-1:0] ht_thr;
  longint column_total[CORE_COLS];
  longint et_total;
  bit et_saturated;
  longint ht_total;
  bit ht_saturated;
  sums_t expected_queue[$];
  sideband_t sideband_queue[$];
  sums_t ht_queue[$];
  logic [CHECK_DEPTH-1:0] last_delay;
  sums_t expected;
  sideband_t expected_sb;
  logic output_expected;
  longint oot_flagged;
  longint oot_rejected;
  longint oot_rejected_et;
  oot_counts_t oot_queue[$];
  oot_counts_t oot_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tower_thr <= MENU_RESET.sum_tower_thr;
      ht_thr <= MENU_RESET.ht_thr;
      last_delay <= '0;
      output_expected <= 1'b0;
      expected_queue.delete();
      sideband_queue.delete();
      ht_queue.delete();
      oot_queue.delete();
    end else begin
      automatic logic [TOWER_ET_W-1:0] tower_thr_now = tower_thr;
      automatic logic [WSUM_W-1:0] ht_thr_now = ht_thr;
      last_delay <= {
        last_delay[CHECK_DEPTH-2:0], cal_sb.valid && cal_sb.group == 3'(NUM_GROUPS - 1)
      };

      // Towers
      if (cal_sb.valid) begin
        if (cal_sb.menu_switch) begin
          tower_thr_now = shadow.sum_tower_thr;
          tower_thr <= shadow.sum_tower_thr;
        end
        if (cal_sb.group == '0) begin
          sideband_queue.push_back(cal_sb);
          et_total = 0;
          et_saturated = 0;
          for (int col = 0; col < CORE_COLS; col++) begin
            column_total[col] = 0;
          end
        end
        for (int row = 0; row < ROWS_PER_GROUP; row++) begin
          for (int col = 0; col < CORE_COLS; col++) begin
            cal_tower_t tower;
            longint et;
            tower = cal_rows[row][CORE_COL_FIRST+col];
            et = longint'(tower.em) + longint'(tower.had);
            if (et >= longint'(tower_thr_now)) begin
              et_total += et;
              column_total[col] += et;
              et_saturated |= tower.sat;
            end
          end
        end
        if (cal_sb.group == 3'(NUM_GROUPS - 1)) begin
          sums_t  value;
          longint ax;
          longint ay;
          ax = 0;
          ay = 0;
          for (int col = 0; col < CORE_COLS; col++) begin
            ax += column_total[col] * coefficient(1'b0, CORE_COLS * int'(instance_id) + col);
            ay += column_total[col] * coefficient(1'b1, CORE_COLS * int'(instance_id) + col);
          end
          value = '0;
          value.et = SUM_ET_W'(et_total);
          value.et_sat = et_saturated;
          value.ex = SUM_XY_W'((ax + 64'sd16384) >>> 15);
          value.ex_sat = et_saturated;
          value.ey = SUM_XY_W'((ay + 64'sd16384) >>> 15);
          value.ey_sat = et_saturated;
          expected_queue.push_back(value);
        end
      end

      // Jet candidates
      if (cand_sb.valid) begin
        if (cand_sb.menu_switch) begin
          ht_thr_now = shadow.ht_thr;
          ht_thr <= shadow.ht_thr;
        end
        if (cand_sb.group == '0) begin
          ht_total = 0;
          ht_saturated = 0;
        end
        for (int position = 0; position < POSITIONS; position++) begin
          jet_t jet;
          jet = jet_t'(cand_item[position]);
          if (jet.valid && jet.et >= ht_thr_now) begin
            ht_total += longint'(jet.et);
            ht_saturated |= jet.sat;
          end
        end
        if (cand_sb.group == 3'(NUM_GROUPS - 1)) begin
          sums_t value;
          value = '0;
          value.ht = SUM_HT_W'(ht_total);
          value.ht_sat = ht_saturated;
          ht_queue.push_back(value);
        end
      end

      // Out-of-time totals of the crossing
      if (oot_sb.valid) begin
        if (oot_sb.group == '0) begin
          oot_flagged = 0;
          oot_rejected = 0;
          oot_rejected_et = 0;
        end
        oot_flagged += longint'(oot_counts.flagged);
        oot_rejected += longint'(oot_counts.rejected);
        oot_rejected_et += longint'(oot_counts.rejected_et);
        if (oot_sb.group == 3'(NUM_GROUPS - 1)) begin
          oot_counts_t value;
          value.flagged = OOT_COUNT_W'(oot_flagged);
          value.rejected = OOT_COUNT_W'(oot_rejected);
          value.rejected_et = OOT_ET_W'(oot_rejected_et);
          oot_queue.push_back(value);
        end
      end

      // Reference of the crossing that leaves in the next cycle
      output_expected <= 1'b0;
      if (last_delay[SUMS_DEPTH-2]) begin
        if (expected_queue.size() > 0 && sideband_queue.size() > 0 && ht_queue.size() > 0
            && oot_queue.size() > 0) begin
          expected <= expected_queue[0];
          expected.ht <= ht_queue[0].ht;
          expected.ht_sat <= ht_queue[0].ht_sat;
          expected_sb <= sideband_queue[0];
          oot_expected <= oot_queue[0];
          void'(oot_queue.pop_front());
          void'(expected_queue.pop_front());
          void'(ht_queue.pop_front());
          void'(sideband_queue.pop_front());
          output_expected <= 1'b1;
        end
      end
    end
  end

  // Exactly one result per crossing, SUMS_DEPTH cycles after the last group
  a_timing :
  assert property (@(posedge clk) disable iff (!rst_n) sums_sb.valid == last_delay[SUMS_DEPTH-1]);

  // Every result has a reference
  a_reference :
  assert property (@(posedge clk) disable iff (!rst_n) sums_sb.valid |-> output_expected);

  a_values :
  assert property (@(posedge clk) disable iff (!rst_n) output_expected |-> sums_value == expected);

  a_oot_totals :
  assert property (@(posedge clk) disable iff (!rst_n) output_expected |-> sums_oot == oot_expected)
  else $error("out-of-time totals differ from the sum of the crossing's group counts");

  a_sideband :
  assert property (@(posedge clk) disable iff (!rst_n) output_expected |-> sums_sb == expected_sb);

  // Nothing on the interface between results
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sums_sb.valid |-> sums_value == '0 && sums_sb == '0 && sums_oot == '0);

  a_saturation :
  assert property (@(posedge clk) disable iff (!rst_n)
    sums_sb.valid |-> sums_value.ex_sat == sums_value.et_sat
                   && sums_value.ey_sat == sums_value.et_sat);

endmodule

bind ery_sums ery_sums_chk u_sums_chk (
    .clk(clk),
    .rst_n(rst_n),
    .instance_id(instance_id),
    .shadow(menu.shadow),
    .cal_sb(cal.sb),
    .cal_rows(cal.rows),
    .cand_sb(jets.sb),
    .cand_item(jets.item),
    .oot_sb(oot.sb),
    .oot_counts(oot.counts),
    .sums_sb(sums.sb),
    .sums_value(sums.sums),
    .sums_oot(sums.oot)
);
