// Preprocessor registers

module ery_pre_regs
  import ery_pkg::*;
  import ery_pre_pkg::*;
  import ery_pre_regs_pkg::*;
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

    ery_pre_ctrl_if.regs    ctrl,
    ery_pre_set_if.regs     settings,
    ery_pre_count_if.regs   counts,
    ery_pre_spy_if.regs     spy
);

  localparam int WORD_LSB = 2;
  localparam int REGION_LSB = 12;
  localparam int FIELD_LSB = $clog2(PRE_REG_CHANNEL_STRIDE);
  localparam int CHANNEL_SPAN_LSB = FIELD_LSB + PRE_CHANNEL_W;
  localparam int RATE_SPAN_LSB = WORD_LSB + PRE_CHANNEL_W;
  localparam int SPY_PART_LSB = WORD_LSB;
  localparam int SPY_WORD_LSB = $clog2(PRE_REG_SPY_STRIDE);
  localparam int SPY_SPAN_LSB = SPY_WORD_LSB + PRE_SPY_ADDR_W;
  localparam int FIELD_W = FIELD_LSB - WORD_LSB;
  localparam int COEF_W = PRE_TAPS * PRE_COEF_W;
  localparam int SAT_AMOUNT_W = PRE_CHANNEL_W + 1;

  // Cycles from a beat at the ADC port to the spy, on top of the locked ADC delay
  localparam int SPY_LEAD = PRE_INPUT_DEPTH;
  localparam int SPY_WAIT_W = $clog2(ADC_DELAY_MAX + SPY_LEAD + 1);
  localparam int BCID_HISTORY = 2 ** SPY_WAIT_W;

  // Block counter slots
  localparam int COUNT_MISSING = 0;
  localparam int COUNT_BEAT_ERRORS = 1;
  localparam int COUNT_ERROR_FRAMES = 2;
  localparam int COUNT_STROBE_ERRORS = 3;
  localparam int COUNT_BC0_ERRORS = 4;
  localparam int BLOCK_COUNTERS = 5;

  // Addressed fields of a channel block
  localparam logic [FIELD_W-1:0] FIELD_COEF = FIELD_W'(PRE_REG_CHANNEL_COEF >> WORD_LSB);
  localparam logic [FIELD_W-1:0] FIELD_PEDESTAL = FIELD_W'(PRE_REG_CHANNEL_PEDESTAL >> WORD_LSB);
  localparam logic [FIELD_W-1:0] FIELD_CFG = FIELD_W'(PRE_REG_CHANNEL_CFG >> WORD_LSB);
  localparam logic [PRE_SPY_PART_W-1:0] LAST_PART = PRE_SPY_PART_W'(PRE_SPY_PARTS - 1);

  logic [APB_ADDR_W-1:0] addr;

  // Decode results
  logic block_hit;
  logic channel_hit;
  logic rate_hit;
  logic spy_hit;
  logic [PRE_CHANNEL_W-1:0] channel_index;
  logic [FIELD_W-1:0] field;
  logic [PRE_CHANNEL_W-1:0] rate_index;
  logic [PRE_SPY_ADDR_W-1:0] spy_word;
  logic [PRE_SPY_PART_W-1:0] spy_part;
  logic mapped;
  logic writable;
  logic legal;
  logic shadow_hit;
  logic refused;
  logic [APB_DATA_W-1:0] block_value;
  logic [APB_DATA_W-1:0] channel_value;
  logic [APB_DATA_W-1:0] rate_value;
  logic [APB_DATA_W-1:0] read_value;
  logic [APB_DATA_W-1:0] status;
  pre_channel_t read_channel;

  // Settings and commands
  pre_channel_t [PRE_CHANNELS-1:0] shadow_channel;
  pre_block_t shadow_block;
  pre_channel_t [PRE_CHANNELS-1:0] active_channel;
  pre_block_t active_block;
  logic [BCID_W-1:0] orbit_length;
  logic [ADC_DELAY_W-1:0] adc_delay;
  logic [BCID_W-1:0] spy_bcid;
  logic [PRE_CHANNELS-1:0] channel_write;
  logic command_resync;
  logic command_set_arm;
  logic command_clear;
  logic command_spy_arm;
  logic ctrl_write;
  logic set_arm_now;
  logic clear_now;
  logic spy_arm_now;

  // Switch state
  logic set_armed;
  logic set_in_flight;
  logic configured;
  logic switch_busy;

  // Spy arm and read
  logic [ADC_DELAY_W-1:0] adc_delay_q;
  logic phase_locked_q;
  logic [ADC_DELAY_W-1:0] locked_delay;
  logic spy_pending;
  logic [SPY_WAIT_W-1:0] spy_wait;
  logic [BCID_W-1:0] bcid_history[BCID_HISTORY];
  logic spy_read;
  logic [PRE_SPY_ADDR_W-1:0] spy_read_word;
  logic [PRE_SPY_PART_W-1:0] spy_read_part;
  logic spy_busy;

  // Counters
  logic [BLOCK_COUNTERS-1:0] increment;
  logic [BLOCK_COUNTERS-1:0][COUNTER_W-1:0] count;
  logic [SAT_AMOUNT_W-1:0] sat_amount;
  logic [COUNTER_W-1:0] sat_count;
  logic [PRE_CHANNELS-1:0] rate_increment;
  logic [PRE_CHANNELS-1:0][COUNTER_W-1:0] rate_count;

  // Words as the register table lays them out
  function automatic logic [APB_DATA_W-1:0] cfg_word(logic [PRE_GAIN_W-1:0] gain,
                                                     logic [PRE_ET_W-1:0] noise_cut, logic mask);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[PRE_CHANNEL_GAIN_LSB+:PRE_GAIN_W] = gain;
    word[PRE_CHANNEL_NOISE_CUT_LSB+:PRE_ET_W] = noise_cut;
    word[PRE_CHANNEL_MASK_BIT] = mask;
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] link_word(logic [LINK_ID_W-1:0] core_id,
                                                      logic [LINK_ID_W-1:0] halo_id,
                                                      logic halo_enable);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[PRE_LINK_CORE_ID_LSB+:LINK_ID_W] = core_id;
    word[PRE_LINK_HALO_ID_LSB+:LINK_ID_W] = halo_id;
    word[PRE_LINK_HALO_ENABLE_BIT] = halo_enable;
    return word;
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
  assign switch_busy = set_armed || set_in_flight;

  // Decode the regions
  assign block_hit = addr[APB_ADDR_W-1:REGION_LSB] == '0;
  assign channel_index = addr[CHANNEL_SPAN_LSB-1:FIELD_LSB];
  assign field = addr[FIELD_LSB-1:WORD_LSB];
  assign channel_hit = addr[APB_ADDR_W-1:CHANNEL_SPAN_LSB]
                    == PRE_REG_CHANNEL_BASE[APB_ADDR_W-1:CHANNEL_SPAN_LSB]
                    && (field == FIELD_COEF || field == FIELD_PEDESTAL || field == FIELD_CFG);
  assign rate_index = addr[RATE_SPAN_LSB-1:WORD_LSB];
  assign rate_hit = addr[APB_ADDR_W-1:RATE_SPAN_LSB] == PRE_REG_RATE_BASE[APB_ADDR_W-1:RATE_SPAN_LSB];
  assign spy_word = addr[SPY_SPAN_LSB-1:SPY_WORD_LSB];
  assign spy_part = addr[SPY_WORD_LSB-1:SPY_PART_LSB];
  assign spy_hit = addr[APB_ADDR_W-1:SPY_SPAN_LSB] == PRE_REG_SPY_BASE[APB_ADDR_W-1:SPY_SPAN_LSB]
                && spy_part <= LAST_PART;

  // Assemble the status word
  always_comb begin
    status = '0;
    status[PRE_STATUS_PHASE_LOCKED] = ctrl.phase_locked;
    status[PRE_STATUS_BCID_LOCKED] = ctrl.bcid_locked;
    status[PRE_STATUS_SET_ARMED] = set_armed;
    status[PRE_STATUS_SET_IN_FLIGHT] = set_in_flight;
    status[PRE_STATUS_CONFIGURED] = configured;
    status[PRE_STATUS_SPY_ARMED] = spy.armed;
    status[PRE_STATUS_SPY_DONE] = spy.done;
  end

  // Decode the block registers and their read values
  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    legal = 1'b1;
    shadow_hit = 1'b0;
    block_value = '0;
    case (addr)
      PRE_REG_IDENT: block_value = PRE_IDENT_VALUE;
      PRE_REG_VERSION: block_value = PRE_VERSION_VALUE;
      PRE_REG_CTRL: writable = 1'b1;
      PRE_REG_STATUS: block_value = status;
      PRE_REG_ORBIT_LENGTH: begin
        writable = 1'b1;
        legal = request.wdata[BCID_W-1:0] >= BCID_W'(ORBIT_LENGTH_MIN);
        block_value = APB_DATA_W'(orbit_length);
      end
      PRE_REG_ADC_DELAY: begin
        writable = 1'b1;
        legal = request.wdata[ADC_DELAY_W-1:0] <= ADC_DELAY_W'(ADC_DELAY_MAX);
        block_value = APB_DATA_W'(adc_delay);
      end
      PRE_REG_SPY_BCID: begin
        writable = 1'b1;
        block_value = APB_DATA_W'(spy_bcid);
      end
      PRE_REG_MISSING_FRAMES: block_value = count[COUNT_MISSING];
      PRE_REG_BEAT_ERRORS: block_value = count[COUNT_BEAT_ERRORS];
      PRE_REG_SAT_PULSES: block_value = sat_count;
      PRE_REG_ERROR_FRAMES: block_value = count[COUNT_ERROR_FRAMES];
      PRE_REG_STROBE_ERRORS: block_value = count[COUNT_STROBE_ERRORS];
      PRE_REG_BC0_ERRORS: block_value = count[COUNT_BC0_ERRORS];
      PRE_REG_SAT_HIGH: begin
        shadow_hit  = 1'b1;
        block_value = APB_DATA_W'(shadow_block.sat_high);
      end
      PRE_REG_TIMING_LIMIT: begin
        shadow_hit  = 1'b1;
        block_value = APB_DATA_W'(shadow_block.timing_limit);
      end
      PRE_REG_TIMING_MIN_ET: begin
        shadow_hit  = 1'b1;
        block_value = APB_DATA_W'(shadow_block.timing_min_et);
      end
      PRE_REG_LINK_CFG: begin
        shadow_hit  = 1'b1;
        block_value = link_word(shadow_block.core_link_id, shadow_block.halo_link_id,
                                shadow_block.halo_enable);
      end
      default: begin
        mapped = 1'b0;
        if (channel_hit) begin
          mapped = 1'b1;
          shadow_hit = 1'b1;
        end
        if (rate_hit || spy_hit) begin
          mapped = 1'b1;
        end
      end
    endcase
    if (shadow_hit) begin
      writable = 1'b1;
    end
  end

  // Select the channel word: the channel first, then its field
  assign read_channel = shadow_channel[channel_index];

  always_comb begin
    case (field)
      FIELD_COEF: channel_value = APB_DATA_W'(read_channel.coef);
      FIELD_PEDESTAL: begin
        channel_value = {{(APB_DATA_W - PRE_PEDESTAL_W){read_channel.pedestal[PRE_PEDESTAL_W-1]}},
                         read_channel.pedestal};
      end
      default: channel_value = cfg_word(read_channel.gain, read_channel.noise_cut, read_channel.mask);
    endcase
  end

  assign rate_value = rate_count[rate_index];

  // Merge the regions, each gated by its own hit
  assign read_value = (block_hit ? block_value : '0)
                    | (channel_hit ? channel_value : '0)
                    | (rate_hit ? rate_value : '0);

  // Refuse the transfer
  always_comb begin
    refused = !mapped;
    if (request.write) begin
      if (!writable || !legal) begin
        refused = 1'b1;
      end
      if (shadow_hit && switch_busy) begin
        refused = 1'b1;
      end
      if (addr == PRE_REG_CTRL && request.wdata[PRE_CTRL_SET_ARM] && switch_busy) begin
        refused = 1'b1;
      end
    end
  end

  // Hold a spy read until the spy has read its RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spy_read      <= 1'b0;
      spy_read_word <= '0;
      spy_read_part <= '0;
      spy_busy      <= 1'b0;
    end else begin
      spy_read <= 1'b0;
      if (request.accept && !request.write && spy_hit) begin
        spy_read      <= 1'b1;
        spy_read_word <= spy_word;
        spy_read_part <= spy_part;
        spy_busy      <= 1'b1;
      end
      if (spy_busy && spy.read_done) begin
        spy_busy <= 1'b0;
      end
    end
  end

  assign spy.read = spy_read;
  assign spy.read_word = spy_read_word;
  assign spy.read_part = spy_read_part;

  // Answer the port
  assign request.refused = refused;
  assign request.byte_writes = 1'b0;
  assign request.rdata = read_value;
  assign request.hold = !request.write && spy_hit;
  assign request.done = spy_busy && spy.read_done;
  assign request.done_rdata = spy.read_data;

  // Hold the block settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orbit_length <= BCID_W'(ORBIT_LENGTH_RESET);
      adc_delay    <= ADC_DELAY_W'(ADC_DELAY_RESET);
      spy_bcid     <= '0;
    end else if (request.commit) begin
      case (addr)
        PRE_REG_ORBIT_LENGTH: orbit_length <= request.wdata[BCID_W-1:0];
        PRE_REG_ADC_DELAY: adc_delay <= request.wdata[ADC_DELAY_W-1:0];
        PRE_REG_SPY_BCID: spy_bcid <= request.wdata[BCID_W-1:0];
        default: ;
      endcase
    end
  end

  // Write the shadow block settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_block <= PRE_BLOCK_RESET;
    end else if (request.commit) begin
      case (addr)
        PRE_REG_SAT_HIGH: shadow_block.sat_high <= request.wdata[ADC_SAMPLE_W-1:0];
        PRE_REG_TIMING_LIMIT: shadow_block.timing_limit <= request.wdata[PRE_TIMING_LIMIT_W-1:0];
        PRE_REG_TIMING_MIN_ET: shadow_block.timing_min_et <= request.wdata[PRE_ET_W-1:0];
        PRE_REG_LINK_CFG: begin
          shadow_block.core_link_id <= request.wdata[PRE_LINK_CORE_ID_LSB+:LINK_ID_W];
          shadow_block.halo_link_id <= request.wdata[PRE_LINK_HALO_ID_LSB+:LINK_ID_W];
          shadow_block.halo_enable  <= request.wdata[PRE_LINK_HALO_ENABLE_BIT];
        end
        default: ;
      endcase
    end
  end

  // Write the shadow channel settings, one decoded enable per channel
  assign channel_write = request.commit && channel_hit ? PRE_CHANNELS'(1) << channel_index : '0;

  for (genvar channel = 0; channel < PRE_CHANNELS; channel++) begin : g_shadow
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow_channel[channel] <= PRE_CHANNEL_RESET;
      end else if (channel_write[channel]) begin
        case (field)
          FIELD_COEF: shadow_channel[channel].coef <= request.wdata[COEF_W-1:0];
          FIELD_PEDESTAL: shadow_channel[channel].pedestal <= request.wdata[PRE_PEDESTAL_W-1:0];
          default: begin
            shadow_channel[channel].gain <= request.wdata[PRE_CHANNEL_GAIN_LSB+:PRE_GAIN_W];
            shadow_channel[channel].noise_cut <= request.wdata[PRE_CHANNEL_NOISE_CUT_LSB+:PRE_ET_W];
            shadow_channel[channel].mask <= request.wdata[PRE_CHANNEL_MASK_BIT];
          end
        endcase
      end
    end

    // Load the active copy at the switch
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active_channel[channel] <= PRE_CHANNEL_RESET;
      end else if (ctrl.set_load) begin
        active_channel[channel] <= shadow_channel[channel];
      end
    end

    assign settings.channel[channel] = active_channel[channel];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_block <= PRE_BLOCK_RESET;
    end else if (ctrl.set_load) begin
      active_block <= shadow_block;
    end
  end

  assign settings.block = active_block;
  assign settings.configured = configured;

  // Take the CTRL commands of an accepted write in its setup phase
  assign ctrl_write = request.accept && request.write && addr == PRE_REG_CTRL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_resync  <= 1'b0;
      command_set_arm <= 1'b0;
      command_clear   <= 1'b0;
      command_spy_arm <= 1'b0;
    end else if (request.setup) begin
      command_resync  <= ctrl_write && request.wdata[PRE_CTRL_RESYNC];
      command_set_arm <= ctrl_write && request.wdata[PRE_CTRL_SET_ARM];
      command_clear   <= ctrl_write && request.wdata[PRE_CTRL_COUNTER_CLEAR];
      command_spy_arm <= ctrl_write && request.wdata[PRE_CTRL_SPY_ARM];
    end
  end

  // Issue them in the access phase
  assign ctrl.resync = request.commit && command_resync;
  assign set_arm_now = request.commit && command_set_arm;
  assign clear_now = request.commit && command_clear;
  assign spy_arm_now = request.commit && command_spy_arm;

  // Track the settings switch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_armed     <= 1'b0;
      set_in_flight <= 1'b0;
      configured    <= 1'b0;
    end else begin
      if (set_arm_now) begin
        set_armed <= 1'b1;
      end else if (set_armed && ctrl.set_started) begin
        set_armed     <= 1'b0;
        set_in_flight <= 1'b1;
      end
      if (ctrl.set_load) begin
        set_in_flight <= 1'b0;
        configured    <= 1'b1;
      end
    end
  end

  assign ctrl.orbit_length = orbit_length;
  assign ctrl.adc_delay = adc_delay;
  assign ctrl.set_armed = set_armed;

  // Keep the ADC delay of the current lock, taken in the cycle of the locking strobe
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adc_delay_q    <= ADC_DELAY_W'(ADC_DELAY_RESET);
      phase_locked_q <= 1'b0;
      locked_delay   <= ADC_DELAY_W'(ADC_DELAY_RESET);
    end else begin
      adc_delay_q    <= adc_delay;
      phase_locked_q <= ctrl.phase_locked;
      if (ctrl.phase_locked && !phase_locked_q) begin
        locked_delay <= adc_delay_q;
      end
    end
  end

  // Hold the spy's arm and delay its crossing ID to the beat interface
  // The spy sees beat 0 of crossing n in cycle S(n) + ADC_DELAY + 2. Holding the arm that many
  // cycles after the write keeps the spy from starting on a crossing that started before it, and
  // SPY_BCID of as many cycles before is the value held at the crossing start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spy_pending <= 1'b0;
      spy_wait    <= '0;
    end else if (spy_arm_now) begin
      spy_pending <= 1'b1;
      spy_wait    <= SPY_WAIT_W'(locked_delay) + SPY_WAIT_W'(SPY_LEAD - 1);
    end else if (spy_pending) begin
      if (spy_wait == '0) begin
        spy_pending <= 1'b0;
      end else begin
        spy_wait <= spy_wait - 1'b1;
      end
    end
  end

  // Keep SPY_BCID of the last cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < BCID_HISTORY; index++) begin
        bcid_history[index] <= '0;
      end
    end else begin
      bcid_history[0] <= spy_bcid;
      for (int index = 1; index < BCID_HISTORY; index++) begin
        bcid_history[index] <= bcid_history[index-1];
      end
    end
  end

  assign spy.arm = spy_arm_now || spy_pending;
  assign spy.bcid = bcid_history[SPY_WAIT_W'(locked_delay)+SPY_WAIT_W'(SPY_LEAD-1)];

  // Gather the events to count
  assign increment[COUNT_MISSING] = ctrl.missing;
  assign increment[COUNT_BEAT_ERRORS] = ctrl.beat_error;
  assign increment[COUNT_ERROR_FRAMES] = counts.header && counts.error_frame;
  assign increment[COUNT_STROBE_ERRORS] = ctrl.strobe_err;
  assign increment[COUNT_BC0_ERRORS] = ctrl.bc0_err;
  assign sat_amount = counts.header ? counts.sat_pulses : '0;
  assign rate_increment = counts.header ? counts.rate : '0;

  // Count them
  for (genvar index = 0; index < BLOCK_COUNTERS; index++) begin : g_counter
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

  ery_ro_counter #(
      .WIDTH(COUNTER_W),
      .AMOUNT_W(SAT_AMOUNT_W)
  ) u_sat_counter (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear_now),
      .amount(sat_amount),
      .count (sat_count)
  );

  for (genvar channel = 0; channel < PRE_CHANNELS; channel++) begin : g_rate
    ery_ro_counter #(
        .WIDTH(COUNTER_W)
    ) u_counter (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (clear_now),
        .amount(rate_increment[channel]),
        .count (rate_count[channel])
    );
  end

endmodule
