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
  localparam int POS_W = $clog2(SLOTS);
  localparam int PROD_W = EC_COEF_W + LEVEL_W;
  localparam int ERR_W = EC_ERR_W;
  localparam int RECORDS = 32;
  localparam int REC_W = $clog2(RECORDS);
  localparam int UPD_W = ERR_W + EC_COEF_LOW;
  localparam int LEARN_W = UPD_W;

  typedef logic signed [3:0] pos_t;
  typedef logic signed [EC_STEPS_W-1:0] steps_t;

  // PASS STAGE TYPES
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

  stage1_t               s1_r;

  // PASS CONTROL
  logic                  tx_seen;
  logic    [ ADDR_W-1:0] last_addr;
  steps_t                comp;
  logic                  pass_clear;
  logic                  pass_set;
  logic                  paired;
  pos_t                  pos_new;
  logic    [ ADDR_W-1:0] addr_new;
  logic                  ahead;
  logic                  realign_ok;
  logic                  pend_up;
  logic                  adapt;
  logic                  leak_pass;
  logic                  step_leak_pass;
  logic    [SHIFT_W-1:0] mu_shift;
  logic    [        4:0] delay;
  logic                  count_ok;
  logic                  learn_ok;
  logic                  pass_learns;
  pos_t                  realign_pos;
  pos_t                  record_pos;
  logic                  record_en;
  logic                  record_ahead;
  logic                  err_learn;
  logic                  err_up;

  gdf_ec_pass #(
      .RECORDS(RECORDS)
  ) u_pass (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_mode           (i_mode),
      .i_rx_valid       (i_rx_valid),
      .i_rx_idx         (i_rx_idx),
      .i_freeze         (i_freeze),
      .i_snap_hold      (i_snap_hold),
      .i_realign        (i_realign),
      .i_realign_dir    (i_realign_dir),
      .i_step_done      (i_step_done),
      .i_tx_seen        (tx_seen),
      .i_last_addr      (last_addr),
      .i_comp           (comp),
      .i_learns         (pass_learns),
      .o_clear          (pass_clear),
      .o_set            (pass_set),
      .o_paired         (paired),
      .o_pos            (pos_new),
      .o_addr           (addr_new),
      .o_ahead          (ahead),
      .o_realign        (realign_ok),
      .o_realign_up     (pend_up),
      .o_adapt          (adapt),
      .o_leak           (leak_pass),
      .o_step_leak      (step_leak_pass),
      .o_mu_shift       (mu_shift),
      .o_delay          (delay),
      .o_count_ok       (count_ok),
      .o_learn_ok       (learn_ok),
      .i_lookup_slot    (s1_r.err_idx[REC_W-1:0]),
      .o_record_pos     (record_pos),
      .o_record_en      (record_en),
      .o_record_ahead   (record_ahead),
      .o_realign_count  (realign_pos),
      .o_realign_overrun(o_realign_overrun)
  );

  assign o_realign_count = realign_pos;

  // STAGE 1: ERROR AND RECORD LOOKUP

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
        s1_r.count_ok        <= count_ok;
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
        s2_r.err_pos     <= s1_r.count_ok ? record_pos : s1_r.pos;
        s2_r.err_pass_en <= record_en;
        s2_r.err_ahead   <= record_ahead;
        s2_r.err_learn   <= err_learn;
        s2_r.err_up      <= err_up;
      end
    end
  end

  logic                     upd_en;
  logic signed [ UPD_W-1:0] step;
  logic        [ADDR_W-1:0] upd_addr;
  logic        [SLOT_W-1:0] zero_slot;
  logic        [LANE_W-1:0] zero_lane;

  assign upd_en = s2_r.base.adapt && err_present && s2_r.base.count_ok && s2_r.err_pass_en;
  assign pass_learns = s2_r.base.valid && upd_en && s2_r.base.step_en && s2_r.err_learn;

  gdf_ec_update u_update (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (s2_r.base.valid),
      .i_mu_shift  (s2_r.base.mu_shift),
      .i_err       (err),
      .i_addr      (s2_r.base.addr),
      .i_delay     (s2_r.base.delay),
      .i_pos       (s2_r.base.pos),
      .i_err_pos   (s2_r.err_pos),
      .i_realign_up(s2_r.base.realign_up),
      .o_step      (step),
      .o_upd_addr  (upd_addr),
      .o_zero_slot (zero_slot),
      .o_zero_lane (zero_lane)
  );

  // STAGE 3: PASS CONTEXT
  typedef struct packed {
    idx_t                    idx;
    line_t                   rx;
    logic                    subtract;
    logic                    clear;
    logic                    upd_en;
    logic signed [UPD_W-1:0] step;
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
  logic signed [LEARN_W-1:0] learn_step;
  logic signed [LEARN_W-1:0] learn_step_r;
  logic                      learn_up_r;
  logic                      learn_tap_r  [LANES];

  // ISSUE
  logic                      iss_active_r;
  logic        [ SLOT_W-1:0] iss_slot_r;
  logic                      rd_valid_r;
  logic        [ SLOT_W-1:0] rd_slot_r;
  logic                      lane_valid_r;
  logic        [ SLOT_W-1:0] lane_slot_r;
  logic                      prod_valid_r;
  logic        [ SLOT_W-1:0] prod_slot_r;
  logic                      part_valid_r;
  logic        [ SLOT_W-1:0] part_slot_r;
  logic                      sum_valid_r;
  logic        [ SLOT_W-1:0] sum_slot_r;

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

  // LEARNING REGION
  gdf_ec_learn u_learn (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_step      (s3_r.step),
      .i_shift     (s3_learn_shift_r),
      .o_learn_step(learn_step),
      .i_slot      (rd_slot_r),
      .i_pos       (ctx_r.pos),
      .o_learn_tap (learn_tap_r)
  );

  // LANES
  logic signed [                    PROD_W-1:0] product        [LANES];
  logic                                         lane_sat       [LANES];
  logic signed [                 EC_COEF_W-1:0] snap_coef      [LANES];
  logic signed [EC_STEP_W-EC_SNAP_STEP_LOW-1:0] snap_step_tap  [LANES];
  logic                                         lane_step_sat  [LANES];
  logic        [                     POS_W-1:0] snap_pos;

  // Logical tap 0 sits in slot 0 of lane -R for R <= 0, and in slot 19 of lane 12 - R above.
  logic        [                    LANE_W-1:0] filt_tap0_lane;
  logic        [                    SLOT_W-1:0] filt_tap0_slot;
  logic        [                    LANE_W-1:0] upd_tap0_lane;
  logic        [                    SLOT_W-1:0] upd_tap0_slot;
  level_t                                       filt_in        [LANES];
  level_t                                       upd_in         [LANES];
  logic                                         filt_zeroed    [LANES];
  logic                                         upd_zeroed     [LANES];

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

  // SNAPSHOT
  gdf_ec_snapshot u_snapshot (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_snap_rd    (i_snap_rd),
      .i_snap_addr  (i_snap_addr),
      .i_realign_pos(realign_pos),
      .i_rotate     (lane_valid_r),
      .i_slot       (lane_slot_r),
      .o_pos        (snap_pos),
      .i_coef       (snap_coef),
      .i_step       (snap_step_tap),
      .o_snap_data  (o_snap_data)
  );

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
  // last receive and transmit indices
  idx_t tx_last_r;
  logic tx_last_seen_r;
  idx_t last_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_last_r      <= '0;
      tx_last_seen_r <= 1'b0;
      last_start_r   <= '0;
    end else begin
      if (i_rx_valid) begin
        last_start_r <= i_rx_idx;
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

  a_update_index_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   lane_valid_r && ctx_r.upd_en |->
                   ctx_r.err_found_idx == ctx_r.err_idx && ctx_rec_idx_r == ctx_r.err_idx);
  a_rx_before_first_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rx_valid |-> !s1_r.valid && !s2_r.base.valid && !s3_valid_r);
  a_lanes_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> !iss_active_r);
  a_context_between_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s3_valid_r |-> !rd_valid_r &&
                                  (!lane_valid_r || lane_slot_r == SLOT_W'(SLOTS - 1)));
  a_tx_index_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tx_valid && tx_last_seen_r |-> i_tx_idx == tx_last_r + 1'b1);
  a_dfe_error_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dfe_store && paired && i_mode.ec_enable && i_mode.ec_err_dfe |->
                   idx_t'(last_start_r - dfe_store_idx) < idx_t'(EC_DFE_ERR_DELAY));
  a_learn_with_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_valid_r && ctx_r.learn_en |->
                   ctx_r.upd_en);
`endif

endmodule
