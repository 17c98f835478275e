// Readout register file

module ery_ro_regfile
  import ery_pkg::*;
  import ery_regs_pkg::*;
#(
    localparam int BUSY_THR_W  = $clog2(DERAND_EVENTS + 1),
    localparam int SPY_INDEX_W = $clog2(SPY_WORDS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [INSTANCE_W-1:0] instance_id,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Link receiver settings, commands and status
    output logic [       BCID_W-1:0] orbit_length,
    output logic [ALIGN_DELAY_W-1:0] align_delay,
    output logic [    NUM_LINKS-1:0] link_enable,
    output logic                     resync,
    output logic                     realign,
    output logic                     menu_armed,
    input  logic                     menu_marker_sent,
    input  logic                     phase_locked,
    input  logic                     bcid_locked,
    input  logic [    NUM_LINKS-1:0] link_locked,

    // Menu switch
    output menu_t        shadow,
    input  logic         switch_done,
    input  logic  [15:0] active_menu_id,

    // Readout settings and status
    output logic [L1_LATENCY_W-1:0] l1_latency,
    output logic [  BUSY_THR_W-1:0] busy_threshold,
    output logic                    counter_clear,
    input  logic                    busy,

    // Counters
    input logic [LINK_ERR_KINDS-1:0][NUM_LINKS-1:0][LINK_COUNTER_W-1:0] link_err_count,
    input logic [     COUNTER_W-1:0]                                    strobe_err_count,
    input logic [     COUNTER_W-1:0]                                    bc0_err_count,
    input logic [     COUNTER_W-1:0]                                    l1a_count,
    input logic [     COUNTER_W-1:0]                                    l1a_dropped_count,
    input logic [     COUNTER_W-1:0]                                    event_count,
    input logic [     COUNTER_W-1:0]                                    busy_cycle_count,
    input logic [     COUNTER_W-1:0]                                    oot_rejected_count,
    input logic [     COUNTER_W-1:0]                                    merge_low_absent_count,
    input logic [     COUNTER_W-1:0]                                    merge_high_absent_count,
    input logic [     COUNTER_W-1:0]                                    anomaly_count,

    // Tower spy
    output logic [     BCID_W-1:0] spy_bcid,
    output logic                   spy_arm,
    input  logic                   spy_armed,
    input  logic                   spy_done,
    output logic                   spy_rd_req,
    output logic [SPY_INDEX_W-1:0] spy_rd_index,
    input  logic                   spy_rd_valid,
    input  logic [ APB_DATA_W-1:0] spy_rd_data,

    // Delta-eta table and anomaly weight RAM
    ery_ram_access_if.regs table_access,
    ery_ram_access_if.regs weight_access
);

  localparam int WORD_LSB = 2;
  localparam int CAL_STRIDE = 8;
  localparam int CAL_HAD_BIT = 2;
  localparam int CAL_ROW_LSB = $clog2(CAL_STRIDE);
  localparam int CAL_SPAN_LSB = $clog2(NUM_ROWS * CAL_STRIDE);
  localparam int DPHI_WORDS = CORE_COLS / 4;
  localparam int DPHI_SPAN_LSB = $clog2(DPHI_WORDS * 4);
  localparam int LRJ_DETA_WORDS = LRJ_DETA_ENTRIES / 4;
  localparam int LRJ_DETA_SPAN_LSB = $clog2(LRJ_DETA_WORDS * 4);
  localparam int HOT_SPAN_LSB = $clog2(NUM_COLS * 4);
  localparam int LINK_ERR_KIND_LSB = $clog2(REG_LINK_ERR_KIND_STRIDE);
  localparam int DETA_SPAN_LSB = $clog2(2 * REG_DETA_BANK_STRIDE);
  localparam int DETA_BANK_BIT = $clog2(REG_DETA_BANK_STRIDE);
  localparam int DETA_ROW_LSB = WORD_LSB + DETA_WORD_W;
  localparam int SPY_SPAN_LSB = SPY_INDEX_W + WORD_LSB;
  localparam int CAL_OFFSET_W = OFFSET_W;
  localparam int CTRL_BITS = CTRL_SPY_ARM + 1;
  localparam int LRJ_MERGE_ENABLE = 0;
  localparam int BIAS_SPAN = 4 * ANOMALY_HIDDEN;
  localparam int BIAS_INDEX_W = $clog2(ANOMALY_HIDDEN);
  localparam int OUT_WORDS = ANOMALY_HIDDEN / 4;
  localparam int OUT_SPAN_LSB = $clog2(OUT_WORDS * 4);
  localparam int WEIGHT_ROW_LSB = $clog2(REG_ANOMALY_W_ROW_STRIDE);
  localparam int WEIGHT_BANK_BIT = $clog2(REG_ANOMALY_W_BANK_STRIDE);
  localparam int WEIGHT_SPAN_LSB = WEIGHT_BANK_BIT + 1;
  localparam int REQUEST_ROW_W = ETA_W > GROUP_W ? ETA_W : GROUP_W;
  localparam int REQUEST_WORD_W = DETA_WORD_W > ANOMALY_WORD_W ? DETA_WORD_W : ANOMALY_WORD_W;

  logic [APB_ADDR_W-1:0] addr;
  logic switch_busy;
  logic menu_in_flight;

  // Decode results
  logic mapped;
  logic writable;
  logic legal;
  logic menu_hit;
  logic dphi_hit;
  logic lrj_deta_hit;
  logic cal_hit;
  logic hot_hit;
  logic link_err_hit;
  logic table_hit;
  logic spy_hit;
  logic bias_hit;
  logic out_hit;
  logic weight_hit;
  logic refused;
  logic [APB_DATA_W-1:0] read_value;
  logic [APB_DATA_W-1:0] status;
  logic [APB_ADDR_W-1:0] link_err_offset;
  logic [LINK_ERR_KIND_LSB-1:0] link_err_link_field;
  logic [APB_ADDR_W-LINK_ERR_KIND_LSB-1:0] link_err_kind_field;
  logic [DPHI_SPAN_LSB-WORD_LSB-1:0] dphi_word;
  logic [LRJ_DETA_SPAN_LSB-WORD_LSB-1:0] lrj_deta_word;
  logic [ETA_W-1:0] cal_row;
  logic cal_had;
  localparam int HOT_INDEX_W = $clog2(NUM_COLS);
  localparam int LINK_ERR_KIND_INDEX_W = $clog2(LINK_ERR_KINDS);
  localparam int LINK_INDEX_W = $clog2(NUM_LINKS);

  logic [HOT_INDEX_W-1:0] hot_index;
  logic [LINK_ERR_KIND_INDEX_W-1:0] link_err_kind_index;
  logic [LINK_INDEX_W-1:0] link_err_link_index;
  logic [HOT_SPAN_LSB-WORD_LSB-1:0] hot_col;
  logic [SPY_INDEX_W-1:0] spy_index;
  logic [APB_ADDR_W-1:0] bias_offset;
  logic [BIAS_INDEX_W-1:0] bias_index;
  logic [OUT_SPAN_LSB-WORD_LSB-1:0] out_word;
  logic ram_hit;
  logic ram_bank_in_use;
  logic window_bank;
  logic [REQUEST_ROW_W-1:0] window_row;
  logic [REQUEST_WORD_W-1:0] window_word;

  // Transfer state
  logic spy_wait;
  logic spy_finish;
  logic [CTRL_BITS-1:0] command;
  logic [CTRL_BITS-1:0] command_now;

  // RAM request, one at a time for both RAMs
  logic table_req;
  logic weight_req;
  logic request_write;
  logic request_bank;
  logic [REQUEST_ROW_W-1:0] request_row;
  logic [REQUEST_WORD_W-1:0] request_word;
  logic [APB_DATA_W-1:0] request_wdata;
  logic [APB_STRB_W-1:0] request_wstrb;
  logic ram_ack;
  logic [APB_DATA_W-1:0] ram_rdata;

  ery_apb_req_if request ();

  ery_apb_port u_port (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .request(request)
  );

  assign addr = request.addr;
  assign switch_busy = menu_armed || menu_in_flight;

  // Decode the windows
  assign dphi_hit = addr[APB_ADDR_W-1:DPHI_SPAN_LSB] == REG_DPHI_BASE[APB_ADDR_W-1:DPHI_SPAN_LSB];
  assign dphi_word = addr[DPHI_SPAN_LSB-1:WORD_LSB];
  assign lrj_deta_hit = addr[APB_ADDR_W-1:LRJ_DETA_SPAN_LSB]
                     == REG_LRJ_DETA_BASE[APB_ADDR_W-1:LRJ_DETA_SPAN_LSB];
  assign lrj_deta_word = addr[LRJ_DETA_SPAN_LSB-1:WORD_LSB];
  assign cal_hit = addr[APB_ADDR_W-1:CAL_SPAN_LSB] == REG_CAL_BASE[APB_ADDR_W-1:CAL_SPAN_LSB];
  assign cal_row = addr[CAL_SPAN_LSB-1:CAL_ROW_LSB];
  assign cal_had = addr[CAL_HAD_BIT];
  // Index the hot mask and the link counters directly, so the read is a balanced mux
  // A loop of compares here becomes a priority chain of every column and counter, which
  // synthesis of the whole block could not close at the port budget of paddr.
  assign hot_index = hot_col[HOT_INDEX_W-1:0];
  assign link_err_kind_index = link_err_kind_field[LINK_ERR_KIND_INDEX_W-1:0];
  assign link_err_link_index = link_err_link_field[LINK_INDEX_W-1:0];

  assign hot_col = addr[HOT_SPAN_LSB-1:WORD_LSB];
  assign hot_hit = addr[APB_ADDR_W-1:HOT_SPAN_LSB] == REG_HOT_MASK_BASE[APB_ADDR_W-1:HOT_SPAN_LSB]
                && hot_col < ($bits(
      hot_col
  ))'(NUM_COLS);
  assign link_err_offset = addr - REG_LINK_ERR_BASE;
  assign link_err_kind_field = link_err_offset[APB_ADDR_W-1:LINK_ERR_KIND_LSB];
  assign link_err_link_field = link_err_offset[LINK_ERR_KIND_LSB-1:0] >> WORD_LSB;
  assign link_err_hit = addr >= REG_LINK_ERR_BASE && link_err_kind_field < ($bits(
      link_err_kind_field
  ))'(LINK_ERR_KINDS) && link_err_link_field < ($bits(
      link_err_link_field
  ))'(NUM_LINKS);
  assign table_hit = addr[APB_ADDR_W-1:DETA_SPAN_LSB] == REG_DETA_BASE[APB_ADDR_W-1:DETA_SPAN_LSB];
  assign spy_index = addr[SPY_SPAN_LSB-1:WORD_LSB];
  assign spy_hit = addr[APB_ADDR_W-1:SPY_SPAN_LSB] == REG_SPY_BASE[APB_ADDR_W-1:SPY_SPAN_LSB]
                && spy_index < SPY_INDEX_W'(SPY_WORDS);

  // The bias window starts off a power-of-two boundary, so it is found by its offset
  assign bias_offset = addr - REG_ANOMALY_BIAS_BASE;
  assign bias_hit = bias_offset < APB_ADDR_W'(BIAS_SPAN);
  assign bias_index = bias_offset[WORD_LSB+:BIAS_INDEX_W];
  assign out_hit = addr[APB_ADDR_W-1:OUT_SPAN_LSB] == REG_ANOMALY_OUT_BASE[APB_ADDR_W-1:OUT_SPAN_LSB];
  assign out_word = addr[OUT_SPAN_LSB-1:WORD_LSB];
  assign weight_hit = addr[APB_ADDR_W-1:WEIGHT_SPAN_LSB]
                   == REG_ANOMALY_W_BASE[APB_ADDR_W-1:WEIGHT_SPAN_LSB];

  // Decode the RAM windows, which take byte strobes and refuse writes to a bank in use
  always_comb begin
    ram_hit = 1'b0;
    ram_bank_in_use = 1'b0;
    window_bank = 1'b0;
    window_row = '0;
    window_word = '0;
    if (table_hit) begin
      ram_hit = 1'b1;
      window_bank = addr[DETA_BANK_BIT];
      window_row = REQUEST_ROW_W'(addr[DETA_BANK_BIT-1:DETA_ROW_LSB]);
      window_word = REQUEST_WORD_W'(addr[DETA_ROW_LSB-1:WORD_LSB]);
      ram_bank_in_use = window_bank == table_access.active_bank
                     || (switch_busy && window_bank == shadow.olr_bank);
    end
    if (weight_hit) begin
      ram_hit = 1'b1;
      window_bank = addr[WEIGHT_BANK_BIT];
      window_row = REQUEST_ROW_W'(addr[WEIGHT_BANK_BIT-1:WEIGHT_ROW_LSB]);
      window_word = REQUEST_WORD_W'(addr[WEIGHT_ROW_LSB-1:WORD_LSB]);
      ram_bank_in_use = window_bank == weight_access.active_bank
                     || (switch_busy && window_bank == shadow.anomaly_bank);
    end
  end

  // Assemble the status word
  always_comb begin
    status = '0;
    status[STATUS_PHASE_LOCKED] = phase_locked;
    status[STATUS_BCID_LOCKED] = bcid_locked;
    status[STATUS_MENU_ARMED] = menu_armed;
    status[STATUS_MENU_IN_FLIGHT] = menu_in_flight;
    status[STATUS_SPY_ARMED] = spy_armed;
    status[STATUS_SPY_DONE] = spy_done;
    status[STATUS_BUSY] = busy;
  end

  // Decode the register and its read value
  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    legal = 1'b1;
    menu_hit = 1'b0;
    read_value = '0;
    case (addr)
      REG_IDENT: read_value = IDENT_VALUE;
      REG_VERSION: read_value = VERSION_VALUE;
      REG_CTRL: writable = 1'b1;
      REG_STATUS: read_value = status;
      REG_INSTANCE: read_value = APB_DATA_W'(instance_id);
      REG_ORBIT_LENGTH: begin
        writable = 1'b1;
        legal = request.wdata[BCID_W-1:0] >= BCID_W'(ORBIT_LENGTH_MIN);
        read_value = APB_DATA_W'(orbit_length);
      end
      REG_ALIGN_DELAY: begin
        writable = 1'b1;
        legal = request.wdata[ALIGN_DELAY_W-1:0] >= ALIGN_DELAY_W'(ALIGN_DELAY_MIN);
        read_value = APB_DATA_W'(align_delay);
      end
      REG_LINK_ENABLE: begin
        writable   = 1'b1;
        read_value = APB_DATA_W'(link_enable);
      end
      REG_LINK_LOCKED: read_value = APB_DATA_W'(link_locked);
      REG_L1_LATENCY: begin
        writable = 1'b1;
        legal = request.wdata[L1_LATENCY_W-1:0] >= L1_LATENCY_W'(L1_LATENCY_MIN)
             && request.wdata[L1_LATENCY_W-1:0] <= L1_LATENCY_W'(L1_LATENCY_MAX);
        read_value = APB_DATA_W'(l1_latency);
      end
      REG_BUSY_THRESHOLD: begin
        writable = 1'b1;
        legal = request.wdata[BUSY_THR_W-1:0] <= BUSY_THR_W'(DERAND_EVENTS);
        read_value = APB_DATA_W'(busy_threshold);
      end
      REG_SPY_BCID: begin
        writable   = 1'b1;
        read_value = APB_DATA_W'(spy_bcid);
      end
      REG_ACTIVE_MENU_ID: read_value = APB_DATA_W'(active_menu_id);
      REG_L1A_COUNT: read_value = l1a_count;
      REG_EVENT_COUNT: read_value = event_count;
      REG_BUSY_CYCLES: read_value = busy_cycle_count;
      REG_L1A_DROPPED: read_value = l1a_dropped_count;
      REG_STROBE_ERRORS: read_value = strobe_err_count;
      REG_BC0_ERRORS: read_value = bc0_err_count;
      REG_OOT_REJECTED: read_value = oot_rejected_count;
      REG_MERGE_LOW_ABSENT: read_value = merge_low_absent_count;
      REG_MERGE_HIGH_ABSENT: read_value = merge_high_absent_count;
      REG_ANOMALY_COUNT: read_value = anomaly_count;
      REG_MENU_ID: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.menu_id);
      end
      REG_JET_CFG: begin
        menu_hit = 1'b1;
        read_value[JET_CFG_SIZE_LSB+:SIZE_CODE_W] = shadow.jet_size;
        read_value[JET_CFG_PU_ENABLE] = shadow.pu_enable;
      end
      REG_JET_SEED_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.jet_seed_thr);
      end
      REG_JET_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.jet_thr);
      end
      REG_PU_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.pu_thr);
      end
      REG_EG_SEED_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.eg_seed_thr);
      end
      REG_EG_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.eg_thr);
      end
      REG_EG_CUTS: begin
        menu_hit = 1'b1;
        read_value[EG_CUTS_HOE_LSB+:EG_CUT_W] = shadow.eg_hoe_cut;
        read_value[EG_CUTS_ISO_LSB+:EG_CUT_W] = shadow.eg_iso_cut;
      end
      REG_OLR_CFG: begin
        menu_hit = 1'b1;
        read_value[OLR_CFG_ENABLE] = shadow.olr_enable;
        read_value[OLR_CFG_JET_PRIORITY] = shadow.olr_jet_priority;
        read_value[OLR_CFG_QUAL_ET] = shadow.olr_qual_et;
        read_value[OLR_CFG_QUAL_ISO] = shadow.olr_qual_iso;
        read_value[OLR_CFG_QUAL_HOE] = shadow.olr_qual_hoe;
        read_value[OLR_CFG_BANK] = shadow.olr_bank;
      end
      REG_OLR_CUT: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.olr_cut);
      end
      REG_OLR_EG_MIN_ET: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.olr_eg_min_et);
      end
      REG_OBJ_COUNTS: begin
        menu_hit = 1'b1;
        legal = request.wdata[OBJ_COUNTS_JETS_LSB+:OBJ_COUNT_W] <= OBJ_COUNT_W'(OUT_JETS)
             && request.wdata[OBJ_COUNTS_EGS_LSB+:OBJ_COUNT_W] <= OBJ_COUNT_W'(OUT_EGS)
             && request.wdata[OBJ_COUNTS_TAUS_LSB+:OBJ_COUNT_W] <= OBJ_COUNT_W'(OUT_TAUS)
             && request.wdata[OBJ_COUNTS_LRJETS_LSB+:OBJ_COUNT_W] <= OBJ_COUNT_W'(OUT_LRJETS);
        read_value[OBJ_COUNTS_JETS_LSB+:OBJ_COUNT_W] = shadow.jet_count;
        read_value[OBJ_COUNTS_EGS_LSB+:OBJ_COUNT_W] = shadow.eg_count;
        read_value[OBJ_COUNTS_TAUS_LSB+:OBJ_COUNT_W] = shadow.tau_count;
        read_value[OBJ_COUNTS_LRJETS_LSB+:OBJ_COUNT_W] = shadow.lrj_count;
      end
      REG_SUM_TOWER_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.sum_tower_thr);
      end
      REG_HT_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.ht_thr);
      end
      REG_TAU_CFG: begin
        menu_hit = 1'b1;
        legal = request.wdata[TAU_CFG_CONE_LSB+:SIZE_CODE_W] >= TAU_CONE_MIN;
        read_value[TAU_CFG_CONE_LSB+:SIZE_CODE_W] = shadow.tau_cone;
        read_value[TAU_CFG_PU_ENABLE] = shadow.tau_pu_enable;
        read_value[TAU_CFG_ISO_ONLY] = shadow.tau_iso_only;
      end
      REG_TAU_SEED_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.tau_seed_thr);
      end
      REG_TAU_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.tau_thr);
      end
      REG_TAU_ISO: begin
        menu_hit = 1'b1;
        read_value[TAU_ISO_CUT_LSB+:TAU_CUT_W] = shadow.tau_iso_cut;
        read_value[TAU_ISO_SHIFT_LSB+:TAU_SHIFT_W] = shadow.tau_iso_shift;
      end
      REG_LRJ_SUBJET_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.lrj_subjet_thr);
      end
      REG_LRJ_SEED_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.lrj_seed_thr);
      end
      REG_LRJ_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.lrj_thr);
      end
      REG_LRJ_CUT: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.lrj_cut);
      end
      REG_OOT_CFG: begin
        menu_hit = 1'b1;
        legal = request.wdata[OOT_CFG_MODE_LSB+:OOT_MODE_W] <= OOT_MODE_W'(OOT_ALL);
        read_value[OOT_CFG_MODE_LSB+:OOT_MODE_W] = shadow.oot_mode;
      end
      REG_OOT_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.oot_thr);
      end
      REG_LRJ_MERGE: begin
        menu_hit = 1'b1;
        read_value[LRJ_MERGE_ENABLE] = shadow.lrj_merge;
      end
      REG_ANOMALY_CFG: begin
        menu_hit = 1'b1;
        read_value[ANOMALY_CFG_ENABLE] = shadow.anomaly_enable;
        read_value[ANOMALY_CFG_BANK] = shadow.anomaly_bank;
        read_value[ANOMALY_CFG_SHIFT1_LSB+:ANOMALY_SHIFT_W] = shadow.anomaly_shift1;
        read_value[ANOMALY_CFG_SHIFT2_LSB+:ANOMALY_SHIFT_W] = shadow.anomaly_shift2;
      end
      REG_ANOMALY_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.anomaly_thr);
      end
      REG_ANOMALY_OFFSET: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.anomaly_offset);
      end
      default: begin
        mapped = 1'b0;
        if (dphi_hit) begin
          mapped   = 1'b1;
          menu_hit = 1'b1;
          for (int lane = 0; lane < 4; lane++) begin
            read_value[DPHI2_W*lane+:DPHI2_W] = shadow.dphi2[4*dphi_word+lane];
          end
        end
        if (lrj_deta_hit) begin
          mapped   = 1'b1;
          menu_hit = 1'b1;
          for (int lane = 0; lane < 4; lane++) begin
            read_value[DETA2_W*lane+:DETA2_W] = shadow.lrj_deta2[4*lrj_deta_word+lane];
          end
        end
        if (cal_hit) begin
          mapped   = 1'b1;
          menu_hit = 1'b1;
          if (cal_had) begin
            read_value[CAL_GAIN_LSB+:GAIN_W] = shadow.cal[cal_row].had_gain;
            read_value[CAL_OFFSET_LSB+:CAL_OFFSET_W] = shadow.cal[cal_row].had_offset;
          end else begin
            read_value[CAL_GAIN_LSB+:GAIN_W] = shadow.cal[cal_row].em_gain;
            read_value[CAL_OFFSET_LSB+:CAL_OFFSET_W] = shadow.cal[cal_row].em_offset;
          end
        end
        if (hot_hit) begin
          mapped   = 1'b1;
          menu_hit = 1'b1;
          read_value = APB_DATA_W'(shadow.hot_mask[hot_index]);
        end
        if (link_err_hit) begin
          mapped = 1'b1;
          read_value = APB_DATA_W'(link_err_count[link_err_kind_index][link_err_link_index]);
        end
        if (table_hit) begin
          mapped   = 1'b1;
          writable = 1'b1;
        end
        if (spy_hit) begin
          mapped = 1'b1;
        end
        if (bias_hit) begin
          mapped = 1'b1;
          menu_hit = 1'b1;
          read_value = APB_DATA_W'(shadow.anomaly_bias[bias_index]);
        end
        if (out_hit) begin
          mapped = 1'b1;
          menu_hit = 1'b1;
          for (int lane = 0; lane < 4; lane++) begin
            read_value[ANOMALY_WEIGHT_W*lane+:ANOMALY_WEIGHT_W] =
                shadow.anomaly_out_weight[4*out_word+lane];
          end
        end
        if (weight_hit) begin
          mapped   = 1'b1;
          writable = 1'b1;
        end
      end
    endcase
    if (menu_hit) begin
      writable = 1'b1;
    end
  end

  // Refuse the transfer
  always_comb begin
    refused = !mapped;
    if (request.write) begin
      if (!writable || !legal) begin
        refused = 1'b1;
      end
      if (menu_hit && switch_busy) begin
        refused = 1'b1;
      end
      if (addr == REG_CTRL && request.wdata[CTRL_MENU_ARM] && switch_busy) begin
        refused = 1'b1;
      end
      if (ram_bank_in_use) begin
        refused = 1'b1;
      end
    end else if (spy_hit && spy_armed) begin
      refused = 1'b1;
    end
  end

  // Hold the transfer for a RAM access or a spy read
  assign ram_ack = (table_req && table_access.ack) || (weight_req && weight_access.ack);
  assign ram_rdata = table_req ? table_access.rdata : weight_access.rdata;
  assign spy_finish = spy_wait && spy_rd_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_req     <= 1'b0;
      weight_req    <= 1'b0;
      request_write <= 1'b0;
      request_bank  <= 1'b0;
      request_row   <= '0;
      request_word  <= '0;
      request_wdata <= '0;
      request_wstrb <= '0;
      spy_rd_req    <= 1'b0;
      spy_rd_index  <= '0;
      spy_wait      <= 1'b0;
    end else begin
      spy_rd_req <= 1'b0;

      // Start in the setup phase
      if (request.accept && ram_hit) begin
        table_req     <= table_hit;
        weight_req    <= weight_hit;
        request_write <= request.write;
        request_bank  <= window_bank;
        request_row   <= window_row;
        request_word  <= window_word;
        request_wdata <= request.wdata;
        request_wstrb <= request.write ? request.strb : '0;
      end else if (request.accept && spy_hit && spy_done) begin
        spy_rd_req   <= 1'b1;
        spy_rd_index <= spy_index;
        spy_wait     <= 1'b1;
      end

      // Finish a RAM access
      if (ram_ack) begin
        table_req  <= 1'b0;
        weight_req <= 1'b0;
      end

      // Finish a spy read
      if (spy_finish) begin
        spy_wait <= 1'b0;
      end
    end
  end

  // Answer the port
  assign request.refused = refused;
  assign request.byte_writes = ram_hit;
  assign request.rdata = read_value;
  assign request.hold = ram_hit || (spy_hit && spy_done);
  assign request.done = ram_ack || spy_finish;
  assign request.done_rdata = spy_finish ? spy_rd_data : request_write ? '0 : ram_rdata;

  // Drive both RAMs from the one request
  assign table_access.req = table_req;
  assign table_access.write = request_write;
  assign table_access.bank = request_bank;
  assign table_access.row = request_row[ETA_W-1:0];
  assign table_access.word = request_word[DETA_WORD_W-1:0];
  assign table_access.wdata = request_wdata;
  assign table_access.wstrb = request_wstrb;
  assign weight_access.req = weight_req;
  assign weight_access.write = request_write;
  assign weight_access.bank = request_bank;
  assign weight_access.row = request_row[GROUP_W-1:0];
  assign weight_access.word = request_word[ANOMALY_WORD_W-1:0];
  assign weight_access.wdata = request_wdata;
  assign weight_access.wstrb = request_wstrb;

  // Hold the settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orbit_length   <= BCID_W'(ORBIT_LENGTH_RESET);
      align_delay    <= ALIGN_DELAY_W'(ALIGN_DELAY_RESET);
      link_enable    <= '1;
      l1_latency     <= L1_LATENCY_W'(L1_LATENCY_RESET);
      busy_threshold <= BUSY_THR_W'(BUSY_THRESHOLD_RESET);
      spy_bcid       <= '0;
    end else if (request.commit) begin
      case (addr)
        REG_ORBIT_LENGTH: orbit_length <= request.wdata[BCID_W-1:0];
        REG_ALIGN_DELAY: align_delay <= request.wdata[ALIGN_DELAY_W-1:0];
        REG_LINK_ENABLE: link_enable <= request.wdata[NUM_LINKS-1:0];
        REG_L1_LATENCY: l1_latency <= request.wdata[L1_LATENCY_W-1:0];
        REG_BUSY_THRESHOLD: busy_threshold <= request.wdata[BUSY_THR_W-1:0];
        REG_SPY_BCID: spy_bcid <= request.wdata[BCID_W-1:0];
        default: ;
      endcase
    end
  end

  // Hold the shadow menu
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= MENU_RESET;
    end else if (request.commit) begin
      case (addr)
        REG_MENU_ID:        shadow.menu_id <= request.wdata[15:0];
        REG_JET_CFG: begin
          shadow.jet_size  <= request.wdata[JET_CFG_SIZE_LSB+:SIZE_CODE_W];
          shadow.pu_enable <= request.wdata[JET_CFG_PU_ENABLE];
        end
        REG_JET_SEED_THR:   shadow.jet_seed_thr <= request.wdata[TOWER_ET_W-1:0];
        REG_JET_THR:        shadow.jet_thr <= request.wdata[WSUM_W-1:0];
        REG_PU_THR:         shadow.pu_thr <= request.wdata[TOWER_ET_W-1:0];
        REG_EG_SEED_THR:    shadow.eg_seed_thr <= request.wdata[CAL_ET_W-1:0];
        REG_EG_THR:         shadow.eg_thr <= request.wdata[EG_ET_W-1:0];
        REG_EG_CUTS: begin
          shadow.eg_hoe_cut <= request.wdata[EG_CUTS_HOE_LSB+:EG_CUT_W];
          shadow.eg_iso_cut <= request.wdata[EG_CUTS_ISO_LSB+:EG_CUT_W];
        end
        REG_OLR_CFG: begin
          shadow.olr_enable       <= request.wdata[OLR_CFG_ENABLE];
          shadow.olr_jet_priority <= request.wdata[OLR_CFG_JET_PRIORITY];
          shadow.olr_qual_et      <= request.wdata[OLR_CFG_QUAL_ET];
          shadow.olr_qual_iso     <= request.wdata[OLR_CFG_QUAL_ISO];
          shadow.olr_qual_hoe     <= request.wdata[OLR_CFG_QUAL_HOE];
          shadow.olr_bank         <= request.wdata[OLR_CFG_BANK];
        end
        REG_OLR_CUT:        shadow.olr_cut <= request.wdata[DR2_W-1:0];
        REG_OLR_EG_MIN_ET:  shadow.olr_eg_min_et <= request.wdata[EG_ET_W-1:0];
        REG_OBJ_COUNTS: begin
          shadow.jet_count <= request.wdata[OBJ_COUNTS_JETS_LSB+:OBJ_COUNT_W];
          shadow.eg_count  <= request.wdata[OBJ_COUNTS_EGS_LSB+:OBJ_COUNT_W];
          shadow.tau_count <= request.wdata[OBJ_COUNTS_TAUS_LSB+:OBJ_COUNT_W];
          shadow.lrj_count <= request.wdata[OBJ_COUNTS_LRJETS_LSB+:OBJ_COUNT_W];
        end
        REG_SUM_TOWER_THR:  shadow.sum_tower_thr <= request.wdata[TOWER_ET_W-1:0];
        REG_HT_THR:         shadow.ht_thr <= request.wdata[WSUM_W-1:0];
        REG_TAU_CFG: begin
          shadow.tau_cone      <= request.wdata[TAU_CFG_CONE_LSB+:SIZE_CODE_W];
          shadow.tau_pu_enable <= request.wdata[TAU_CFG_PU_ENABLE];
          shadow.tau_iso_only  <= request.wdata[TAU_CFG_ISO_ONLY];
        end
        REG_TAU_SEED_THR:   shadow.tau_seed_thr <= request.wdata[TOWER_ET_W-1:0];
        REG_TAU_THR:        shadow.tau_thr <= request.wdata[TAU_ET_W-1:0];
        REG_TAU_ISO: begin
          shadow.tau_iso_cut   <= request.wdata[TAU_ISO_CUT_LSB+:TAU_CUT_W];
          shadow.tau_iso_shift <= request.wdata[TAU_ISO_SHIFT_LSB+:TAU_SHIFT_W];
        end
        REG_LRJ_SUBJET_THR: shadow.lrj_subjet_thr <= request.wdata[WSUM_W-1:0];
        REG_LRJ_SEED_THR:   shadow.lrj_seed_thr <= request.wdata[WSUM_W-1:0];
        REG_LRJ_THR:        shadow.lrj_thr <= request.wdata[WSUM_W-1:0];
        REG_LRJ_CUT:        shadow.lrj_cut <= request.wdata[DR2_W-1:0];
        REG_OOT_CFG:        shadow.oot_mode <= request.wdata[OOT_CFG_MODE_LSB+:OOT_MODE_W];
        REG_OOT_THR:        shadow.oot_thr <= request.wdata[TOWER_ET_W-1:0];
        REG_LRJ_MERGE:      shadow.lrj_merge <= request.wdata[LRJ_MERGE_ENABLE];
        REG_ANOMALY_CFG: begin
          shadow.anomaly_enable <= request.wdata[ANOMALY_CFG_ENABLE];
          shadow.anomaly_bank   <= request.wdata[ANOMALY_CFG_BANK];
          shadow.anomaly_shift1 <= request.wdata[ANOMALY_CFG_SHIFT1_LSB+:ANOMALY_SHIFT_W];
          shadow.anomaly_shift2 <= request.wdata[ANOMALY_CFG_SHIFT2_LSB+:ANOMALY_SHIFT_W];
        end
        REG_ANOMALY_THR:    shadow.anomaly_thr <= request.wdata[ANOMALY_SCORE_W-1:0];
        REG_ANOMALY_OFFSET: shadow.anomaly_offset <= request.wdata[ANOMALY_OFFSET_W-1:0];
        default: begin
          if (dphi_hit) begin
            for (int lane = 0; lane < 4; lane++) begin
              shadow.dphi2[4*dphi_word+lane] <= request.wdata[DPHI2_W*lane+:DPHI2_W];
            end
          end
          if (lrj_deta_hit) begin
            for (int lane = 0; lane < 4; lane++) begin
              shadow.lrj_deta2[4*lrj_deta_word+lane] <= request.wdata[DETA2_W*lane+:DETA2_W];
            end
          end
          if (cal_hit) begin
            if (cal_had) begin
              shadow.cal[cal_row].had_gain   <= request.wdata[CAL_GAIN_LSB+:GAIN_W];
              shadow.cal[cal_row].had_offset <= request.wdata[CAL_OFFSET_LSB+:CAL_OFFSET_W];
            end else begin
              shadow.cal[cal_row].em_gain   <= request.wdata[CAL_GAIN_LSB+:GAIN_W];
              shadow.cal[cal_row].em_offset <= request.wdata[CAL_OFFSET_LSB+:CAL_OFFSET_W];
            end
          end
          if (hot_hit) begin
            for (int col = 0; col < NUM_COLS; col++) begin
              if (hot_col == ($bits(hot_col))'(col)) begin
                shadow.hot_mask[col] <= request.wdata[NUM_ROWS-1:0];
              end
            end
          end
          if (bias_hit) begin
            shadow.anomaly_bias[bias_index] <= request.wdata[ANOMALY_BIAS_W-1:0];
          end
          if (out_hit) begin
            for (int lane = 0; lane < 4; lane++) begin
              shadow.anomaly_out_weight[4*out_word+lane] <= request.wdata[ANOMALY_WEIGHT_W*lane+:ANOMALY_WEIGHT_W];
            end
          end
        end
      endcase
    end
  end

  // Issue the CTRL commands as the write completes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command <= '0;
    end else if (request.setup) begin
      command <= request.accept && request.write && addr == REG_CTRL
          ? request.wdata[CTRL_BITS-1:0] : '0;
    end
  end

  assign command_now = request.commit ? command : '0;
  assign resync = command_now[CTRL_RESYNC];
  assign realign = command_now[CTRL_REALIGN];
  assign counter_clear = command_now[CTRL_COUNTER_CLEAR];
  assign spy_arm = command_now[CTRL_SPY_ARM];

  // Track the menu switch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      menu_armed     <= 1'b0;
      menu_in_flight <= 1'b0;
    end else begin
      if (command_now[CTRL_MENU_ARM]) begin
        menu_armed <= 1'b1;
      end else if (menu_armed && menu_marker_sent) begin
        menu_armed     <= 1'b0;
        menu_in_flight <= 1'b1;
      end
      if (menu_in_flight && switch_done) begin
        menu_in_flight <= 1'b0;
      end
    end
  end

endmodule
