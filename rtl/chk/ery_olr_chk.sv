// Overlap removal checker

module ery_olr_chk
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input menu_t shadow,
    input sideband_t jet_sb,
    input logic [JET_SORT_K-1:0][JET_W-1:0] jet_item,
    input sideband_t eg_sb,
    input logic [EG_SORT_K-1:0][EG_W-1:0] eg_item,
    input logic [EG_SORT_K-1:0][EG_W-1:0] eg_held,
    input logic req,
    input logic write,
    input logic bank,
    input logic [ETA_W-1:0] row,
    input logic [2:0] word,
    input logic [APB_DATA_W-1:0] wdata,
    input logic [APB_STRB_W-1:0] wstrb,
    input logic ack,
    input logic active_bank,
    input logic ram_write,
    input logic ram_bank,
    input logic [DETA_RAM_ADDR_W-1:0] ram_address,
    input logic [DETA_RAM_W-1:0] ram_row,
    input sideband_t out_sb,
    input jet_t [OUT_JETS-1:0] out_jets,
    input eg_t [OUT_EGS-1:0] out_egs
);

  localparam int BANKS = 2;

  typedef struct packed {
    sideband_t sb;
    jet_t [OUT_JETS-1:0] jets;
    eg_t [OUT_EGS-1:0] egs;
  } result_t;

  menu_t active;
  result_t result_queue[$];
  logic [OLR_DEPTH-1:0] list_delay;
  result_t expected;
  logic expected_valid;
  logic unwritten_entry;

  // Table rows as the RAM was written, and the entries written since the start of the run
  logic [BANKS-1:0][NUM_ROWS-1:0][NUM_ROWS-1:0] written;
  logic [BANKS-1:0][NUM_ROWS-1:0][DETA_RAM_W-1:0] table_rows;

  ery_ram_written_chk #(
      .BANKS(BANKS),
      .ROWS(NUM_ROWS),
      .ROW_BYTES(NUM_ROWS)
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
      .rows(table_rows)
  );

  // E/gamma lists as presented, EG_LIST_WAIT cycles back
  sideband_t [EG_LIST_WAIT:0] eg_sb_past;
  logic [EG_LIST_WAIT:0][EG_SORT_K-1:0][EG_W-1:0] eg_item_past;

  assign eg_sb_past[0]   = eg_sb;
  assign eg_item_past[0] = eg_item;

  if (EG_LIST_WAIT > 0) begin : g_eg_past
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        eg_sb_past[EG_LIST_WAIT:1]   <= '0;
        eg_item_past[EG_LIST_WAIT:1] <= '0;
      end else begin
        eg_sb_past[EG_LIST_WAIT:1]   <= eg_sb_past[EG_LIST_WAIT-1:0];
        eg_item_past[EG_LIST_WAIT:1] <= eg_item_past[EG_LIST_WAIT-1:0];
      end
    end
  end

  function automatic bit qualifies(eg_t eg, menu_t m);
    return eg.valid && (!m.olr_qual_et || eg.et >= m.olr_eg_min_et) && (!m.olr_qual_iso || eg.iso)
        && (!m.olr_qual_hoe || eg.hoe);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= MENU_RESET;
      list_delay <= '0;
      expected_valid <= 1'b0;
      unwritten_entry <= 1'b0;
      result_queue.delete();
    end else begin
      automatic menu_t menu_now = active;
      list_delay <= {list_delay[OLR_DEPTH-2:0], jet_sb.valid};
      unwritten_entry <= 1'b0;

      // Removal of one crossing
      if (jet_sb.valid) begin
        jet_t jets[JET_SORT_K];
        eg_t egs[EG_SORT_K];
        bit jet_hit[JET_SORT_K];
        bit eg_hit[EG_SORT_K];
        result_t result;
        int jet_slot;
        int eg_slot;
        if (jet_sb.menu_switch) begin
          menu_now = shadow;
          active <= shadow;
        end
        for (int j = 0; j < JET_SORT_K; j++) begin
          jets[j] = jet_t'(jet_item[j]);
          jet_hit[j] = 1'b0;
        end
        for (int e = 0; e < EG_SORT_K; e++) begin
          egs[e] = eg_t'(eg_item_past[EG_LIST_WAIT][e]);
          eg_hit[e] = 1'b0;
        end
        for (int e = 0; e < EG_SORT_K; e++) begin
          for (int j = 0; j < JET_SORT_K; j++) begin
            if (menu_now.olr_enable && qualifies(egs[e], menu_now) && jets[j].valid) begin
              logic [DETA2_W-1:0] deta2;
              int dphi;
              deta2 = table_rows[menu_now.olr_bank][egs[e].eta][DETA2_W*jets[j].eta+:DETA2_W];
              dphi  = int'(egs[e].phi) - int'(jets[j].phi);
              dphi  = dphi < 0 ? -dphi : dphi;
              if (!written[menu_now.olr_bank][egs[e].eta][jets[j].eta]) begin
                unwritten_entry <= 1'b1;
              end else if (int'(deta2) + int'(menu_now.dphi2[dphi]) <= int'(menu_now.olr_cut)) begin
                jet_hit[j] = 1'b1;
                eg_hit[e]  = 1'b1;
              end
            end
          end
        end
        result = '0;
        result.sb = jet_sb;
        jet_slot = 0;
        eg_slot = 0;
        for (int j = 0; j < JET_SORT_K; j++) begin
          if (jets[j].valid && !(jet_hit[j] && !menu_now.olr_jet_priority)) begin
            if (jet_slot < OUT_JETS && jet_slot < int'(menu_now.jet_count)) begin
              result.jets[jet_slot] = jets[j];
            end
            jet_slot++;
          end
        end
        for (int e = 0; e < EG_SORT_K; e++) begin
          if (egs[e].valid && !(eg_hit[e] && menu_now.olr_jet_priority)) begin
            if (eg_slot < OUT_EGS && eg_slot < int'(menu_now.eg_count)) begin
              result.egs[eg_slot] = egs[e];
            end
            eg_slot++;
          end
        end
        result_queue.push_back(result);
      end

      // Present the result due in the next cycle
      expected_valid <= 1'b0;
      if (list_delay[OLR_DEPTH-2] && result_queue.size() > 0) begin
        expected <= result_queue.pop_front();
        expected_valid <= 1'b1;
      end
    end
  end

  // The e/gamma list of a crossing arrives EG_LIST_WAIT cycles before its jet list
  a_lists_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_sb.valid == eg_sb_past[EG_LIST_WAIT].valid);

  a_same_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_sb.valid |-> eg_sb_past[EG_LIST_WAIT] == jet_sb);

  // The held list is the one presented with the crossing
  a_held_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_sb.valid |-> eg_held == eg_item_past[EG_LIST_WAIT]);

  // One result per crossing, OLR_DEPTH cycles after the lists
  a_timing :
  assert property (@(posedge clk) disable iff (!rst_n) out_sb.valid == list_delay[OLR_DEPTH-1]);

  a_reference :
  assert property (@(posedge clk) disable iff (!rst_n) out_sb.valid |-> expected_valid);

  a_sideband :
  assert property (@(posedge clk) disable iff (!rst_n) expected_valid |-> out_sb == expected.sb);

  // A jet is removed if and only if a qualifying e/gamma lies within the cut (electron
  // priority), an e/gamma likewise under jet priority, and survivors keep their order
  a_jets :
  assert property (@(posedge clk) disable iff (!rst_n) expected_valid |-> out_jets == expected.jets);

  a_egs :
  assert property (@(posedge clk) disable iff (!rst_n) expected_valid |-> out_egs == expected.egs);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_sb.valid |-> out_jets == '0 && out_egs == '0);

  // Every table entry that decides a pair was written first
  a_written :
  assert property (@(posedge clk) disable iff (!rst_n) !unwritten_entry);

  // The address of a request stays until its ack
  a_address_held :
  assert property (@(posedge clk) disable iff (!rst_n) req && !ack |=> $stable({bank, row}));

  a_active_bank :
  assert property (@(posedge clk) disable iff (!rst_n) active_bank == active.olr_bank);

  // Writes never reach the bank of the active menu, whether or not the matrix reads
  a_no_active_write :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> ram_bank != active.olr_bank);

endmodule

bind ery_olr ery_olr_chk u_olr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .shadow(menu.shadow),
    .jet_sb(jets.sb),
    .jet_item(jets.item),
    .eg_sb(egs.sb),
    .eg_item(egs.item),
    .eg_held(eg_waiting),
    .req(table_access.req),
    .write(table_access.write),
    .bank(table_access.bank),
    .row(table_access.row),
    .word(table_access.word),
    .wdata(table_access.wdata),
    .wstrb(table_access.wstrb),
    .ack(table_access.ack),
    .active_bank(table_access.active_bank),
    .ram_write(u_table.u_ram.en && u_table.u_ram.we),
    .ram_bank(u_table.u_ram.addr[ery_pkg::DETA_RAM_ADDR_W-1]),
    .ram_address(u_table.u_ram.addr),
    .ram_row(u_table.u_ram.wdata),
    .out_sb(objects.sb),
    .out_jets(objects.jets),
    .out_egs(objects.egs)
);
