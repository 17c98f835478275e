// Global stage registers

module ery_gl_regs
  import ery_pkg::*;
  import ery_gl_pkg::*;
  import ery_gl_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes carry no meaning for this slave
    input  logic [           2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Shadow menu, input control and frame events
    ery_gl_menu_if.regs  menu,
    ery_gl_ctrl_if.regs  ctrl,
    ery_gl_count_if.regs counts
);

  localparam int WORD_LSB = 2;
  localparam int TYPE_W = $bits(cond_type_e);
  localparam int PRESCALE_LSB = 0;

  // Counter slots
  localparam int COUNT_REQUEST = 0;
  localparam int COUNT_SKIPPED = 1;
  localparam int COUNT_STROBE_ERR = 2;
  localparam int COUNT_BC0_ERR = 3;
  localparam int COUNT_MISSED = 4;
  localparam int COUNT_PASSED = COUNT_MISSED + GL_INPUTS;
  localparam int COUNT_ACCEPTED = COUNT_PASSED + GL_CONDS;
  localparam int COUNTERS = COUNT_ACCEPTED + GL_CONDS;
  localparam int COUNTER_INDEX_W = $clog2(COUNTERS);

  // Windows of word arrays
  localparam int INDEX_W = $clog2(GL_CONDS);
  localparam int ARRAY_SPAN_LSB = $clog2(4 * GL_CONDS);
  localparam int ROW_SPAN_LSB = $clog2(4 * COSH_ROWS);
  localparam int ROW_INDEX_W = $clog2(COSH_ROWS);
  localparam int COND_FIELD_LSB = $clog2(GL_REG_COND_STRIDE);
  localparam int COND_SPAN_LSB = COND_FIELD_LSB + INDEX_W;

  logic [APB_ADDR_W-1:0] addr;

  // Decode results
  logic mapped;
  logic writable;
  logic legal;
  logic menu_hit;
  logic refused;
  logic counter_hit;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic [APB_DATA_W-1:0] read_value;
  logic [APB_DATA_W-1:0] status;
  logic missed_hit;
  logic passed_hit;
  logic accepted_hit;
  logic cosh_hit;
  logic sinh_hit;
  logic cond_hit;
  logic [INDEX_W-1:0] array_index;
  logic [ROW_INDEX_W-1:0] row;
  logic [INDEX_W-1:0] cond_index;
  logic [COND_FIELD_LSB-1:0] cond_field;

  // Settings, commands and switch state
  gl_menu_t shadow;
  logic [BCID_W-1:0] orbit_length;
  logic [FRAME_DELAY_W-1:0] frame_delay;
  logic ctrl_write;
  logic resync_command;
  logic arm_command;
  logic clear_command;
  logic clear_now;
  logic arm_now;
  logic menu_armed;
  logic menu_in_flight;
  logic in_flight_now;
  logic switch_busy;

  // Active menu
  gl_menu_t active;
  logic [15:0] active_menu_id;

  // Counters
  logic [COUNTERS-1:0] increment;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count;

  // Condition word as the register table lays it out
  function automatic logic [APB_DATA_W-1:0] cfg_word(gl_cond_cfg_t cfg);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[GL_COND_TYPE_LSB+:TYPE_W] = cfg.kind;
    word[GL_COND_COUNT_LSB+:COND_COUNT_W] = cfg.count;
    word[GL_COND_ISO_BIT] = cfg.iso;
    word[GL_COND_HOE_BIT] = cfg.hoe;
    word[GL_COND_SCORE_BIT] = cfg.score;
    word[GL_COND_ETA_LOW_LSB+:ETA_W] = cfg.eta_low;
    word[GL_COND_ETA_HIGH_LSB+:ETA_W] = cfg.eta_high;
    word[GL_COND_MIN_DETA_LSB+:ETA_W] = cfg.min_deta;
    word[GL_COND_ENABLE_BIT] = cfg.enable;
    return word;
  endfunction

  function automatic gl_cond_cfg_t word_cfg(logic [APB_DATA_W-1:0] word);
    gl_cond_cfg_t cfg;
    cfg.kind = cond_type_e'(word[GL_COND_TYPE_LSB+:TYPE_W]);
    cfg.count = word[GL_COND_COUNT_LSB+:COND_COUNT_W];
    cfg.iso = word[GL_COND_ISO_BIT];
    cfg.hoe = word[GL_COND_HOE_BIT];
    cfg.score = word[GL_COND_SCORE_BIT];
    cfg.eta_low = word[GL_COND_ETA_LOW_LSB+:ETA_W];
    cfg.eta_high = word[GL_COND_ETA_HIGH_LSB+:ETA_W];
    cfg.min_deta = word[GL_COND_MIN_DETA_LSB+:ETA_W];
    cfg.enable = word[GL_COND_ENABLE_BIT];
    return cfg;
  endfunction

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
  // A write set up in the cycle of the switch frame's last beat has its access phase after the
  // switch, so it is served, while a STATUS read set up there still shows the switch in flight
  assign in_flight_now = menu_in_flight && !counts.menu_done;
  assign switch_busy = menu_armed || in_flight_now;

  // Decode the windows
  assign array_index = addr[ARRAY_SPAN_LSB-1:WORD_LSB];
  assign missed_hit = addr[APB_ADDR_W-1:ARRAY_SPAN_LSB]
                   == GL_REG_INPUT_MISSED_BASE[APB_ADDR_W-1:ARRAY_SPAN_LSB]
                   && array_index < INDEX_W'(GL_INPUTS);
  assign passed_hit = addr[APB_ADDR_W-1:ARRAY_SPAN_LSB]
                   == GL_REG_COND_PASSED_BASE[APB_ADDR_W-1:ARRAY_SPAN_LSB];
  assign accepted_hit = addr[APB_ADDR_W-1:ARRAY_SPAN_LSB]
                     == GL_REG_COND_ACCEPTED_BASE[APB_ADDR_W-1:ARRAY_SPAN_LSB];
  assign row = addr[ROW_SPAN_LSB-1:WORD_LSB];
  assign cosh_hit = addr[APB_ADDR_W-1:ROW_SPAN_LSB] == GL_REG_COSH_BASE[APB_ADDR_W-1:ROW_SPAN_LSB];
  assign sinh_hit = addr[APB_ADDR_W-1:ROW_SPAN_LSB] == GL_REG_SINH_BASE[APB_ADDR_W-1:ROW_SPAN_LSB];
  assign cond_index = addr[COND_SPAN_LSB-1:COND_FIELD_LSB];
  assign cond_field = addr[COND_FIELD_LSB-1:0];
  assign cond_hit = addr[APB_ADDR_W-1:COND_SPAN_LSB] == GL_REG_COND_BASE[APB_ADDR_W-1:COND_SPAN_LSB];

  // Assemble the status word
  always_comb begin
    status = '0;
    status[GL_STATUS_PHASE_LOCKED] = ctrl.phase_locked;
    status[GL_STATUS_BCID_LOCKED] = ctrl.bcid_locked;
    status[GL_STATUS_MENU_ARMED] = menu_armed;
    status[GL_STATUS_MENU_IN_FLIGHT] = menu_in_flight;
  end

  // Decode the register and its read value
  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    legal = 1'b1;
    menu_hit = 1'b0;
    counter_hit = 1'b0;
    counter_index = '0;
    read_value = '0;
    case (addr)
      GL_REG_IDENT: read_value = GL_IDENT_VALUE;
      GL_REG_VERSION: read_value = GL_VERSION_VALUE;
      GL_REG_CTRL: writable = 1'b1;
      GL_REG_STATUS: read_value = status;
      GL_REG_ORBIT_LENGTH: begin
        writable = 1'b1;
        legal = request.wdata[BCID_W-1:0] >= BCID_W'(ORBIT_LENGTH_MIN);
        read_value = APB_DATA_W'(orbit_length);
      end
      GL_REG_FRAME_DELAY: begin
        writable = 1'b1;
        legal = request.wdata[FRAME_DELAY_W-1:0] >= FRAME_DELAY_W'(FRAME_DELAY_MIN)
             && request.wdata[FRAME_DELAY_W-1:0] <= FRAME_DELAY_W'(FRAME_DELAY_MAX);
        read_value = APB_DATA_W'(frame_delay);
      end
      GL_REG_ACTIVE_MENU_ID: read_value = APB_DATA_W'(active_menu_id);
      GL_REG_REQUEST_COUNT: begin
        counter_hit   = 1'b1;
        counter_index = COUNTER_INDEX_W'(COUNT_REQUEST);
      end
      GL_REG_FRAMES_SKIPPED: begin
        counter_hit   = 1'b1;
        counter_index = COUNTER_INDEX_W'(COUNT_SKIPPED);
      end
      GL_REG_STROBE_ERRORS: begin
        counter_hit   = 1'b1;
        counter_index = COUNTER_INDEX_W'(COUNT_STROBE_ERR);
      end
      GL_REG_BC0_ERRORS: begin
        counter_hit   = 1'b1;
        counter_index = COUNTER_INDEX_W'(COUNT_BC0_ERR);
      end
      GL_REG_MENU_ID: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.menu_id);
      end
      GL_REG_INST_MENU_ID: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.inst_menu_id);
      end
      GL_REG_MHT_JET_THR: begin
        menu_hit   = 1'b1;
        read_value = APB_DATA_W'(shadow.mht_jet_thr);
      end
      default: begin
        mapped = 1'b0;
        if (missed_hit) begin
          mapped = 1'b1;
          counter_hit = 1'b1;
          counter_index = COUNTER_INDEX_W'(COUNT_MISSED) + COUNTER_INDEX_W'(array_index);
        end
        if (passed_hit) begin
          mapped = 1'b1;
          counter_hit = 1'b1;
          counter_index = COUNTER_INDEX_W'(COUNT_PASSED) + COUNTER_INDEX_W'(array_index);
        end
        if (accepted_hit) begin
          mapped = 1'b1;
          counter_hit = 1'b1;
          counter_index = COUNTER_INDEX_W'(COUNT_ACCEPTED) + COUNTER_INDEX_W'(array_index);
        end
        if (cosh_hit) begin
          mapped = 1'b1;
          menu_hit = 1'b1;
          read_value = APB_DATA_W'(shadow.cosh[row]);
        end
        if (sinh_hit) begin
          mapped = 1'b1;
          menu_hit = 1'b1;
          read_value = APB_DATA_W'(shadow.sinh[row]);
        end
        if (cond_hit) begin
          mapped   = 1'b1;
          menu_hit = 1'b1;
          case (cond_field)
            GL_REG_COND_CFG[COND_FIELD_LSB-1:0]: begin
              legal = request.wdata[GL_COND_TYPE_LSB+:TYPE_W] < TYPE_W'(COND_TYPES);
              read_value = cfg_word(shadow.cond[cond_index].cfg);
            end
            GL_REG_COND_THR[COND_FIELD_LSB-1:0]: read_value = shadow.cond[cond_index].thr;
            GL_REG_COND_MASS[COND_FIELD_LSB-1:0]: read_value = shadow.cond[cond_index].mass;
            default: read_value = APB_DATA_W'(shadow.cond[cond_index].prescale);
          endcase
        end
      end
    endcase
    if (counter_hit) begin
      read_value = count[counter_index];
    end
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
      if (addr == GL_REG_CTRL && request.wdata[GL_CTRL_MENU_ARM] && switch_busy) begin
        refused = 1'b1;
      end
    end
  end

  // Answer every register in the cycle after its setup phase
  assign request.refused = refused;
  assign request.byte_writes = 1'b0;
  assign request.rdata = read_value;
  assign request.hold = 1'b0;
  assign request.done = 1'b0;
  assign request.done_rdata = '0;

  // Hold the settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orbit_length <= BCID_W'(ORBIT_LENGTH_RESET);
      frame_delay  <= FRAME_DELAY_W'(FRAME_DELAY_RESET);
    end else if (request.commit) begin
      case (addr)
        GL_REG_ORBIT_LENGTH: orbit_length <= request.wdata[BCID_W-1:0];
        GL_REG_FRAME_DELAY: frame_delay <= request.wdata[FRAME_DELAY_W-1:0];
        default: ;
      endcase
    end
  end

  // Hold the shadow menu
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
      for (int index = 0; index < COSH_ROWS; index++) begin
        shadow.cosh[index] <= GL_COSH_RESET;
      end
    end else if (request.commit) begin
      case (addr)
        GL_REG_MENU_ID: shadow.menu_id <= request.wdata[15:0];
        GL_REG_INST_MENU_ID: shadow.inst_menu_id <= request.wdata[15:0];
        GL_REG_MHT_JET_THR: shadow.mht_jet_thr <= request.wdata[WSUM_W-1:0];
        default: begin
          if (cosh_hit) begin
            shadow.cosh[row] <= request.wdata[COSH_W-1:0];
          end
          if (sinh_hit) begin
            shadow.sinh[row] <= request.wdata[COSH_W-1:0];
          end
          if (cond_hit) begin
            case (cond_field)
              GL_REG_COND_CFG[COND_FIELD_LSB-1:0]: shadow.cond[cond_index].cfg <= word_cfg(request.wdata);
              GL_REG_COND_THR[COND_FIELD_LSB-1:0]: shadow.cond[cond_index].thr <= request.wdata;
              GL_REG_COND_MASS[COND_FIELD_LSB-1:0]: shadow.cond[cond_index].mass <= request.wdata;
              default: shadow.cond[cond_index].prescale <= request.wdata[PRESCALE_LSB+:PRESCALE_W];
            endcase
          end
        end
      endcase
    end
  end

  assign menu.shadow = shadow;

  // Take the CTRL commands of an accepted write in its setup phase
  assign ctrl_write = request.accept && request.write && addr == GL_REG_CTRL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resync_command <= 1'b0;
      arm_command    <= 1'b0;
      clear_command  <= 1'b0;
    end else if (request.setup) begin
      resync_command <= ctrl_write && request.wdata[GL_CTRL_RESYNC];
      arm_command    <= ctrl_write && request.wdata[GL_CTRL_MENU_ARM];
      clear_command  <= ctrl_write && request.wdata[GL_CTRL_COUNTER_CLEAR];
    end
  end

  // Issue them in the access phase
  assign ctrl.resync = request.commit && resync_command;
  assign arm_now = request.commit && arm_command;
  assign clear_now = request.commit && clear_command;

  // Track the menu switch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      menu_armed     <= 1'b0;
      menu_in_flight <= 1'b0;
    end else begin
      if (arm_now) begin
        menu_armed <= 1'b1;
      end else if (menu_armed && ctrl.menu_started) begin
        menu_armed     <= 1'b0;
        menu_in_flight <= 1'b1;
      end
      if (menu_in_flight && counts.menu_done) begin
        menu_in_flight <= 1'b0;
      end
    end
  end

  // Load the active menu at the last beat of the switch's first frame
  // Every stage reads the shadow for a crossing of a switch in flight and the active copy
  // otherwise. The stages clear their crossings' marks in this same cycle, because software may
  // write the shadow again from the cycle after.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
      for (int index = 0; index < COSH_ROWS; index++) begin
        active.cosh[index] <= GL_COSH_RESET;
      end
    end else if (counts.menu_done) begin
      active <= shadow;
    end
  end

  assign menu.active = active;
  assign menu.load = counts.menu_done;
  assign active_menu_id = active.menu_id;

  assign ctrl.orbit_length = orbit_length;
  assign ctrl.frame_delay = frame_delay;
  assign ctrl.menu_armed = menu_armed;

  // Gather the events to count
  assign increment[COUNT_REQUEST] = counts.sent && counts.request;
  assign increment[COUNT_SKIPPED] = ctrl.skipped;
  assign increment[COUNT_STROBE_ERR] = ctrl.strobe_err;
  assign increment[COUNT_BC0_ERR] = ctrl.bc0_err;
  assign increment[COUNT_MISSED+:GL_INPUTS] = ctrl.missed;
  assign increment[COUNT_PASSED+:GL_CONDS] = counts.sent ? counts.passed : '0;
  assign increment[COUNT_ACCEPTED+:GL_CONDS] = counts.sent ? counts.accepted : '0;

  // Count them
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    ery_ro_counter #(
        .WIDTH(COUNTER_W)
    ) u_counter (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (clear_now),
        .amount(increment[index]),
        .count (count[index])
    );
  end

endmodule
