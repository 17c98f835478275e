// Anomaly score checker

module ery_anomaly_chk
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input menu_t shadow,
    input sideband_t cal_sb,
    input cal_tower_t [ROWS_PER_GROUP-1:0][NUM_COLS-1:0] cal_rows,
    input logic req,
    input logic write,
    input logic bank,
    input logic [GROUP_W-1:0] row,
    input logic [ANOMALY_WORD_W-1:0] word,
    input logic [APB_DATA_W-1:0] wdata,
    input logic [APB_STRB_W-1:0] wstrb,
    input logic ack,
    input logic active_bank,
    input logic network_read,
    input logic ram_write,
    input logic ram_bank,
    input logic [ANOMALY_RAM_ADDR_W-1:0] ram_address,
    input logic [ANOMALY_RAM_W-1:0] ram_row,
    input logic read_enable,
    input logic read_bank,
    input logic [ANOMALY_HIDDEN-1:0][ANOMALY_BIAS_W-1:0] bias,
    input logic [ANOMALY_SHIFT_W-1:0] shift1,
    input logic [ANOMALY_HIDDEN-1:0][ANOMALY_WEIGHT_W-1:0] out_weight,
    input logic [ANOMALY_OFFSET_W-1:0] offset,
    input logic [ANOMALY_SHIFT_W-1:0] shift2,
    input logic [ANOMALY_SCORE_W-1:0] threshold,
    input sideband_t score_sb,
    input anomaly_t score_result
);

  localparam int BANKS = 2;
  localparam int BYTE_W = 8;
  localparam int ROW_BYTES = ANOMALY_RAM_W / BYTE_W;
  localparam int REGIONS = ANOMALY_REGIONS_PER_GROUP;
  localparam int SIDE = ANOMALY_REGION_SIDE;
  localparam int UNIT_WEIGHTS_W = ANOMALY_HIDDEN * ANOMALY_WEIGHT_W;
  localparam int HISTORY = ANOMALY_DEPTH + 1;
  localparam int READ_LAG = 2;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_GROUPS - 1);
  localparam longint REGION_HALF = longint'(1) <<< (ANOMALY_REGION_SHIFT - 1);
  localparam longint REGION_MAX = longint'(ANOMALY_REGION_MAX);
  localparam longint HIDDEN_MAX = (longint'(1) <<< ANOMALY_HIDDEN_W) - 1;
  localparam longint SCORE_MAX = (longint'(1) <<< ANOMALY_SCORE_W) - 1;

  // Cycles from the marker on cal until each copy holds the new menu: the read copies and the
  // bias count from group 0, the others from the last group of the marked crossing
  localparam int READ_COPY_LAG = 2;
  localparam int BIAS_COPY_LAG = 3;
  localparam int SHIFT1_COPY_LAG = 5;
  localparam int OUT_WEIGHT_COPY_LAG = 7;
  localparam int OFFSET_COPY_LAG = 8;
  localparam int SHIFT2_COPY_LAG = 10;
  localparam int THRESHOLD_COPY_LAG = 12;

  typedef struct packed {
    sideband_t sb;
    anomaly_t  result;
  } expected_t;

  // Round half up by 2^shift, after the ReLU
  function automatic longint round_shift(input longint value, input int shift);
    longint positive;
    positive = value < 0 ? 0 : value;
    return shift == 0 ? positive : (positive + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint signed_field(input logic [31:0] value, input int width);
    longint wide;
    wide = longint'(value) & ((longint'(1) << width) - 1);
    return wide >= (longint'(1) << (width - 1)) ? wide - (longint'(1) << width) : wide;
  endfunction

  menu_t active;
  logic read_stage_bank;
  logic crossing_switch;
  longint accumulator[ANOMALY_HIDDEN];
  logic crossing_sat;
  logic unwritten_weight;
  expected_t expected_queue[$];
  expected_t expected;
  logic expected_valid;
  logic [HISTORY-1:0] marker_delay;
  logic [HISTORY-1:0] last_delay;
  logic [HISTORY-1:0] last_marked_delay;
  logic [READ_LAG-1:0] read_delay;

  // Weight rows as the RAM was written, and the bytes written since the start of the run
  logic [BANKS-1:0][NUM_GROUPS-1:0][ROW_BYTES-1:0] written;
  logic [BANKS-1:0][NUM_GROUPS-1:0][ANOMALY_RAM_W-1:0] row_copy;

  ery_ram_written_chk #(
      .BANKS(BANKS),
      .ROWS(NUM_GROUPS),
      .ROW_BYTES(ROW_BYTES)
  ) u_written (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .write(write),
      .bank(bank),
      .row(row),
      .word(word),
      .wdata(wdata),
      .wstrb(wstrb),
      .ram_write(ram_write),
      .ram_address(ram_address),
      .ram_row(ram_row),
      .written(written),
      .rows(row_copy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= MENU_RESET;
      read_stage_bank <= MENU_RESET.anomaly_bank;
      crossing_switch <= 1'b0;
      crossing_sat <= 1'b0;
      unwritten_weight <= 1'b0;
      expected_valid <= 1'b0;
      marker_delay <= '0;
      last_delay <= '0;
      last_marked_delay <= '0;
      read_delay <= '0;
      expected_queue.delete();
    end else begin
      automatic menu_t menu_now = active;
      automatic logic  switch_now = crossing_switch;
      automatic logic  last_now = cal_sb.valid && cal_sb.group == LAST_GROUP;
      unwritten_weight <= 1'b0;

      // Load the bank as the read-stage copy loads, a cycle after the active menu
      read_stage_bank <= active.anomaly_bank;

      // Model each crossing under the menu of its group 0
      if (cal_sb.valid) begin
        longint values[REGIONS];
        logic [ANOMALY_RAM_W-1:0] weights;
        logic sat_now;
        longint totals[ANOMALY_HIDDEN];
        if (cal_sb.group == '0) begin
          switch_now = cal_sb.menu_switch;
          if (cal_sb.menu_switch) begin
            menu_now = shadow;
            active <= shadow;
          end
        end
        crossing_switch <= switch_now;
        sat_now = cal_sb.group != '0 && crossing_sat;
        for (int region = 0; region < REGIONS; region++) begin
          longint total;
          longint value;
          logic   saturated;
          total = 0;
          saturated = 1'b0;
          for (int row_index = 0; row_index < SIDE; row_index++) begin
            for (int col = 0; col < SIDE; col++) begin
              cal_tower_t tower;
              tower = cal_rows[row_index][CORE_COL_FIRST+SIDE*region+col];
              total += longint'(tower.em) + longint'(tower.had);
              saturated |= tower.sat;
            end
          end
          value = (total + REGION_HALF) >>> ANOMALY_REGION_SHIFT;
          values[region] = saturated || value > REGION_MAX ? REGION_MAX : value;
          sat_now |= saturated;
        end
        crossing_sat <= sat_now;
        weights = row_copy[menu_now.anomaly_bank][cal_sb.group];
        if (menu_now.anomaly_enable && !(&written[menu_now.anomaly_bank][cal_sb.group])) begin
          unwritten_weight <= 1'b1;
        end
        for (int unit = 0; unit < ANOMALY_HIDDEN; unit++) begin
          totals[unit] = cal_sb.group == '0 ?
              signed_field(32'(menu_now.anomaly_bias[unit]), ANOMALY_BIAS_W) : accumulator[unit];
          for (int region = 0; region < REGIONS; region++) begin
            totals[unit] += values[region] * signed_field(
                32'(weights[UNIT_WEIGHTS_W*region+ANOMALY_WEIGHT_W*unit+:ANOMALY_WEIGHT_W]),
                ANOMALY_WEIGHT_W
            );
          end
          accumulator[unit] <= totals[unit];
        end

        // Compute both layers after the last group
        if (cal_sb.group == LAST_GROUP) begin
          expected_t entry;
          longint z;
          longint score_ref;
          z = signed_field(32'(menu_now.anomaly_offset), ANOMALY_OFFSET_W);
          for (int unit = 0; unit < ANOMALY_HIDDEN; unit++) begin
            longint hidden;
            hidden = round_shift(totals[unit], int'(menu_now.anomaly_shift1));
            hidden = hidden > HIDDEN_MAX ? HIDDEN_MAX : hidden;
            z += hidden * signed_field(32'(menu_now.anomaly_out_weight[unit]), ANOMALY_WEIGHT_W);
          end
          score_ref = round_shift(z, int'(menu_now.anomaly_shift2));
          score_ref = score_ref > SCORE_MAX ? SCORE_MAX : score_ref;
          entry = '0;
          entry.sb = cal_sb;
          entry.sb.menu_switch = switch_now;
          if (menu_now.anomaly_enable) begin
            entry.result.score = ANOMALY_SCORE_W'(score_ref);
            entry.result.flag  = score_ref >= longint'(menu_now.anomaly_thr);
            entry.result.sat   = sat_now;
          end
          expected_queue.push_back(entry);
        end
      end

      // Delay the markers to the copy stages
      marker_delay <= {
        marker_delay[HISTORY-2:0], cal_sb.valid && cal_sb.group == '0 && cal_sb.menu_switch
      };
      last_delay <= {last_delay[HISTORY-2:0], last_now};
      last_marked_delay <= {last_marked_delay[HISTORY-2:0], last_now && switch_now};
      read_delay <= {read_delay[READ_LAG-2:0], cal_sb.valid && menu_now.anomaly_enable};

      // Pop the reference of the next score
      expected_valid <= 1'b0;
      if (last_delay[ANOMALY_DEPTH-2] && expected_queue.size() > 0) begin
        expected <= expected_queue.pop_front();
        expected_valid <= 1'b1;
      end
    end
  end

  // One score per crossing, ANOMALY_DEPTH cycles after its last group, with its tag
  a_timing :
  assert property (@(posedge clk) disable iff (!rst_n) score_sb.valid == last_delay[ANOMALY_DEPTH-1]);

  a_reference :
  assert property (@(posedge clk) disable iff (!rst_n) score_sb.valid |-> expected_valid);

  a_sideband :
  assert property (@(posedge clk) disable iff (!rst_n) expected_valid |-> score_sb == expected.sb);

  // Score, flag and saturated bit from the reference, all zero for a disabled crossing
  a_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_valid |-> score_result == expected.result)
  else $error("anomaly result %h, reference %h", score_result, expected.result);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !score_sb.valid |-> score_sb == '0 && score_result == '0);

  // Every weight that an enabled crossing reads was written first
  a_written :
  assert property (@(posedge clk) disable iff (!rst_n) !unwritten_weight);

  // The network reads one row for each group of an enabled crossing, READ_LAG cycles after cal
  a_network_read :
  assert property (@(posedge clk) disable iff (!rst_n) network_read == read_delay[READ_LAG-1]);

  // Writes never reach the bank the network reads
  a_no_active_write :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> ram_bank != read_stage_bank);

  a_active_bank :
  assert property (@(posedge clk) disable iff (!rst_n) active_bank == read_stage_bank);

  // The address of a request stays until its ack
  a_address_held :
  assert property (@(posedge clk) disable iff (!rst_n) req && !ack |=> $stable({bank, row}));

  // Menu copies take the shadow fields as the marker passes, and hold them until the next
  a_read_copy_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) marker_delay[READ_COPY_LAG-1]
      |-> read_enable == shadow.anomaly_enable && read_bank == shadow.anomaly_bank);

  a_read_copy_held :
  assert property (@(posedge clk) disable iff (!rst_n) !marker_delay[READ_COPY_LAG-2] |=> $stable(
      {read_enable, read_bank}
  ));

  a_bias_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_delay[BIAS_COPY_LAG-1] |-> bias == shadow.anomaly_bias);

  a_bias_held :
  assert property (@(posedge clk) disable iff (!rst_n) !marker_delay[BIAS_COPY_LAG-2] |=> $stable(
      bias
  ));

  a_shift1_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_marked_delay[SHIFT1_COPY_LAG-1] |-> shift1 == shadow.anomaly_shift1);

  a_shift1_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !last_marked_delay[SHIFT1_COPY_LAG-2] |=> $stable(
      shift1
  ));

  a_out_weight_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_marked_delay[OUT_WEIGHT_COPY_LAG-1] |-> out_weight == shadow.anomaly_out_weight);

  a_out_weight_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !last_marked_delay[OUT_WEIGHT_COPY_LAG-2] |=> $stable(
      out_weight
  ));

  a_offset_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_marked_delay[OFFSET_COPY_LAG-1] |-> offset == shadow.anomaly_offset);

  a_offset_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !last_marked_delay[OFFSET_COPY_LAG-2] |=> $stable(
      offset
  ));

  a_shift2_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_marked_delay[SHIFT2_COPY_LAG-1] |-> shift2 == shadow.anomaly_shift2);

  a_shift2_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !last_marked_delay[SHIFT2_COPY_LAG-2] |=> $stable(
      shift2
  ));

  a_threshold_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_marked_delay[THRESHOLD_COPY_LAG-1] |-> threshold == shadow.anomaly_thr);

  a_threshold_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !last_marked_delay[THRESHOLD_COPY_LAG-2] |=> $stable(
      threshold
  ));

endmodule

bind ery_anomaly ery_anomaly_chk u_anomaly_chk (
    .clk(clk),
    .rst_n(rst_n),
    .shadow(menu.shadow),
    .cal_sb(cal.sb),
    .cal_rows(cal.rows),
    .req(weight_access.req),
    .write(weight_access.write),
    .bank(weight_access.bank),
    .row(weight_access.row),
    .word(weight_access.word),
    .wdata(weight_access.wdata),
    .wstrb(weight_access.wstrb),
    .ack(weight_access.ack),
    .active_bank(weight_access.active_bank),
    .network_read(weight_read),
    .ram_write(u_weights.u_ram.en && u_weights.u_ram.we),
    .ram_bank(u_weights.u_ram.addr[ery_pkg::ANOMALY_RAM_ADDR_W-1]),
    .ram_address(u_weights.u_ram.addr),
    .ram_row(u_weights.u_ram.wdata),
    .read_enable(read_enable),
    .read_bank(read_bank),
    .bias(bias),
    .shift1(shift1),
    .out_weight(out_weight),
    .offset(offset),
    .shift2(shift2),
    .threshold(threshold),
    .score_sb(score.sb),
    .score_result(score.result)
);
