// Symbol-rate echo canceller with 240 taps on twelve lanes and sign-data LMS.
module gdf_ec
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t  i_cfg,
    input mode_t i_mode,

    // Transmit symbols from the mapper
    input logic   i_tx_valid,
    input level_t i_tx_level,
    input idx_t   i_tx_idx,

    // Receive samples
    input logic  i_rx_valid,
    input line_t i_rx_sample,
    input idx_t  i_rx_idx,

    // Equalizer error
    input logic                    i_dfe_err_valid,
    input z_t                      i_dfe_err,
    input idx_t                    i_dfe_err_idx,
    input logic                    i_dfe_err_large,
    input logic [     G_EXP_W-1:0] i_g_exp,
    input logic [NORM_SHIFT_W-1:0] i_norm_shift,

    input logic i_freeze,
    input logic i_snap_hold,
    input logic i_realign,
    input logic i_realign_dir,
    input logic i_step_done,
    input logic i_step_dir,

    output logic              o_res_valid,
    output line_t             o_residual,
    output idx_t              o_res_idx,
    output logic              o_realign_overrun,
    output logic signed [3:0] o_realign_count,

    // Coefficient snapshot
    input  logic                   i_snap_rd,
    input  logic [SNAP_ADDR_W-1:0] i_snap_addr,
    output logic [     SNAP_W-1:0] o_snap_data,

    output logic o_sat_coef,
    output logic o_sat_step,
    output logic o_sat_resid,
    output logic o_sat_err_clip
);

  localparam int LANES = EC_LANES;
  localparam int SLOTS = EC_SLOTS;
  localparam int TAPS = EC_TAPS;
  localparam int DEPTH = EC_HIST_DEPTH;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int SLOT_W = $clog2(SLOTS + 1);
  localparam int LANE_W = $clog2(LANES);
  localparam int TAP_W = $clog2(TAPS);
  localparam int POS_W = $clog2(SLOTS);
  localparam int PROD_W = EC_COEF_W + LEVEL_W;
  localparam int ERR_W = EC_ERR_W;
  localparam int COUNT_W = 5;  // passes since pairing, saturating
  localparam int RECORDS = 32;
  localparam int REC_W = $clog2(RECORDS);
  localparam int RANGE = EC_REALIGN_RANGE;
  localparam int RECIP = 171;  // floor(x * 171 / 2048) = floor(x / 12) for x < 288
  localparam int RECIP_SHIFT = 11;
  localparam int SPACE_W = 5;
  localparam int LEARN_W = ERR_W + EC_STEP_FRAC;
  localparam int SETTLE_W = EC_SETTLE_W;
  localparam int SETTLE_TIME_LSB = EC_SETTLE_UNIT;
  localparam int SETTLE_COUNT_W = 8 + EC_SETTLE_UNIT + (1 << EC_SETTLE_W) - 1;
  localparam int LEARN_HOLD_W = 8 + EC_LEARN_HOLD_UNIT;

  typedef logic signed [3:0] pos_t;
  typedef logic signed [EC_STEPS_W-1:0] steps_t;

  // PASS START
  logic                        quiet;
  logic                        tx_seen;
  logic   [        ADDR_W-1:0] last_addr;

  logic                        paired_r;
  logic   [        ADDR_W-1:0] pair_addr_r;
  pos_t                        realign_pos_r;
  logic   [       COUNT_W-1:0] pass_count_r;
  logic                        pend_r;
  logic                        pend_up_r;
  logic   [               7:0] boost_r;
  logic   [               7:0] leak_count_r;
  logic   [               7:0] step_leak_count_r;
  logic   [      SETTLE_W-1:0] settle_r;
  logic   [SETTLE_COUNT_W-1:0] settle_count_r;
  logic   [  LEARN_HOLD_W-1:0] hold_r;
  logic   [        GEAR_W-1:0] hold_gear_r;
  logic                        hold_dfe_r;
  logic                        learned_r;
  pos_t                        record_r          [RECORDS];
  logic                        record_en_r       [RECORDS];  // the pass subtracted its estimate
  logic                        record_ahead_r    [RECORDS];  // tap 0 of the pass was not sent yet

  steps_t                      comp;
  logic                        pend;
  logic                        pend_up;
  logic                        pass_clear;
  logic                        pass_set;
  logic                        pass_paired;
  logic                        realign_try;
  pos_t                        realign_next;
  logic                        realign_ok;
  logic                        overrun;
  pos_t                        pos_new;
  logic   [        ADDR_W-1:0] addr_new;
  logic   [          ADDR_W:0] addr_sum;
  logic   [       COUNT_W-1:0] count_new;
  logic   [        ADDR_W-1:0] next_addr;
  logic                        ahead;
  logic                        boost_load;
  logic   [               7:0] boost_eff;
  logic                        boosted;
  logic   [        GEAR_W-1:0] gear;
  logic   [       SHIFT_W-1:0] mu_gear;
  logic   [         SHIFT_W:0] mu_sum;
  logic   [       SHIFT_W-1:0] mu_shift;
  logic                        comp_restart;
  logic                        learn_ok;
  logic                        settle_pass;
  logic                        settle_restart;
  logic                        settle_counting;
  logic   [SETTLE_COUNT_W-1:0] settle_count;
  logic   [SETTLE_COUNT_W-1:0] settle_limit;
  logic                        settle_up;
  logic                        adapt;
  logic                        leak_on;
  logic                        leak_pass;
  logic                        step_leak_on;
  logic                        step_leak_pass;
  logic   [               4:0] delay;

  assign quiet   = i_mode.phase == PHASE_QUIET;
  assign pend    = pend_r || i_realign;
  assign pend_up = i_realign ? i_realign_dir : pend_up_r;

  always_comb begin
    pass_clear   = quiet || (!paired_r && !tx_seen);
    pass_set     = !quiet && !paired_r && tx_seen;
    pass_paired  = !quiet && paired_r;

    // realign
    realign_try  = pend && pass_paired;
    realign_next = pend_up ? realign_pos_r + 4'sd1 : realign_pos_r - 4'sd1;
    realign_ok   = realign_try && realign_next >= -4'(RANGE) && realign_next <= 4'(RANGE);
    overrun      = realign_try && !realign_ok;

    // pairing
    pos_new      = '0;
    addr_new     = pair_addr_r;
    addr_sum     = '0;
    count_new    = '0;
    if (pass_set) begin
      addr_sum  = (ADDR_W + 1)'(last_addr) + (ADDR_W + 1)'(DEPTH - EC_PAIR_MARGIN);
      count_new = COUNT_W'(1);
    end else if (pass_paired) begin
      pos_new  = realign_ok ? realign_next : realign_pos_r;
      addr_sum = (ADDR_W + 1)'(pair_addr_r) + (ADDR_W + 1)'(1);
      if (realign_ok) begin
        addr_sum = pend_up ? addr_sum + 1'b1 : addr_sum - 1'b1;
      end
      count_new = (pass_count_r == '1) ? pass_count_r : pass_count_r + 1'b1;
    end
    if (pass_set || pass_paired) begin
      addr_new = (addr_sum >= (ADDR_W + 1)'(DEPTH)) ? ADDR_W'(addr_sum - (ADDR_W + 1)'(DEPTH))
                                                    : ADDR_W'(addr_sum);
    end

    // Tap 0 may pair with the symbol after the newest one written, which was not sent when
    // the sample was taken. That tap then multiplies zero.
    next_addr  = (last_addr == ADDR_W'(DEPTH - 1)) ? '0 : last_addr + 1'b1;
    ahead      = pass_paired && addr_new == next_addr;

    // boost and gear
    boost_load = i_step_done && i_mode.master;
    boost_eff  = boost_load ? i_cfg.ec.step_boost_count : boost_r;
    boosted    = boost_eff != '0;
    gear       = i_mode.ec_gear;
    if (boosted && i_cfg.ec.step_boost_gear < i_mode.ec_gear) begin
      gear = i_cfg.ec.step_boost_gear;
    end
    unique case (gear)
      2'd0: mu_gear = i_cfg.ec.mu_shift_0;
      2'd1: mu_gear = i_cfg.ec.mu_shift_1;
      2'd2: mu_gear = i_cfg.ec.mu_shift_2;
      2'd3: mu_gear = i_cfg.ec.mu_shift_3;
    endcase

    // adaptation, settling and leakage
    adapt = !pass_clear && i_mode.ec_enable && i_mode.ec_adapt && !i_freeze && !i_snap_hold;

    // Until the step taps have learned, a master step restarts the settling, because the
    // canceller has to follow the step alone.
    comp_restart = comp != '0 && !learned_r;
    learn_ok = hold_r >= {i_cfg.ec.step_learn_hold, EC_LEARN_HOLD_UNIT'(0)};
    settle_pass = adapt && !boosted && !comp_restart && i_mode.ec_err_dfe &&
        i_mode.ec_gear == GEAR_W'(3) && i_mode.phase == PHASE_4;
    settle_restart = comp_restart || (adapt && !boosted && !settle_pass);
    settle_count = settle_count_r + 1'b1;
    settle_limit = SETTLE_COUNT_W'(i_cfg.ec.settle_time) << (SETTLE_TIME_LSB + 32'(settle_r));
    settle_counting = settle_pass && settle_r < i_cfg.ec.settle_max;
    settle_up = settle_counting && settle_count >= settle_limit;
    mu_sum = (SHIFT_W + 1)'(mu_gear);
    if (settle_pass) begin
      mu_sum = mu_sum + (SHIFT_W + 1)'(settle_r);
    end
    mu_shift = mu_sum[SHIFT_W] ? '1 : mu_sum[SHIFT_W-1:0];

    leak_on = adapt && i_cfg.ec.leak_interval != '0;
    leak_pass = leak_on && (leak_count_r >= i_cfg.ec.leak_interval - 8'd1);
    step_leak_on = adapt && i_cfg.ec.step_leak_interval != '0;
    step_leak_pass = step_leak_on && (step_leak_count_r >= i_cfg.ec.step_leak_interval - 8'd1);

    delay = i_mode.ec_err_dfe ? 5'(EC_DFE_ERR_DELAY) : 5'(EC_OWN_ERR_DELAY);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paired_r          <= 1'b0;
      pair_addr_r       <= '0;
      realign_pos_r     <= '0;
      pass_count_r      <= '0;
      pend_r            <= 1'b0;
      pend_up_r         <= 1'b0;
      boost_r           <= '0;
      leak_count_r      <= '0;
      step_leak_count_r <= '0;
      settle_r          <= '0;
      settle_count_r    <= '0;
      hold_r            <= '0;
      hold_gear_r       <= '0;
      hold_dfe_r        <= 1'b0;
    end else if (i_rx_valid) begin
      hold_gear_r <= i_mode.ec_gear;
      hold_dfe_r <= i_mode.ec_err_dfe;
      pend_r <= 1'b0;
      boost_r <= boosted ? boost_eff - 8'd1 : boost_eff;
      if (pass_clear) begin
        paired_r          <= 1'b0;
        realign_pos_r     <= '0;
        pass_count_r      <= '0;
        leak_count_r      <= '0;
        step_leak_count_r <= '0;
        settle_r          <= '0;
        settle_count_r    <= '0;
        hold_r            <= '0;
      end else begin
        paired_r      <= 1'b1;
        pair_addr_r   <= addr_new;
        realign_pos_r <= pos_new;
        pass_count_r  <= count_new;
        if (leak_on) begin
          leak_count_r <= leak_pass ? '0 : leak_count_r + 8'd1;
        end
        if (step_leak_on) begin
          step_leak_count_r <= step_leak_pass ? '0 : step_leak_count_r + 8'd1;
        end
        if (settle_up || settle_restart) begin
          settle_count_r <= '0;
        end else if (settle_counting) begin
          settle_count_r <= settle_count;
        end
        if (settle_restart) begin
          settle_r <= '0;
        end else if (settle_up) begin
          settle_r <= settle_r + 1'b1;
        end
        if (i_mode.ec_gear != hold_gear_r || i_mode.ec_err_dfe != hold_dfe_r) begin
          hold_r <= '0;
        end else if (adapt && hold_r != '1) begin
          hold_r <= hold_r + 1'b1;
        end
      end
    end else begin
      if (i_realign) begin
        pend_r    <= 1'b1;
        pend_up_r <= i_realign_dir;
      end
      if (boost_load) begin
        boost_r <= i_cfg.ec.step_boost_count;
      end
    end
  end

  // MASTER STEPS
  logic err_learn;
  logic err_up;
  logic pass_learns;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RECORDS; r++) begin
        record_r[r]    <= '0;
        record_en_r[r] <= 1'b0;
        record_ahead_r[r] <= 1'b0;
      end
    end else if (i_rx_valid) begin
      record_r[i_rx_idx[REC_W-1:0]]    <= pos_new;
      record_en_r[i_rx_idx[REC_W-1:0]] <= i_mode.ec_enable;
      record_ahead_r[i_rx_idx[REC_W-1:0]] <= ahead;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_realign_overrun <= 1'b0;
    end else begin
      o_realign_overrun <= i_rx_valid && overrun;
    end
  end

  assign o_realign_count = realign_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      learned_r <= 1'b0;
    end else if (i_rx_valid && pass_clear) begin
      learned_r <= 1'b0;
    end else if (pass_learns) begin
      learned_r <= 1'b1;
    end
  end

  // STAGE 1: ERROR AND RECORD LOOKUP
  typedef struct packed {
    logic               valid;
    idx_t               idx;
    line_t              rx;
    logic               subtract;
    logic               clear;
    logic               adapt;
    logic               leak;
    logic [SHIFT_W-1:0] leak_shift;
    logic [SHIFT_W-1:0] mu_shift;
    logic               src_dfe;
    logic               burst_arm;
    idx_t               err_idx;
    logic [4:0]         delay;
    logic               count_ok;
    logic [ADDR_W-1:0]  addr;
    pos_t               pos;
    logic               realign;
    logic               realign_up;
    logic               ahead;
    steps_t             comp;
    logic               step_en;
    logic               step_leak;
    logic [SHIFT_W-1:0] step_leak_shift;
    logic [SHIFT_W-1:0] learn_shift;
  } stage1_t;

  stage1_t s1_r;

  gdf_ec_step u_step (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_step_done   (i_step_done),
      .i_step_dir    (i_step_dir),
      .i_rx_valid    (i_rx_valid),
      .i_rx_slot     (i_rx_idx[REC_W-1:0]),
      .i_clear       (pass_clear),
      .i_step_en     (i_mode.ec_step_en),
      .i_snap_hold   (i_snap_hold),
      .i_learn_ok    (learn_ok),
      .i_window      (i_cfg.ec.step_learn_window),
      .o_comp        (comp),
      .i_lookup_slot (s1_r.err_idx[REC_W-1:0]),
      .o_lookup_learn(err_learn),
      .o_lookup_up   (err_up)
  );


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r <= '0;
    end else begin
      s1_r.valid <= i_rx_valid;
      if (i_rx_valid) begin
        s1_r.idx             <= i_rx_idx;
        s1_r.rx              <= i_rx_sample;
        s1_r.subtract        <= i_mode.ec_enable;
        s1_r.clear           <= pass_clear;
        s1_r.adapt           <= adapt;
        s1_r.leak            <= leak_pass;
        s1_r.leak_shift      <= i_cfg.ec.leak_shift;
        s1_r.mu_shift        <= mu_shift;
        s1_r.src_dfe         <= i_mode.ec_err_dfe;
        s1_r.burst_arm       <= i_mode.burst_arm;
        s1_r.err_idx         <= i_rx_idx - idx_t'(delay);
        s1_r.delay           <= delay;
        s1_r.count_ok        <= count_new > COUNT_W'(delay);
        s1_r.addr            <= addr_new;
        s1_r.pos             <= pos_new;
        s1_r.realign         <= realign_ok;
        s1_r.realign_up      <= pend_up;
        s1_r.ahead           <= ahead;
        s1_r.comp            <= comp;
        s1_r.step_en         <= i_mode.ec_step_en;
        s1_r.step_leak       <= step_leak_pass;
        s1_r.step_leak_shift <= i_cfg.ec.step_leak_shift;
        s1_r.learn_shift     <= i_cfg.ec.step_learn_shift;
      end
    end
  end

  logic signed [ERR_W-1:0] err;
  logic                    err_clipped;
  logic                    err_present;
  idx_t                    err_found_idx;
  logic                    dfe_store;
  idx_t                    dfe_store_idx;
  logic                    res_valid;
  line_t                   residual;
  idx_t                    res_idx;

  gdf_ec_err u_err (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_err_clip     (i_cfg.ec.err_clip),
      .i_freeze       (i_freeze),
      .i_dfe_valid    (i_dfe_err_valid),
      .i_dfe_err      (i_dfe_err),
      .i_dfe_idx      (i_dfe_err_idx),
      .i_dfe_large    (i_dfe_err_large),
      .i_g_exp        (i_g_exp),
      .i_norm_shift   (i_norm_shift),
      .i_res_valid    (res_valid),
      .i_residual     (residual),
      .i_res_idx      (res_idx),
      .i_lookup       (s1_r.valid),
      .i_lookup_idx   (s1_r.err_idx),
      .i_lookup_dfe   (s1_r.src_dfe),
      .i_burst_arm    (s1_r.burst_arm),
      .o_err          (err),
      .o_err_clipped  (err_clipped),
      .o_err_present  (err_present),
      .o_err_idx      (err_found_idx),
      .o_dfe_store    (dfe_store),
      .o_dfe_store_idx(dfe_store_idx)
  );

  // STAGE 2: STEP AND REGRESSOR PAIRING
  typedef struct packed {
    stage1_t base;
    pos_t    err_pos;
    logic    err_pass_en;
    logic    err_ahead;
    logic    err_learn;
    logic    err_up;
  } stage2_t;

  stage2_t s2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_r <= '0;
    end else begin
      s2_r.base.valid <= s1_r.valid;
      if (s1_r.valid) begin
        s2_r.base        <= s1_r;
        // A record from before the pairing is stale, and the current position keeps the
        // regressor address in range for a pass that makes no update.
        s2_r.err_pos     <= s1_r.count_ok ? record_r[s1_r.err_idx[REC_W-1:0]] : s1_r.pos;
        s2_r.err_pass_en <= record_en_r[s1_r.err_idx[REC_W-1:0]];
        s2_r.err_ahead   <= record_ahead_r[s1_r.err_idx[REC_W-1:0]];
        s2_r.err_learn   <= err_learn;
        s2_r.err_up      <= err_up;
      end
    end
  end

  logic                     upd_en;
  logic signed [ ERR_W-1:0] step;
  logic signed [   ERR_W:0] step_sum;
  logic signed [ADDR_W+1:0] upd_addr_calc;
  logic        [ADDR_W-1:0] upd_addr;
  pos_t                     zero_pos;
  logic signed [ TAP_W+1:0] zero_tap_calc;
  logic        [ TAP_W-1:0] zero_tap;
  logic        [ TAP_W+7:0] zero_prod;
  logic        [SLOT_W-1:0] zero_slot;
  logic        [LANE_W-1:0] zero_lane;

  always_comb begin
    upd_en = s2_r.base.adapt && err_present && s2_r.base.count_ok && s2_r.err_pass_en;
    pass_learns = s2_r.base.valid && upd_en && s2_r.base.step_en && s2_r.err_learn;

    // round half up, exact for a shift of zero
    if (s2_r.base.mu_shift == '0) begin
      step     = err;
      step_sum = '0;
    end else if (s2_r.base.mu_shift >= SHIFT_W'(ERR_W)) begin
      step     = '0;
      step_sum = '0;
    end else begin
      step_sum = (ERR_W + 1)'(err) + ((ERR_W + 1)'(1) <<< (s2_r.base.mu_shift - 1'b1));
      step     = ERR_W'(step_sum >>> s2_r.base.mu_shift);
    end

    // Address of the error symbol's tap 0 at the offset in force for it. A pass moves the
    // realign position by one at most, so the address never passes the current one.
    upd_addr_calc = (ADDR_W + 2)'(s2_r.base.addr) - (ADDR_W + 2)'(s2_r.base.delay)
                  - (ADDR_W + 2)'(s2_r.base.pos) + (ADDR_W + 2)'(s2_r.err_pos);
    if (upd_addr_calc < 0) begin
      upd_addr_calc = upd_addr_calc + (ADDR_W + 2)'(DEPTH);
    end
    upd_addr = ADDR_W'(upd_addr_calc);

    // entering tap: physical (-max(old, new position)) mod 240
    zero_pos = s2_r.base.realign_up ? s2_r.base.pos : s2_r.base.pos + 4'sd1;
    zero_tap_calc = -(TAP_W + 2)'(zero_pos);
    if (zero_tap_calc < 0) begin
      zero_tap_calc = zero_tap_calc + (TAP_W + 2)'(TAPS);
    end
    zero_tap  = TAP_W'(zero_tap_calc);
    zero_prod = (TAP_W + 8)'(zero_tap) * (TAP_W + 8)'(RECIP);
    zero_slot = SLOT_W'(zero_prod >> RECIP_SHIFT);
    zero_lane = LANE_W'(zero_tap - TAP_W'(zero_slot) * TAP_W'(LANES));
  end

  // STAGE 3: PASS CONTEXT
  typedef struct packed {
    idx_t                    idx;
    line_t                   rx;
    logic                    subtract;
    logic                    clear;
    logic                    upd_en;
    logic signed [ERR_W-1:0] step;
    logic                    leak;
    logic [SHIFT_W-1:0]      leak_shift;
    logic                    clip_event;
    pos_t                    pos;
    pos_t                    upd_pos;
    logic                    zero;
    logic [SLOT_W-1:0]       zero_slot;
    logic [LANE_W-1:0]       zero_lane;
    logic                    filt_mask;
    logic                    upd_mask;
    idx_t                    err_idx;
    idx_t                    err_found_idx;
    steps_t                  comp;
    logic                    learn_en;
    logic                    step_leak;
    logic [SHIFT_W-1:0]      step_leak_shift;
  } pass_t;

  logic                s3_valid_r;
  logic                s3_learn_up_r;
  logic  [SHIFT_W-1:0] s3_learn_shift_r;
  logic  [ ADDR_W-1:0] s3_addr_r;
  logic  [ ADDR_W-1:0] s3_upd_addr_r;
  pass_t               s3_r;
  pass_t               ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r       <= 1'b0;
      s3_learn_up_r    <= 1'b0;
      s3_learn_shift_r <= '0;
      s3_addr_r        <= '0;
      s3_upd_addr_r    <= '0;
      s3_r             <= '0;
    end else begin
      s3_valid_r <= s2_r.base.valid;
      if (s2_r.base.valid) begin
        s3_addr_r            <= s2_r.base.addr;
        s3_learn_up_r        <= s2_r.err_up;
        s3_learn_shift_r     <= s2_r.base.learn_shift;
        s3_upd_addr_r        <= upd_addr;
        s3_r.idx             <= s2_r.base.idx;
        s3_r.rx              <= s2_r.base.rx;
        s3_r.subtract        <= s2_r.base.subtract;
        s3_r.clear           <= s2_r.base.clear;
        s3_r.upd_en          <= upd_en;
        s3_r.step            <= step;
        s3_r.leak            <= s2_r.base.leak;
        s3_r.leak_shift      <= s2_r.base.leak_shift;
        s3_r.clip_event      <= upd_en && err_clipped;
        s3_r.pos             <= s2_r.base.pos;
        s3_r.upd_pos         <= s2_r.err_pos;
        s3_r.zero            <= s2_r.base.realign;
        s3_r.zero_slot       <= zero_slot;
        s3_r.zero_lane       <= zero_lane;
        s3_r.filt_mask       <= s2_r.base.ahead;
        s3_r.upd_mask        <= s2_r.err_ahead;
        s3_r.err_idx         <= s2_r.base.err_idx;
        s3_r.err_found_idx   <= err_found_idx;
        s3_r.comp            <= s2_r.base.comp;
        s3_r.learn_en        <= pass_learns;
        s3_r.step_leak       <= s2_r.base.step_leak;
        s3_r.step_leak_shift <= s2_r.base.step_leak_shift;
      end
    end
  end

  // LEARNING STEP
  // The step taps take the coefficient step 2^(EC_STEP_FRAC - learn_shift) times, exact up
  // to a shift of EC_STEP_FRAC and rounded half away from zero above it, so that increments
  // of opposite sign stay symmetric. A negative step adds one less than the half before the
  // arithmetic shift, which gives that rounding without taking the magnitude.
  logic        [  SHIFT_W:0] learn_down;
  logic signed [  ERR_W-1:0] learn_half;
  logic signed [    ERR_W:0] learn_sum;
  logic signed [LEARN_W-1:0] learn_step;
  logic signed [LEARN_W-1:0] learn_step_r;
  logic                      learn_up_r;

  always_comb begin
    learn_down = (SHIFT_W + 1)'(s3_learn_shift_r) - (SHIFT_W + 1)'(EC_STEP_FRAC);
    learn_half = '0;
    learn_sum  = '0;
    if (learn_down[SHIFT_W] || learn_down == '0) begin
      learn_step = LEARN_W'(s3_r.step) <<< (SHIFT_W'(EC_STEP_FRAC) - s3_learn_shift_r);
    end else if (learn_down >= (SHIFT_W + 1)'(ERR_W)) begin
      learn_step = '0;
    end else begin
      learn_half = ERR_W'(1) << (learn_down - 1'b1);
      learn_sum  = (ERR_W + 1)'(s3_r.step) + (ERR_W + 1)'(learn_half) - (ERR_W + 1)'(s3_r.step[ERR_W-1]);
      learn_step = LEARN_W'(learn_sum >>> learn_down);
    end
  end

  // ISSUE
  logic              iss_active_r;
  logic [SLOT_W-1:0] iss_slot_r;
  logic              rd_valid_r;
  logic [SLOT_W-1:0] rd_slot_r;
  logic              lane_valid_r;
  logic [SLOT_W-1:0] lane_slot_r;
  logic              prod_valid_r;
  logic [SLOT_W-1:0] prod_slot_r;
  logic              part_valid_r;
  logic [SLOT_W-1:0] part_slot_r;
  logic              sum_valid_r;
  logic [SLOT_W-1:0] sum_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r        <= '0;
      learn_step_r <= '0;
      learn_up_r   <= 1'b0;
      iss_active_r <= 1'b0;
      iss_slot_r   <= '0;
      rd_valid_r   <= 1'b0;
      rd_slot_r    <= '0;
      lane_valid_r <= 1'b0;
      lane_slot_r  <= '0;
      prod_valid_r <= 1'b0;
      prod_slot_r  <= '0;
      part_valid_r <= 1'b0;
      part_slot_r  <= '0;
      sum_valid_r  <= 1'b0;
      sum_slot_r   <= '0;
    end else begin
      if (s3_valid_r) begin
        ctx_r        <= s3_r;
        learn_step_r <= learn_step;
        learn_up_r   <= s3_learn_up_r;
        iss_active_r <= 1'b1;
        iss_slot_r   <= '0;
      end else if (iss_active_r) begin
        iss_active_r <= iss_slot_r != SLOT_W'(SLOTS - 1);
        iss_slot_r   <= iss_slot_r + 1'b1;
      end
      rd_valid_r   <= iss_active_r;
      rd_slot_r    <= iss_slot_r;
      lane_valid_r <= rd_valid_r;
      lane_slot_r  <= rd_slot_r;
      prod_valid_r <= lane_valid_r;
      prod_slot_r  <= lane_slot_r;
      part_valid_r <= prod_valid_r;
      part_slot_r  <= prod_slot_r;
      sum_valid_r  <= part_valid_r;
      sum_slot_r   <= part_slot_r;
    end
  end

  // HISTORY
  level_t filt_level[LANES];
  level_t upd_level [LANES];
  idx_t   filt_idx  [LANES];
  idx_t   upd_idx   [LANES];
  logic   filt_known[LANES];
  logic   upd_known [LANES];

  gdf_ec_hist u_hist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tx_valid    (i_tx_valid),
      .i_tx_level    (i_tx_level),
      .i_tx_idx      (i_tx_idx),
      .o_tx_seen     (tx_seen),
      .o_last_addr   (last_addr),
      .i_load        (s3_valid_r),
      .i_filt_addr   (s3_addr_r),
      .i_filt_realign(s3_r.pos),
      .i_upd_addr    (s3_upd_addr_r),
      .i_upd_realign (s3_r.upd_pos),
      .i_read        (iss_active_r),
      .i_read_slot   (iss_slot_r),
      .o_filt_level  (filt_level),
      .o_upd_level   (upd_level),
      .o_filt_idx    (filt_idx),
      .o_upd_idx     (upd_idx),
      .o_filt_known  (filt_known),
      .o_upd_known   (upd_known)
  );

  // SNAPSHOT ADDRESS
  // Stage A maps the logical tap to its lane and slot, stage B picks the ring position in
  // every lane, and stage C picks the lane.
  logic                     snap_a_valid_r;
  logic                     snap_a_hit_r;
  logic                     snap_a_step_r;
  logic        [SLOT_W-1:0] snap_a_slot_r;
  logic        [LANE_W-1:0] snap_a_lane_r;
  logic                     snap_b_valid_r;
  logic                     snap_b_hit_r;
  logic                     snap_b_step_r;
  logic        [LANE_W-1:0] snap_b_lane_r;
  logic signed [ TAP_W+1:0] snap_tap_calc;
  logic        [ TAP_W-1:0] snap_tap;
  logic        [ TAP_W+7:0] snap_prod;
  logic        [SLOT_W-1:0] snap_slot;
  logic        [LANE_W-1:0] snap_lane;
  logic        [ POS_W-1:0] snap_pos;
  logic signed [SLOT_W+1:0] snap_pos_calc;
  logic        [SLOT_W-1:0] rotations;
  logic                     snap_step;
  logic                     snap_hit;
  logic        [ TAP_W-1:0] snap_addr_tap;

  // Addresses 0 to 239 read the coefficients and 240 to 479 the step taps.
  always_comb begin
    snap_step     = i_snap_addr >= SNAP_ADDR_W'(TAPS) && i_snap_addr < SNAP_ADDR_W'(2 * TAPS);
    snap_hit      = i_snap_addr < SNAP_ADDR_W'(2 * TAPS);
    snap_addr_tap = snap_step ? TAP_W'(i_snap_addr - SNAP_ADDR_W'(TAPS)) : TAP_W'(i_snap_addr);
    snap_tap_calc = (TAP_W + 2)'(snap_addr_tap) - (TAP_W + 2)'(realign_pos_r);
    if (snap_tap_calc < 0) begin
      snap_tap_calc = snap_tap_calc + (TAP_W + 2)'(TAPS);
    end else if (snap_tap_calc >= (TAP_W + 2)'(TAPS)) begin
      snap_tap_calc = snap_tap_calc - (TAP_W + 2)'(TAPS);
    end
    snap_tap  = TAP_W'(snap_tap_calc);
    snap_prod = (TAP_W + 8)'(snap_tap) * (TAP_W + 8)'(RECIP);
    snap_slot = SLOT_W'(snap_prod >> RECIP_SHIFT);
    snap_lane = LANE_W'(snap_tap - TAP_W'(snap_slot) * TAP_W'(LANES));
    if (!snap_hit) begin
      snap_slot = '0;
      snap_lane = '0;
    end

    rotations = lane_valid_r ? lane_slot_r : '0;
    snap_pos_calc = (SLOT_W + 2)'(snap_a_slot_r) - (SLOT_W + 2)'(rotations);
    if (snap_pos_calc < 0) begin
      snap_pos_calc = snap_pos_calc + (SLOT_W + 2)'(SLOTS);
    end
    snap_pos = POS_W'(snap_pos_calc);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_a_valid_r <= 1'b0;
      snap_a_hit_r   <= 1'b0;
      snap_a_step_r  <= 1'b0;
      snap_a_slot_r  <= '0;
      snap_a_lane_r  <= '0;
      snap_b_valid_r <= 1'b0;
      snap_b_hit_r   <= 1'b0;
      snap_b_step_r  <= 1'b0;
      snap_b_lane_r  <= '0;
    end else begin
      snap_a_valid_r <= i_snap_rd;
      snap_a_hit_r   <= snap_hit;
      snap_a_step_r  <= snap_step;
      snap_a_slot_r  <= snap_slot;
      snap_a_lane_r  <= snap_lane;
      snap_b_valid_r <= snap_a_valid_r;
      snap_b_hit_r   <= snap_a_hit_r;
      snap_b_step_r  <= snap_a_step_r;
      snap_b_lane_r  <= snap_a_lane_r;
    end
  end

  // LEARNING REGION
  // Only the first EC_LEARN_TAPS logical taps learn, which hold nearly all of a step's change.
  // Logical tap j of physical tap p is (p + R) mod 240. The flag is registered from the read
  // stage, where the pass context is already in place.
  logic signed [TAP_W+1:0] learn_tap_calc[LANES];
  logic                    learn_tap_r   [LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      learn_tap_calc[l] = (TAP_W + 2)'(rd_slot_r) * (TAP_W + 2)'(LANES) + (TAP_W + 2)'(l) +
          (TAP_W + 2)'(ctx_r.pos);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        learn_tap_r[l] <= 1'b0;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        learn_tap_r[l] <= (learn_tap_calc[l] >= 0 &&
            learn_tap_calc[l] < (TAP_W + 2)'(EC_LEARN_TAPS)) ||
            learn_tap_calc[l] >= (TAP_W + 2)'(TAPS);
      end
    end
  end

  // LANES
  logic signed [   PROD_W-1:0] product        [LANES];
  logic                        lane_sat       [LANES];
  logic signed [EC_COEF_W-1:0] snap_coef      [LANES];
  logic signed [EC_STEP_W-1:0] snap_step_tap  [LANES];
  logic                        lane_step_sat  [LANES];

  // Logical tap 0 sits in slot 0 of lane -R for R <= 0, and in slot 19 of lane 12 - R above.
  logic        [   LANE_W-1:0] filt_tap0_lane;
  logic        [   SLOT_W-1:0] filt_tap0_slot;
  logic        [   LANE_W-1:0] upd_tap0_lane;
  logic        [   SLOT_W-1:0] upd_tap0_slot;
  level_t                      filt_in        [LANES];
  level_t                      upd_in         [LANES];
  logic                        filt_zeroed    [LANES];
  logic                        upd_zeroed     [LANES];

  always_comb begin
    if (ctx_r.pos > 0) begin
      filt_tap0_lane = LANE_W'(LANES) - LANE_W'(ctx_r.pos);
      filt_tap0_slot = SLOT_W'(SLOTS - 1);
    end else begin
      filt_tap0_lane = LANE_W'(-ctx_r.pos);
      filt_tap0_slot = '0;
    end
    if (ctx_r.upd_pos > 0) begin
      upd_tap0_lane = LANE_W'(LANES) - LANE_W'(ctx_r.upd_pos);
      upd_tap0_slot = SLOT_W'(SLOTS - 1);
    end else begin
      upd_tap0_lane = LANE_W'(-ctx_r.upd_pos);
      upd_tap0_slot = '0;
    end

    for (int l = 0; l < LANES; l++) begin
      filt_zeroed[l] = ctx_r.filt_mask && filt_tap0_lane == LANE_W'(l) &&
          filt_tap0_slot == lane_slot_r;
      upd_zeroed[l] = ctx_r.upd_mask && upd_tap0_lane == LANE_W'(l) && upd_tap0_slot == lane_slot_r;
      filt_in[l] = filt_zeroed[l] ? '0 : filt_level[l];
      upd_in[l] = upd_zeroed[l] ? '0 : upd_level[l];
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    gdf_ec_lane u_lane (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_rotate(lane_valid_r),
        .i_clear(ctx_r.clear),
        .i_zero(ctx_r.zero && ctx_r.zero_lane == LANE_W'(l) && ctx_r.zero_slot == lane_slot_r),
        .i_upd_en(ctx_r.upd_en),
        .i_step(ctx_r.step),
        .i_upd_level(upd_in[l]),
        .i_leak_en(ctx_r.leak),
        .i_leak_shift(ctx_r.leak_shift),
        .i_filt_level(filt_in[l]),
        .i_comp(ctx_r.comp),
        .i_learn_en(ctx_r.learn_en && learn_tap_r[l]),
        .i_learn_step(learn_step_r),
        .i_learn_up(learn_up_r),
        .i_step_leak_en(ctx_r.step_leak),
        .i_step_leak_shift(ctx_r.step_leak_shift),
        .o_product(product[l]),
        .o_sat(lane_sat[l]),
        .o_sat_step(lane_step_sat[l]),
        .i_snap_pos(snap_pos),
        .o_snap_coef(snap_coef[l]),
        .o_snap_step(snap_step_tap[l])
    );
  end

  logic signed [SNAP_W-1:0] snap_pick;

  always_comb begin
    snap_pick = '0;
    for (int l = 0; l < LANES; l++) begin
      if (snap_b_hit_r && snap_b_lane_r == LANE_W'(l)) begin
        snap_pick = snap_b_step_r ? SNAP_W'(snap_step_tap[l]) : SNAP_W'(snap_coef[l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snap_data <= '0;
    end else if (snap_b_valid_r) begin
      o_snap_data <= SNAP_W'(snap_pick);
    end
  end

  // ESTIMATE AND RESIDUAL
  gdf_ec_sum u_sum (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (sum_valid_r),
      .i_first       (sum_slot_r == '0),
      .i_last        (sum_slot_r == SLOT_W'(SLOTS - 1)),
      .i_product     (product),
      .i_sat         (lane_sat),
      .i_sat_step    (lane_step_sat),
      .i_rx_sample   (ctx_r.rx),
      .i_rx_idx      (ctx_r.idx),
      .i_subtract    (ctx_r.subtract),
      .i_clip_event  (ctx_r.clip_event),
      .o_res_valid   (res_valid),
      .o_residual    (residual),
      .o_res_idx     (res_idx),
      .o_sat_coef    (o_sat_coef),
      .o_sat_step    (o_sat_step),
      .o_sat_resid   (o_sat_resid),
      .o_sat_err_clip(o_sat_err_clip)
  );

  assign o_res_valid = res_valid;
  assign o_residual  = residual;
  assign o_res_idx   = res_idx;

  // ASSERTIONS
`ifndef SYNTHESIS
  // spacing of receive symbols
  logic [SPACE_W-1:0] space_r;
  logic               rx_seen_r;
  idx_t               rx_last_r;
  idx_t               tx_last_r;
  logic               tx_last_seen_r;
  idx_t               last_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      space_r        <= '1;
      rx_seen_r      <= 1'b0;
      rx_last_r      <= '0;
      tx_last_r      <= '0;
      tx_last_seen_r <= 1'b0;
      last_start_r   <= '0;
    end else begin
      if (i_rx_valid) begin
        space_r      <= SPACE_W'(1);
        rx_seen_r    <= 1'b1;
        rx_last_r    <= i_rx_idx;
        last_start_r <= i_rx_idx;
      end else if (space_r != '1) begin
        space_r <= space_r + 1'b1;
      end
      if (i_tx_valid) begin
        tx_last_r      <= i_tx_idx;
        tx_last_seen_r <= 1'b1;
      end
    end
  end

  // offset and regressor indices, carried with the pass
  idx_t offset_r;
  idx_t s1_offset_r;
  idx_t s2_offset_r;
  idx_t s3_offset_r;
  idx_t ctx_offset_r;
  idx_t rec_idx_r   [RECORDS];
  idx_t s2_rec_idx_r;
  idx_t s3_rec_idx_r;
  idx_t ctx_rec_idx_r;
  idx_t offset_new;

  always_comb begin
    offset_new = offset_r;
    if (pass_set) begin
      offset_new = tx_last_r - idx_t'(EC_PAIR_MARGIN) - i_rx_idx;
    end else if (realign_ok) begin
      offset_new = pend_up ? offset_r + 1'b1 : offset_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_r <= '0;
      for (int r = 0; r < RECORDS; r++) begin
        rec_idx_r[r] <= '0;
      end
    end else if (i_rx_valid) begin
      offset_r                       <= offset_new;
      rec_idx_r[i_rx_idx[REC_W-1:0]] <= i_rx_idx;
    end
    if (i_rx_valid) begin
      s1_offset_r <= offset_new;
    end
    if (s1_r.valid) begin
      s2_offset_r  <= s1_offset_r;
      s2_rec_idx_r <= rec_idx_r[s1_r.err_idx[REC_W-1:0]];
    end
    if (s2_r.base.valid) begin
      s3_offset_r  <= s2_offset_r;
      s3_rec_idx_r <= s2_rec_idx_r;
    end
    if (s3_valid_r) begin
      ctx_offset_r  <= s3_offset_r;
      ctx_rec_idx_r <= s3_rec_idx_r;
    end
  end

  function automatic idx_t tap_of(input int lane, input logic [SLOT_W-1:0] slot, input pos_t pos);
    return idx_t'((LANES * int'(slot) + lane + int'(pos) + TAPS) % TAPS);
  endfunction

  for (genvar l = 0; l < LANES; l++) begin : g_check
    idx_t filt_expect;
    idx_t upd_expect;
    assign filt_expect = ctx_r.idx + ctx_offset_r - tap_of(l, lane_slot_r, ctx_r.pos);
    assign upd_expect = ctx_r.err_idx + ctx_offset_r - idx_t'(ctx_r.pos) + idx_t'(ctx_r.upd_pos)
                      - tap_of(
        l, lane_slot_r, ctx_r.upd_pos
    );

    a_filt_regressor_idx :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     lane_valid_r && !ctx_r.clear && filt_known[l] && !filt_zeroed[l] |->
                     filt_idx[l] == filt_expect);
    a_upd_regressor_idx :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     lane_valid_r && ctx_r.upd_en && upd_known[l] && !upd_zeroed[l] |->
                     upd_idx[l] == upd_expect);
  end

  // tap 0 is at most one symbol ahead of the newest one written
  logic [ADDR_W:0] ahead_sum;
  logic [ADDR_W:0] ahead_dist;
  assign ahead_sum = (ADDR_W + 1)'(addr_new) + (ADDR_W + 1)'(DEPTH) - (ADDR_W + 1)'(last_addr);
  assign ahead_dist = (ahead_sum >= (ADDR_W + 1)'(DEPTH)) ? ahead_sum - (ADDR_W + 1)'(DEPTH)
                                                          : ahead_sum;

  a_tap0_at_most_one_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rx_valid && pass_paired |->
                   ahead_dist <= (ADDR_W + 1)'(1) || ahead_dist >= (ADDR_W + 1)'(DEPTH / 2));
  a_update_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s2_r.base.valid |-> upd_addr_calc < (ADDR_W + 2)'(DEPTH));
  a_update_index_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   lane_valid_r && ctx_r.upd_en |->
                   ctx_r.err_found_idx == ctx_r.err_idx && ctx_rec_idx_r == ctx_r.err_idx);
  a_rx_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rx_valid && rx_seen_r |-> space_r >= SPACE_W'(EC_MIN_SPACING));
  a_rx_before_first_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rx_valid |-> !s1_r.valid && !s2_r.base.valid && !s3_valid_r);
  a_lanes_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> !iss_active_r);
  a_context_between_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s3_valid_r |-> !rd_valid_r &&
                                  (!lane_valid_r || lane_slot_r == SLOT_W'(SLOTS - 1)));
  a_realign_between_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) realign_pos_r != $past(
      realign_pos_r
  ) |-> $past(
      i_rx_valid
  ) || $past(
      !i_rst_n
  ));
  a_rx_index_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rx_valid && paired_r |-> i_rx_idx == rx_last_r + 1'b1);
  a_tx_index_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tx_valid && tx_last_seen_r |-> i_tx_idx == tx_last_r + 1'b1);
  a_one_realign_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_realign && !i_rx_valid |-> !pend_r);
  a_dfe_error_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dfe_store && paired_r && i_mode.ec_enable && i_mode.ec_err_dfe |->
                   idx_t'(last_start_r - dfe_store_idx) < idx_t'(EC_DFE_ERR_DELAY));
  a_learn_with_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_valid_r && ctx_r.learn_en |->
                   ctx_r.upd_en);
  a_snap_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   snap_a_valid_r |-> snap_a_slot_r < SLOT_W'(SLOTS));
`endif

endmodule
