// APB4 register file: configuration, shadowed rate and constellation, counters and interrupts.
module gdf_regs
  import gdf_pkg::*;
  import gdf_regs_map_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [REG_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [          31:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,

    output cfg_t                      o_cfg,
    output logic                      o_soft_reset,
    output logic                      o_retrain_cmd,
    output logic                      o_apply,
    output logic                      o_const_apply,
    output logic                      o_snap_req,
    output logic    [SNAP_ADDR_W-1:0] o_snap_raddr,
    input  logic    [     SNAP_W-1:0] i_snap_rdata,
    input  status_t                   i_status,
    input  events_t                   i_events
);

  localparam int SOFT_RESET_CYCLES = 4;
  localparam int IRQ_NUM = 6;
  localparam int COUNTER_W = 16;
  localparam int COUNTER_NUM = SAT_NUM + 3;
  localparam int COUNT_UNDERRUN = SAT_NUM;
  localparam int COUNT_OVERFLOW = SAT_NUM + 1;
  localparam int COUNT_FLUSH = SAT_NUM + 2;
  localparam int CFG_INDEX_W = $clog2(CFG_WORDS);
  localparam int COUNTER_INDEX_W = $clog2(COUNTER_NUM);

  // APB HANDSHAKE
  // Every transfer acts in its last access cycle and completes in the next one.
  // A snapshot read has one more access cycle, because the snapshot RAM's word
  // comes two cycles after its address.
  logic access;
  logic ready_r;
  logic snap_wait;
  logic snap_wait_r;
  logic [REG_ADDR_W-1:2] word_addr_r;
  logic [REG_ADDR_W-1:0] addr;
  logic [REG_ADDR_W-1:0] setup_addr;
  logic [31:0] byte_mask;
  logic write;
  logic read;

  assign access     = i_psel && i_penable && !ready_r;
  assign setup_addr = {i_paddr[REG_ADDR_W-1:2], 2'b00};
  assign addr       = {word_addr_r, 2'b00};
  assign byte_mask  = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};

  // The decode and the read mux work from the address of the setup phase, so the
  // port's input delay never meets the read mux. The flop follows the port outside
  // access phases and has no reset, because a transfer can have its setup phase in
  // the last reset cycle or keep its access phase through a reset.
  always_ff @(posedge i_clk) begin
    if (!(i_psel && i_penable)) begin
      word_addr_r <= i_paddr[REG_ADDR_W-1:2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r     <= 1'b0;
      snap_wait_r <= 1'b0;
    end else begin
      ready_r     <= access && !snap_wait;
      snap_wait_r <= snap_wait;
    end
  end

  // DECODE
  logic in_cfg;
  logic in_snap;
  logic in_sat;
  logic [CFG_INDEX_W-1:0] cfg_index;
  logic [REG_ADDR_W-1:0] cfg_offset;
  logic [REG_ADDR_W-1:0] sat_offset;
  logic [REG_ADDR_W-1:0] snap_offset;
  logic [REG_ADDR_W-1:0] snap_raddr_offset;
  logic [COUNTER_INDEX_W-1:0] sat_index;

  assign cfg_offset = addr - REG_ADDR_W'(CFG_BASE);
  assign sat_offset = addr - REG_ADDR_W'(SAT_COUNT_ADDR);
  assign snap_offset = addr - REG_ADDR_W'(SNAP_BASE);
  assign snap_raddr_offset = setup_addr - REG_ADDR_W'(SNAP_BASE);
  assign cfg_index = CFG_INDEX_W'(cfg_offset >> 2);
  assign sat_index = COUNTER_INDEX_W'(sat_offset >> 2);
  assign in_cfg      = (addr >= REG_ADDR_W'(CFG_BASE)) && (cfg_offset < REG_ADDR_W'(4 * CFG_WORDS))
      && (CFG_MASK[cfg_index] != '0);
  assign in_sat = (addr >= REG_ADDR_W'(SAT_COUNT_ADDR)) && (sat_offset < REG_ADDR_W'(4 * SAT_COUNT_COUNT));
  assign in_snap = (addr >= REG_ADDR_W'(SNAP_BASE)) && (snap_offset < REG_ADDR_W'(4 * SNAP_WINDOW_WORDS));
  assign o_snap_raddr = SNAP_ADDR_W'(snap_raddr_offset >> 2);

  // STORAGE
  logic [31:0] cfg_word_r[CFG_WORDS];
  logic [RATE_W-1:0] active_rate_r;
  logic [CONST_W-1:0] active_const_r;
  logic [IRQ_NUM-1:0] irq_status_r;
  logic [IRQ_NUM-1:0] irq_enable_r;
  logic [COUNTER_W-1:0] counter_r[COUNTER_NUM];

  // READ MUX AND ACCESS RIGHTS
  logic [31:0] read_word;
  logic mapped;
  logic writable;
  logic [COUNTER_NUM-1:0] counter_select;

  always_comb begin
    read_word      = '0;
    mapped         = 1'b1;
    writable       = 1'b0;
    counter_select = '0;

    if (in_cfg) begin
      read_word = cfg_word_r[cfg_index];
      writable  = 1'b1;
    end else if (in_snap) begin
      read_word = i_snap_rdata;
    end else if (in_sat) begin
      for (int counter = 0; counter < SAT_NUM; counter++) begin
        if (sat_index == COUNTER_INDEX_W'(counter)) begin
          read_word[COUNTER_W-1:0] = counter_r[counter];
          counter_select[counter]  = 1'b1;
        end
      end
    end else begin
      case (addr)
        REG_ADDR_W'(ID_ADDR): begin
          read_word[ID_VERSION_LSB+:ID_VERSION_W] = ID_VERSION_W'(ID_VERSION_RESET);
          read_word[ID_BLOCK_LSB+:ID_BLOCK_W]     = ID_BLOCK_W'(ID_BLOCK_RESET);
        end
        REG_ADDR_W'(CTRL_ADDR): begin
          writable = 1'b1;
        end
        REG_ADDR_W'(STATUS_ADDR): begin
          read_word[STATUS_PHASE_LSB+:STATUS_PHASE_W] = i_status.phase;
          read_word[STATUS_CAUSE_LSB+:STATUS_CAUSE_W] = i_status.cause;
          read_word[STATUS_DATA_MODE_LSB]             = i_status.data_mode;
          read_word[STATUS_TX_DATA_ACTIVE_LSB]        = i_status.tx_data_active;
          read_word[STATUS_RX_DATA_ACTIVE_LSB]        = i_status.rx_data_active;
          read_word[STATUS_RX_INVERT_LSB]             = i_status.rx_invert;
          read_word[STATUS_ECHO_CONV_LSB]             = i_status.echo_conv;
          read_word[STATUS_MARGIN_OK_LSB]             = i_status.margin_ok;
          read_word[STATUS_LOS_LSB]                   = i_status.los;
          read_word[STATUS_BURST_ACTIVE_LSB]          = i_status.burst_active;
          read_word[STATUS_SNAP_BUSY_LSB]             = i_status.snap_busy;
        end
        REG_ADDR_W'(ACTIVE_ADDR): begin
          read_word[ACTIVE_RATE_LSB+:ACTIVE_RATE_W]             = active_rate_r;
          read_word[ACTIVE_DATA_CONST_LSB+:ACTIVE_DATA_CONST_W] = active_const_r;
        end
        REG_ADDR_W'(AGC_ADDR): begin
          read_word[AGC_PGA_CODE_LSB+:AGC_PGA_CODE_W]     = i_status.pga_code;
          read_word[AGC_NORM_SHIFT_LSB+:AGC_NORM_SHIFT_W] = i_status.norm_shift;
          read_word[AGC_BETA_INDEX_LSB+:AGC_BETA_INDEX_W] = i_status.beta_index;
          read_word[AGC_ATTEN_LSB+:AGC_ATTEN_W]           = i_status.atten;
        end
        REG_ADDR_W'(GAIN_ADDR): begin
          read_word[GAIN_G_LSB+:GAIN_G_W]     = i_status.g;
          read_word[GAIN_CM1_LSB+:GAIN_CM1_W] = i_status.cm1;
        end
        REG_ADDR_W'(BETA_EFF_ADDR): begin
          read_word[BETA_EFF_VALUE_LSB+:BETA_EFF_VALUE_W] = i_status.beta_eff;
        end
        REG_ADDR_W'(MSE_ADDR): begin
          read_word[MSE_MSE_LSB+:MSE_MSE_W] = i_status.mse;
          read_word[MSE_SNR_LSB+:MSE_SNR_W] = i_status.snr;
        end
        REG_ADDR_W'(POWER_ADDR): begin
          read_word[POWER_RESID_LSB+:POWER_RESID_W] = i_status.resid_power;
          read_word[POWER_INPUT_LSB+:POWER_INPUT_W] = i_status.input_power;
        end
        REG_ADDR_W'(FREQ_ADDR): begin
          read_word[FREQ_VALUE_LSB+:FREQ_VALUE_W] = i_status.freq;
        end
        REG_ADDR_W'(PHASE_ADDR): begin
          read_word[PHASE_COUNT_LSB+:PHASE_COUNT_W]     = i_status.phase_count;
          read_word[PHASE_REALIGN_LSB+:PHASE_REALIGN_W] = i_status.realign_count;
        end
        REG_ADDR_W'(SNAP_STATUS_ADDR): begin
          read_word[SNAP_STATUS_IDX_LSB+:SNAP_STATUS_IDX_W] = i_status.snap_idx;
        end
        REG_ADDR_W'(IRQ_STATUS_ADDR): begin
          read_word[IRQ_NUM-1:0] = irq_status_r;
          writable               = 1'b1;
        end
        REG_ADDR_W'(IRQ_ENABLE_ADDR): begin
          read_word[IRQ_NUM-1:0] = irq_enable_r;
          writable               = 1'b1;
        end
        REG_ADDR_W'(TX_UNDERRUN_COUNT_ADDR): begin
          read_word[COUNTER_W-1:0]       = counter_r[COUNT_UNDERRUN];
          counter_select[COUNT_UNDERRUN] = 1'b1;
        end
        REG_ADDR_W'(RX_OVERFLOW_COUNT_ADDR): begin
          read_word[COUNTER_W-1:0]       = counter_r[COUNT_OVERFLOW];
          counter_select[COUNT_OVERFLOW] = 1'b1;
        end
        REG_ADDR_W'(TX_FLUSH_COUNT_ADDR): begin
          read_word[COUNTER_W-1:0]    = counter_r[COUNT_FLUSH];
          counter_select[COUNT_FLUSH] = 1'b1;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // A refused transfer has no effect.
  logic error;

  assign error = !mapped || (i_pwrite && !writable);
  assign snap_wait = access && !i_pwrite && in_snap && !snap_wait_r;
  assign write = access && i_pwrite && !error;
  assign read = access && !i_pwrite && !error && !snap_wait;

  // RESPONSE
  // The snapshot RAM is read from the address of the setup phase, so its word is
  // there in the second access cycle of a snapshot read.
  logic [31:0] read_word_r;
  logic error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_word_r <= '0;
      error_r     <= 1'b0;
    end else if (access && !snap_wait) begin
      read_word_r <= read ? read_word : '0;
      error_r     <= error;
    end
  end

  // Gated so that no transfer completes in the first cycle of a reset.
  assign o_pready  = ready_r && i_rst_n;
  assign o_pslverr = ready_r && error_r;
  assign o_prdata  = ready_r ? read_word_r : '0;

  // CONFIGURATION WORDS
  // Each word writes its strobed bytes straight from the bus, so no read of the
  // old word sits on the write path. A configuration word is always mapped and
  // writable, so its write needs none of the error decode either.
  localparam int BYTES = 4;

  logic [31:0] common_write_data;
  logic [CONST_W-1:0] shadow_const;

  always_comb begin
    common_write_data = i_pwdata;
    if (i_pwdata[CFG_COMMON_DATA_CONST_LSB+:CFG_COMMON_DATA_CONST_W] > CONST_W'(CONST_PAM32)) begin
      common_write_data[CFG_COMMON_DATA_CONST_LSB+:CFG_COMMON_DATA_CONST_W] = CONST_W'(CONST_PAM32);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int word = 0; word < CFG_WORDS; word++) begin
        cfg_word_r[word] <= CFG_RESET[word];
      end
    end else if (access && i_pwrite && in_cfg) begin
      for (int word = 0; word < CFG_WORDS; word++) begin
        for (int byte_lane = 0; byte_lane < BYTES; byte_lane++) begin
          if ((cfg_index == CFG_INDEX_W'(word)) && i_pstrb[byte_lane]) begin
            cfg_word_r[word][8*byte_lane+:8] <= CFG_MASK[word][8*byte_lane+:8]
                & ((word == CFG_COMMON_WORD) ? common_write_data[8*byte_lane+:8] : i_pwdata[8*byte_lane+:8]);
          end
        end
      end
    end
  end

  // COMMANDS
  logic ctrl_write;
  logic [31:0] ctrl_bits;
  logic soft_reset_r;
  logic [1:0] soft_count_r;
  logic retrain_r;
  logic apply_r;
  logic const_apply_r;
  logic snap_req_r;
  logic [RATE_W-1:0] shadow_rate;

  assign ctrl_write = write && (addr == REG_ADDR_W'(CTRL_ADDR)) && !soft_reset_r;
  assign ctrl_bits = i_pwdata & byte_mask;
  assign shadow_rate = cfg_word_r[CFG_COMMON_WORD][CFG_COMMON_RATE_LSB+:CFG_COMMON_RATE_W];
  assign shadow_const = cfg_word_r[CFG_COMMON_WORD][CFG_COMMON_DATA_CONST_LSB+:CFG_COMMON_DATA_CONST_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_reset_r   <= 1'b0;
      soft_count_r   <= '0;
      retrain_r      <= 1'b0;
      apply_r        <= 1'b0;
      const_apply_r  <= 1'b0;
      snap_req_r     <= 1'b0;
      active_rate_r  <= RATE_W'(CFG_COMMON_RATE_RESET);
      active_const_r <= CONST_W'(CFG_COMMON_DATA_CONST_RESET);
    end else begin
      retrain_r     <= 1'b0;
      apply_r       <= 1'b0;
      const_apply_r <= 1'b0;
      snap_req_r    <= 1'b0;

      if (soft_reset_r) begin
        soft_count_r <= soft_count_r - 1'b1;
        if (soft_count_r == '0) begin
          soft_reset_r <= 1'b0;
        end
      end

      if (ctrl_write) begin
        if (ctrl_bits[CTRL_SOFT_RESET_LSB]) begin
          soft_reset_r <= 1'b1;
          soft_count_r <= 2'(SOFT_RESET_CYCLES - 1);
        end else begin
          retrain_r  <= ctrl_bits[CTRL_RETRAIN_LSB];
          snap_req_r <= ctrl_bits[CTRL_SNAP_REQ_LSB];
          if (ctrl_bits[CTRL_APPLY_LSB]) begin
            apply_r        <= 1'b1;
            const_apply_r  <= (shadow_const != active_const_r);
            active_rate_r  <= shadow_rate;
            active_const_r <= shadow_const;
          end
        end
      end
    end
  end

  assign o_soft_reset  = soft_reset_r;
  assign o_retrain_cmd = retrain_r;
  assign o_apply       = apply_r;
  assign o_const_apply = const_apply_r;
  assign o_snap_req    = snap_req_r;

  // INTERRUPTS
  logic [IRQ_NUM-1:0] irq_events;
  logic [IRQ_NUM-1:0] irq_clear;

  assign irq_events = {
    i_events.snap_done,
    i_events.burst_start,
    i_events.tx_underrun,
    i_events.rx_overflow,
    i_events.data_up,
    i_events.retrain
  };
  assign irq_clear = (write && addr == REG_ADDR_W'(IRQ_STATUS_ADDR)) ? IRQ_NUM'(i_pwdata & byte_mask) : '0;

  // A new event wins over a clear in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_events;
      if (write && addr == REG_ADDR_W'(IRQ_ENABLE_ADDR)) begin
        irq_enable_r <= IRQ_NUM'((32'(irq_enable_r) & ~byte_mask) | (i_pwdata & byte_mask));
      end
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // COUNTERS
  // A read returns the count before this cycle's event, which then starts the new count.
  logic [COUNTER_NUM-1:0] counter_event;

  assign counter_event = {
    i_events.tx_flush_drop, i_events.rx_overflow, i_events.tx_underrun, i_events.sat
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int counter = 0; counter < COUNTER_NUM; counter++) begin
        counter_r[counter] <= '0;
      end
    end else begin
      for (int counter = 0; counter < COUNTER_NUM; counter++) begin
        if (read && counter_select[counter]) begin
          counter_r[counter] <= COUNTER_W'(counter_event[counter]);
        end else if (counter_event[counter] && (counter_r[counter] != '1)) begin
          counter_r[counter] <= counter_r[counter] + 1'b1;
        end
      end
    end
  end

  // CONFIGURATION OUTPUT
  always_comb begin
    o_cfg = '0;
    o_cfg.common.master = cfg_word_r[CFG_COMMON_WORD][CFG_COMMON_MASTER_LSB];
    o_cfg.common.rate = active_rate_r;
    o_cfg.common.data_const = const_e'(active_const_r);

    o_cfg.tx.gain = cfg_word_r[CFG_TX_WORD][CFG_TX_GAIN_LSB+:CFG_TX_GAIN_W];

    o_cfg.rxfe.sample_phase        = cfg_word_r[CFG_RXFE_WORD][CFG_RXFE_SAMPLE_PHASE_LSB+:CFG_RXFE_SAMPLE_PHASE_W];
    o_cfg.rxfe.dc_shift = cfg_word_r[CFG_RXFE_WORD][CFG_RXFE_DC_SHIFT_LSB+:CFG_RXFE_DC_SHIFT_W];
    o_cfg.rxfe.power_shift         = cfg_word_r[CFG_RXFE_WORD][CFG_RXFE_POWER_SHIFT_LSB+:CFG_RXFE_POWER_SHIFT_W];

    o_cfg.agc.power_target         = cfg_word_r[CFG_AGC0_WORD][CFG_AGC0_POWER_TARGET_LSB+:CFG_AGC0_POWER_TARGET_W];
    o_cfg.agc.hysteresis           = cfg_word_r[CFG_AGC0_WORD][CFG_AGC0_HYSTERESIS_LSB+:CFG_AGC0_HYSTERESIS_W];
    o_cfg.agc.interval = cfg_word_r[CFG_AGC0_WORD][CFG_AGC0_INTERVAL_LSB+:CFG_AGC0_INTERVAL_W];
    o_cfg.agc.norm_target          = cfg_word_r[CFG_AGC1_WORD][CFG_AGC1_NORM_TARGET_LSB+:CFG_AGC1_NORM_TARGET_W];
    o_cfg.agc.index_hysteresis     = cfg_word_r[CFG_AGC1_WORD][CFG_AGC1_INDEX_HYSTERESIS_LSB+:CFG_AGC1_INDEX_HYSTERESIS_W];
    o_cfg.agc.level_enable         = cfg_word_r[CFG_AGC2_WORD][CFG_AGC2_LEVEL_ENABLE_LSB+:CFG_AGC2_LEVEL_ENABLE_W];
    o_cfg.agc.level_shift          = cfg_word_r[CFG_AGC2_WORD][CFG_AGC2_LEVEL_SHIFT_LSB+:CFG_AGC2_LEVEL_SHIFT_W];
    o_cfg.agc.level_window         = cfg_word_r[CFG_AGC2_WORD][CFG_AGC2_LEVEL_WINDOW_LSB+:CFG_AGC2_LEVEL_WINDOW_W];
    o_cfg.agc.level_coarse         = cfg_word_r[CFG_AGC2_WORD][CFG_AGC2_LEVEL_COARSE_LSB+:CFG_AGC2_LEVEL_COARSE_W];
    o_cfg.agc.level_settle         = cfg_word_r[CFG_AGC2_WORD][CFG_AGC2_LEVEL_SETTLE_LSB+:CFG_AGC2_LEVEL_SETTLE_W];

    o_cfg.ec.mu_shift_0            = cfg_word_r[CFG_EC_MU_WORD][CFG_EC_MU_MU_SHIFT_0_LSB+:CFG_EC_MU_MU_SHIFT_0_W];
    o_cfg.ec.mu_shift_1            = cfg_word_r[CFG_EC_MU_WORD][CFG_EC_MU_MU_SHIFT_1_LSB+:CFG_EC_MU_MU_SHIFT_1_W];
    o_cfg.ec.mu_shift_2            = cfg_word_r[CFG_EC_MU_WORD][CFG_EC_MU_MU_SHIFT_2_LSB+:CFG_EC_MU_MU_SHIFT_2_W];
    o_cfg.ec.mu_shift_3            = cfg_word_r[CFG_EC_MU_WORD][CFG_EC_MU_MU_SHIFT_3_LSB+:CFG_EC_MU_MU_SHIFT_3_W];
    o_cfg.ec.leak_shift            = cfg_word_r[CFG_EC_LEAK_WORD][CFG_EC_LEAK_LEAK_SHIFT_LSB+:CFG_EC_LEAK_LEAK_SHIFT_W];
    o_cfg.ec.leak_interval         = cfg_word_r[CFG_EC_LEAK_WORD][CFG_EC_LEAK_LEAK_INTERVAL_LSB+:CFG_EC_LEAK_LEAK_INTERVAL_W];
    o_cfg.ec.step_boost_count      = cfg_word_r[CFG_EC_LEAK_WORD][CFG_EC_LEAK_BOOST_COUNT_LSB+:CFG_EC_LEAK_BOOST_COUNT_W];
    o_cfg.ec.step_boost_gear       = cfg_word_r[CFG_EC_LEAK_WORD][CFG_EC_LEAK_BOOST_GEAR_LSB+:CFG_EC_LEAK_BOOST_GEAR_W];
    o_cfg.ec.err_clip              = cfg_word_r[CFG_EC_CLIP_WORD][CFG_EC_CLIP_ERR_CLIP_LSB+:CFG_EC_CLIP_ERR_CLIP_W];
    o_cfg.ec.settle_max            = cfg_word_r[CFG_EC_CLIP_WORD][CFG_EC_CLIP_SETTLE_MAX_LSB+:CFG_EC_CLIP_SETTLE_MAX_W];
    o_cfg.ec.settle_time           = cfg_word_r[CFG_EC_CLIP_WORD][CFG_EC_CLIP_SETTLE_TIME_LSB+:CFG_EC_CLIP_SETTLE_TIME_W];
    o_cfg.ec.step_learn_shift = cfg_word_r[CFG_EC_STEP_WORD][CFG_EC_STEP_LEARN_SHIFT_LSB+:CFG_EC_STEP_LEARN_SHIFT_W];
    o_cfg.ec.step_learn_hold = cfg_word_r[CFG_EC_STEP_WORD][CFG_EC_STEP_HOLD_LSB+:CFG_EC_STEP_HOLD_W];
    o_cfg.ec.step_leak_shift = cfg_word_r[CFG_EC_STEP_WORD][CFG_EC_STEP_LEAK_SHIFT_LSB+:CFG_EC_STEP_LEAK_SHIFT_W];
    o_cfg.ec.step_leak_interval = cfg_word_r[CFG_EC_STEP_WORD][CFG_EC_STEP_LEAK_INTERVAL_LSB+:CFG_EC_STEP_LEAK_INTERVAL_W];
    o_cfg.ec.step_learn_window = cfg_word_r[CFG_EC_STEP_WINDOW_WORD][CFG_EC_STEP_WINDOW_VALUE_LSB+:CFG_EC_STEP_WINDOW_VALUE_W];

    o_cfg.dfe.ffe_mu_shift_0       = cfg_word_r[CFG_FFE_MU_WORD][CFG_FFE_MU_MU_SHIFT_0_LSB+:CFG_FFE_MU_MU_SHIFT_0_W];
    o_cfg.dfe.ffe_mu_shift_1       = cfg_word_r[CFG_FFE_MU_WORD][CFG_FFE_MU_MU_SHIFT_1_LSB+:CFG_FFE_MU_MU_SHIFT_1_W];
    o_cfg.dfe.ffe_mu_shift_2       = cfg_word_r[CFG_FFE_MU_WORD][CFG_FFE_MU_MU_SHIFT_2_LSB+:CFG_FFE_MU_MU_SHIFT_2_W];
    o_cfg.dfe.ffe_mu_shift_3       = cfg_word_r[CFG_FFE_MU_WORD][CFG_FFE_MU_MU_SHIFT_3_LSB+:CFG_FFE_MU_MU_SHIFT_3_W];
    o_cfg.dfe.fbf_mu_shift_0       = cfg_word_r[CFG_FBF_MU_WORD][CFG_FBF_MU_MU_SHIFT_0_LSB+:CFG_FBF_MU_MU_SHIFT_0_W];
    o_cfg.dfe.fbf_mu_shift_1       = cfg_word_r[CFG_FBF_MU_WORD][CFG_FBF_MU_MU_SHIFT_1_LSB+:CFG_FBF_MU_MU_SHIFT_1_W];
    o_cfg.dfe.fbf_mu_shift_2       = cfg_word_r[CFG_FBF_MU_WORD][CFG_FBF_MU_MU_SHIFT_2_LSB+:CFG_FBF_MU_MU_SHIFT_2_W];
    o_cfg.dfe.fbf_mu_shift_3       = cfg_word_r[CFG_FBF_MU_WORD][CFG_FBF_MU_MU_SHIFT_3_LSB+:CFG_FBF_MU_MU_SHIFT_3_W];
    o_cfg.dfe.g_mu_shift_0         = cfg_word_r[CFG_G_MU_WORD][CFG_G_MU_MU_SHIFT_0_LSB+:CFG_G_MU_MU_SHIFT_0_W];
    o_cfg.dfe.g_mu_shift_1         = cfg_word_r[CFG_G_MU_WORD][CFG_G_MU_MU_SHIFT_1_LSB+:CFG_G_MU_MU_SHIFT_1_W];
    o_cfg.dfe.g_mu_shift_2         = cfg_word_r[CFG_G_MU_WORD][CFG_G_MU_MU_SHIFT_2_LSB+:CFG_G_MU_MU_SHIFT_2_W];
    o_cfg.dfe.g_mu_shift_3         = cfg_word_r[CFG_G_MU_WORD][CFG_G_MU_MU_SHIFT_3_LSB+:CFG_G_MU_MU_SHIFT_3_W];
    o_cfg.dfe.leak_shift           = cfg_word_r[CFG_DFE_LEAK_WORD][CFG_DFE_LEAK_LEAK_SHIFT_LSB+:CFG_DFE_LEAK_LEAK_SHIFT_W];
    o_cfg.dfe.leak_interval        = cfg_word_r[CFG_DFE_LEAK_WORD][CFG_DFE_LEAK_LEAK_INTERVAL_LSB+:CFG_DFE_LEAK_LEAK_INTERVAL_W];
    o_cfg.dfe.settle_max           = cfg_word_r[CFG_DFE_LEAK_WORD][CFG_DFE_LEAK_SETTLE_MAX_LSB+:CFG_DFE_LEAK_SETTLE_MAX_W];
    o_cfg.dfe.settle_time          = cfg_word_r[CFG_DFE_LEAK_WORD][CFG_DFE_LEAK_SETTLE_TIME_LSB+:CFG_DFE_LEAK_SETTLE_TIME_W];
    o_cfg.dfe.g_init = cfg_word_r[CFG_DFE_WORD][CFG_DFE_G_INIT_LSB+:CFG_DFE_G_INIT_W];
    o_cfg.dfe.err_large = cfg_word_r[CFG_DFE_WORD][CFG_DFE_ERR_LARGE_LSB+:CFG_DFE_ERR_LARGE_W];

    o_cfg.ted.mm_negate = cfg_word_r[CFG_TED_WORD][CFG_TED_MM_NEGATE_LSB];
    o_cfg.ted.mm_shift = cfg_word_r[CFG_TED_WORD][CFG_TED_MM_SHIFT_LSB+:CFG_TED_MM_SHIFT_W];
    o_cfg.ted.eq_negate = cfg_word_r[CFG_TED_WORD][CFG_TED_EQ_NEGATE_LSB];
    o_cfg.ted.eq_shift = cfg_word_r[CFG_TED_WORD][CFG_TED_EQ_SHIFT_LSB+:CFG_TED_EQ_SHIFT_W];
    o_cfg.ted.beta_slew = cfg_word_r[CFG_TED_WORD][CFG_TED_BETA_SLEW_LSB+:CFG_TED_BETA_SLEW_W];
    for (int entry = 0; entry < BETA_NUM; entry++) begin
      o_cfg.ted.beta_table[entry*C_W+:C_W] = cfg_word_r[CFG_BETA_WORD+entry][CFG_BETA_VALUE_LSB+:CFG_BETA_VALUE_W];
    end

    o_cfg.tloop.kp_shift_0 = cfg_word_r[CFG_KP_WORD][CFG_KP_SHIFT_0_LSB+:CFG_KP_SHIFT_0_W];
    o_cfg.tloop.kp_shift_1 = cfg_word_r[CFG_KP_WORD][CFG_KP_SHIFT_1_LSB+:CFG_KP_SHIFT_1_W];
    o_cfg.tloop.kp_shift_2 = cfg_word_r[CFG_KP_WORD][CFG_KP_SHIFT_2_LSB+:CFG_KP_SHIFT_2_W];
    o_cfg.tloop.kp_shift_3 = cfg_word_r[CFG_KP_WORD][CFG_KP_SHIFT_3_LSB+:CFG_KP_SHIFT_3_W];
    o_cfg.tloop.ki_shift_0 = cfg_word_r[CFG_KI_WORD][CFG_KI_SHIFT_0_LSB+:CFG_KI_SHIFT_0_W];
    o_cfg.tloop.ki_shift_1 = cfg_word_r[CFG_KI_WORD][CFG_KI_SHIFT_1_LSB+:CFG_KI_SHIFT_1_W];
    o_cfg.tloop.ki_shift_2 = cfg_word_r[CFG_KI_WORD][CFG_KI_SHIFT_2_LSB+:CFG_KI_SHIFT_2_W];
    o_cfg.tloop.ki_shift_3 = cfg_word_r[CFG_KI_WORD][CFG_KI_SHIFT_3_LSB+:CFG_KI_SHIFT_3_W];
    o_cfg.tloop.dead_band          = cfg_word_r[CFG_TLOOP_WORD][CFG_TLOOP_DEAD_BAND_LSB+:CFG_TLOOP_DEAD_BAND_W];
    o_cfg.tloop.min_step_interval  = cfg_word_r[CFG_TLOOP_WORD][CFG_TLOOP_MIN_STEP_INTERVAL_LSB+:CFG_TLOOP_MIN_STEP_INTERVAL_W];
    o_cfg.tloop.freq_limit = cfg_word_r[CFG_TLOOP_WORD][CFG_TLOOP_FREQ_LIMIT_LSB+:CFG_TLOOP_FREQ_LIMIT_W];
    o_cfg.tloop.dither_steps = cfg_word_r[CFG_DITHER_WORD][CFG_DITHER_STEPS_LSB+:CFG_DITHER_STEPS_W];
    o_cfg.tloop.dither_interval = cfg_word_r[CFG_DITHER_WORD][CFG_DITHER_INTERVAL_LSB+:CFG_DITHER_INTERVAL_W];

    o_cfg.seq.quiet_time           = cfg_word_r[CFG_QUIET_TIME_WORD][CFG_QUIET_TIME_VALUE_LSB+:CFG_QUIET_TIME_VALUE_W];
    o_cfg.seq.p1_time = cfg_word_r[CFG_P1_TIME_WORD][CFG_P1_TIME_VALUE_LSB+:CFG_P1_TIME_VALUE_W];
    o_cfg.seq.p1_limit             = cfg_word_r[CFG_P1_LIMIT_WORD][CFG_P1_LIMIT_VALUE_LSB+:CFG_P1_LIMIT_VALUE_W];
    o_cfg.seq.p2_limit             = cfg_word_r[CFG_P2_LIMIT_WORD][CFG_P2_LIMIT_VALUE_LSB+:CFG_P2_LIMIT_VALUE_W];
    o_cfg.seq.p3a_time             = cfg_word_r[CFG_P3A_TIME_WORD][CFG_P3A_TIME_VALUE_LSB+:CFG_P3A_TIME_VALUE_W];
    o_cfg.seq.p3b_limit            = cfg_word_r[CFG_P3B_LIMIT_WORD][CFG_P3B_LIMIT_VALUE_LSB+:CFG_P3B_LIMIT_VALUE_W];
    o_cfg.seq.agc_time             = cfg_word_r[CFG_AGC_TIME_WORD][CFG_AGC_TIME_VALUE_LSB+:CFG_AGC_TIME_VALUE_W];
    o_cfg.seq.gear_time_1          = cfg_word_r[CFG_GEAR_TIME1_WORD][CFG_GEAR_TIME1_VALUE_LSB+:CFG_GEAR_TIME1_VALUE_W];
    o_cfg.seq.gear_time_2          = cfg_word_r[CFG_GEAR_TIME2_WORD][CFG_GEAR_TIME2_VALUE_LSB+:CFG_GEAR_TIME2_VALUE_W];
    o_cfg.seq.gear_time_3          = cfg_word_r[CFG_GEAR_TIME3_WORD][CFG_GEAR_TIME3_VALUE_LSB+:CFG_GEAR_TIME3_VALUE_W];
    o_cfg.seq.handover_time        = cfg_word_r[CFG_HANDOVER_TIME_WORD][CFG_HANDOVER_TIME_VALUE_LSB+:CFG_HANDOVER_TIME_VALUE_W];
    o_cfg.seq.ready_count          = cfg_word_r[CFG_READY_COUNT_WORD][CFG_READY_COUNT_VALUE_LSB+:CFG_READY_COUNT_VALUE_W];
    o_cfg.seq.margin_time          = cfg_word_r[CFG_MARGIN_TIME_WORD][CFG_MARGIN_TIME_VALUE_LSB+:CFG_MARGIN_TIME_VALUE_W];
    o_cfg.seq.track_mm_z = cfg_word_r[CFG_SEQ_WORD][CFG_SEQ_TRACK_MM_Z_LSB];
    o_cfg.seq.master_loop_gear = cfg_word_r[CFG_SEQ_WORD][CFG_SEQ_MASTER_LOOP_GEAR_LSB+:CFG_SEQ_MASTER_LOOP_GEAR_W];
    o_cfg.seq.settle_time = cfg_word_r[CFG_SETTLE_TIME_WORD][CFG_SETTLE_TIME_VALUE_LSB+:CFG_SETTLE_TIME_VALUE_W];
    o_cfg.seq.freq_window = cfg_word_r[CFG_FREQ_HOLD_WORD][CFG_FREQ_HOLD_WINDOW_LSB+:CFG_FREQ_HOLD_WINDOW_W];
    o_cfg.seq.freq_band = cfg_word_r[CFG_FREQ_HOLD_WORD][CFG_FREQ_HOLD_BAND_LSB+:CFG_FREQ_HOLD_BAND_W];
    o_cfg.seq.handover_limit = cfg_word_r[CFG_HANDOVER_LIMIT_WORD][CFG_HANDOVER_LIMIT_VALUE_LSB+:CFG_HANDOVER_LIMIT_VALUE_W];

    o_cfg.mon.mse_shift = cfg_word_r[CFG_MON0_WORD][CFG_MON0_MSE_SHIFT_LSB+:CFG_MON0_MSE_SHIFT_W];
    o_cfg.mon.entry_guard = cfg_word_r[CFG_MON0_WORD][CFG_MON0_ENTRY_GUARD_LSB+:CFG_MON0_ENTRY_GUARD_W];
    o_cfg.mon.power_shift          = cfg_word_r[CFG_MON0_WORD][CFG_MON0_POWER_SHIFT_LSB+:CFG_MON0_POWER_SHIFT_W];
    o_cfg.mon.burst_window         = cfg_word_r[CFG_MON0_WORD][CFG_MON0_BURST_WINDOW_LSB+:CFG_MON0_BURST_WINDOW_W];
    o_cfg.mon.burst_count          = cfg_word_r[CFG_MON0_WORD][CFG_MON0_BURST_COUNT_LSB+:CFG_MON0_BURST_COUNT_W];
    o_cfg.mon.margin_mse           = cfg_word_r[CFG_MON1_WORD][CFG_MON1_MARGIN_MSE_LSB+:CFG_MON1_MARGIN_MSE_W];
    o_cfg.mon.echo_ratio           = cfg_word_r[CFG_MON1_WORD][CFG_MON1_ECHO_RATIO_LSB+:CFG_MON1_ECHO_RATIO_W];
    o_cfg.mon.los_level = cfg_word_r[CFG_LOS_WORD][CFG_LOS_LEVEL_LSB+:CFG_LOS_LEVEL_W];
    o_cfg.mon.los_time = cfg_word_r[CFG_LOS_WORD][CFG_LOS_TIME_LSB+:CFG_LOS_TIME_W];
    o_cfg.mon.burst_limit          = cfg_word_r[CFG_BURST_LIMIT_WORD][CFG_BURST_LIMIT_VALUE_LSB+:CFG_BURST_LIMIT_VALUE_W];
  end

  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, i_paddr[1:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready)
  else $error("ready held for more than one cycle");

  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable)
  else $error("ready outside an access phase");

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable && $stable(
      i_paddr[REG_ADDR_W-1:2]
  ) && $stable(
      i_pwrite
  ))
  else $error("setup phase not followed by its access phase");

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ))
  else $error("APB request changed before ready");

  a_const_apply_with_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_const_apply |-> o_apply)
  else $error("constellation apply without apply");

  a_active_const_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_const_r <= CONST_W'(CONST_PAM32))
  else $error("active constellation code out of range");

  a_soft_reset_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_soft_reset
  ) |-> o_soft_reset [* SOFT_RESET_CYCLES] ##1 !o_soft_reset)
  else $error("soft reset pulse of the wrong length");

  f_no_ready_in_reset :
  assert property (@(posedge i_clk) i_rst_n || !o_pready);
`endif

endmodule
