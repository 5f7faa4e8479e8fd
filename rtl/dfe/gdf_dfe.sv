// Decision feedback equalizer: normalization, FFE, gain, FBF, slicer and sign-error LMS.
module gdf_dfe
  import gdf_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input cfg_t  i_cfg,
    input mode_t i_mode,

    // Residual in
    input logic                     i_res_valid,
    input line_t                    i_residual,
    input idx_t                     i_res_idx,
    input logic  [NORM_SHIFT_W-1:0] i_norm_shift,

    // Update holds and slicer switch
    input logic i_freeze,
    input logic i_g_release,
    input logic i_g_steer,     // move g by 2^-9 of itself a decision, whatever the decision
    input logic i_g_steer_up,
    input logic i_snap_hold,
    input logic i_slice_switch,
    input idx_t i_slice_switch_idx,

    // Decisions out
    output logic                 o_dec_valid,
    output level_t               o_dec_level,
    output idx_t                 o_dec_idx,
    output logic                 o_dec_data_const,
    output const_e               o_dec_const,
    output z_t                   o_z,
    output z_t                   o_err,
    output logic                 o_err_large,
    output x_t                   o_x_cursor,
    output coef_t                o_cm1,
    output gain_t                o_g,
    output logic   [G_EXP_W-1:0] o_g_exp,

    // Coefficient read port
    input  logic                   i_snap_rd,
    input  logic [SNAP_ADDR_W-1:0] i_snap_addr,
    output logic [     SNAP_W-1:0] o_snap_data,

    // Saturation events
    output logic o_sat_x,
    output logic o_sat_u,
    output logic o_sat_z,
    output logic o_sat_err,
    output logic o_sat_ffe,
    output logic o_sat_fbf,
    output logic o_sat_g
);

  localparam int CYCLE_W = 5;
  localparam int GAP_W = 6;
  localparam int NORM_W = LINE_W + (1 << NORM_SHIFT_W);
  localparam int NORM_DOWN = 4;
  localparam int Z_FULL_W = DFE_FBF_SUM_W + 1;
  localparam int GU_W = DFE_GAIN_PROD_W - G_FRAC;
  localparam int RES_SPACING_MIN = DFE_PASS_CLOCKS;  // shortest residual spacing the unit takes

  // PASS CYCLES
  // Cycle m of a pass is m clocks after its i_res_valid.
  localparam int CYC_ISSUE_FIRST = 1;
  localparam int CYC_ISSUE_LAST = CYC_ISSUE_FIRST + DFE_SLOTS - 1;
  localparam int CYC_UPDATE_FIRST = CYC_ISSUE_FIRST + 1;
  localparam int CYC_GAIN = 17;
  localparam int CYC_NEWEST = 18;
  localparam int CYC_Z = 19;
  localparam int CYC_SLICE = 20;
  localparam int CYC_LAST = DFE_DEC_LATENCY;

  // NORMALIZATION
  logic signed [NORM_W-1:0] norm_shifted;
  logic signed [NORM_W-1:0] norm_full;
  x_t                       x_new;
  logic                     x_over;

  always_comb begin
    norm_shifted = NORM_W'(i_residual) <<< i_norm_shift;
    norm_full    = (norm_shifted + NORM_W'(1 << (NORM_DOWN - 1))) >>> NORM_DOWN;
    x_new        = norm_full[X_W-1:0];
    x_over       = 1'b0;
    if (norm_full > NORM_W'(32767)) begin
      x_new  = 16'sh7fff;
      x_over = 1'b1;
    end else if (norm_full < -NORM_W'(32768)) begin
      x_new  = -16'sh8000;
      x_over = 1'b1;
    end
  end

  // X WINDOW
  // Index p holds x[k - p], so the cursor x[n] sits at the top.
  logic [FFE_TAPS-1:0][X_W-1:0] window_r;
  idx_t                         window_idx_r[FFE_TAPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
      for (int p = 0; p < FFE_TAPS; p++) begin
        window_idx_r[p] <= '0;
      end
    end else if (i_res_valid) begin
      window_r <= {window_r[FFE_TAPS-2:0], x_new};
      window_idx_r[0] <= i_res_idx;
      for (int p = 1; p < FFE_TAPS; p++) begin
        window_idx_r[p] <= window_idx_r[p-1];
      end
    end
  end

  x_t   cursor;
  idx_t cursor_idx;

  assign cursor     = window_r[FFE_TAPS-1];
  assign cursor_idx = window_idx_r[FFE_TAPS-1];

  // PASS SEQUENCE
  logic [   CYCLE_W-1:0] cycle_r;
  logic                  issue;
  logic [DFE_SLOT_W-1:0] slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else if (i_res_valid) begin
      cycle_r <= CYCLE_W'(1);
    end else if (cycle_r == CYCLE_W'(CYC_LAST)) begin
      cycle_r <= '0;
    end else if (cycle_r != '0) begin
      cycle_r <= cycle_r + CYCLE_W'(1);
    end
  end

  always_comb begin
    issue = (cycle_r >= CYCLE_W'(CYC_ISSUE_FIRST)) && (cycle_r <= CYCLE_W'(CYC_ISSUE_LAST));
    slot  = DFE_SLOT_W'(cycle_r - CYCLE_W'(CYC_ISSUE_FIRST));
  end

  // PASS CONTROL
  logic               err_valid_r;  // the previous pass made a decision
  logic               err_outside_r;  // z of the last decision beyond the outer decision boundary
  logic               pass_dec;
  logic               pass_clear;
  logic               pass_upd_ffe;
  logic               pass_upd_fbf;
  logic               pass_upd_g;
  logic               pass_g_relative;
  logic               pass_g_floor;
  logic               pass_g_steer;
  logic               pass_g_steer_up;
  logic               pass_err_neg;
  logic               pass_err_zero;
  logic               pass_leak;
  logic [SHIFT_W-1:0] pass_leak_shift;
  logic [SHIFT_W-1:0] pass_mu_ffe;
  logic [SHIFT_W-1:0] pass_mu_cm1;
  logic [SHIFT_W-1:0] pass_mu_fbf;
  logic [SHIFT_W-1:0] pass_mu_g;
  logic               pass_data_ok;
  idx_t               pass_regr_idx;

  gdf_dfe_ctrl u_ctrl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_mode       (i_mode),
      .i_res_valid  (i_res_valid),
      .i_cursor_idx (cursor_idx),
      .i_freeze     (i_freeze),
      .i_g_release  (i_g_release),
      .i_g_steer    (i_g_steer),
      .i_g_steer_up (i_g_steer_up),
      .i_snap_hold  (i_snap_hold),
      .i_err_valid  (err_valid_r),
      .i_err        (o_err),
      .i_err_large  (o_err_large),
      .i_err_outside(err_outside_r),
      .o_dec        (pass_dec),
      .o_clear      (pass_clear),
      .o_upd_ffe    (pass_upd_ffe),
      .o_upd_fbf    (pass_upd_fbf),
      .o_upd_g      (pass_upd_g),
      .o_g_relative (pass_g_relative),
      .o_g_floor    (pass_g_floor),
      .o_g_steer    (pass_g_steer),
      .o_g_steer_up (pass_g_steer_up),
      .o_err_neg    (pass_err_neg),
      .o_err_zero   (pass_err_zero),
      .o_leak       (pass_leak),
      .o_leak_shift (pass_leak_shift),
      .o_mu_ffe     (pass_mu_ffe),
      .o_mu_cm1     (pass_mu_cm1),
      .o_mu_fbf     (pass_mu_fbf),
      .o_mu_g       (pass_mu_g),
      .o_data_ok    (pass_data_ok),
      .o_regr_idx   (pass_regr_idx)
  );

  // FFE AND GAIN
  logic signed [DFE_GAIN_PROD_W-1:0]          gain_product;
  logic                                       ffe_sat_u;
  logic        [       FFE_TAPS-2:0][C_W-1:0] ffe_coef;
  gain_t                                      g_visible;
  logic                                       ffe_sat_coef;
  logic                                       ffe_sat_g;

  gdf_dfe_ffe u_ffe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_g_init      (i_cfg.dfe.g_init),
      .i_window      (window_r),
      .i_clear       (pass_clear),
      .i_upd_ffe     (pass_upd_ffe),
      .i_upd_g       (pass_upd_g),
      .i_g_relative  (pass_g_relative),
      .i_g_floor     (pass_g_floor),
      .i_g_steer     (pass_g_steer),
      .i_g_steer_up  (pass_g_steer_up),
      .i_step_neg    (pass_err_neg),
      .i_step_zero   (pass_err_zero),
      .i_mu_ffe      (pass_mu_ffe),
      .i_mu_cm1      (pass_mu_cm1),
      .i_mu_g        (pass_mu_g),
      .i_leak        (pass_leak),
      .i_leak_shift  (pass_leak_shift),
      .i_issue       (issue),
      .i_slot        (slot),
      .i_gain_go     (cycle_r == CYCLE_W'(CYC_GAIN)),
      .o_gain_product(gain_product),
      .o_sat_u       (ffe_sat_u),
      .o_coef        (ffe_coef),
      .o_g           (g_visible),
      .o_sat_coef    (ffe_sat_coef),
      .o_sat_g       (ffe_sat_g)
  );

  // FBF
  logic signed [DFE_FBF_SUM_W-1:0]          fbf_sum;
  logic        [     FBF_TAPS-1:0][B_W-1:0] fbf_coef;
  logic                                     fbf_sat_coef;
  logic                                     dec_push;
  level_t                                   slice_level;

  gdf_dfe_fbf u_fbf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (pass_clear),
      .i_upd       (pass_upd_fbf),
      .i_step_neg  (!pass_err_neg),
      .i_step_zero (pass_err_zero),
      .i_mu        (pass_mu_fbf),
      .i_leak      (pass_leak),
      .i_leak_shift(pass_leak_shift),
      .i_issue     (issue),
      .i_slot      (slot),
      .i_newest_go (cycle_r == CYCLE_W'(CYC_NEWEST)),
      .i_push      (dec_push),
      .i_push_level(slice_level),
      .o_sum       (fbf_sum),
      .o_coef      (fbf_coef),
      .o_sat_coef  (fbf_sat_coef)
  );

  // EQUALIZER OUTPUT
  logic signed [    GU_W-1:0] gain_rounded;
  logic signed [Z_FULL_W-1:0] z_full;
  z_t                         z_nxt;
  logic                       z_over;
  z_t                         z_r;

  always_comb begin
    gain_rounded = GU_W'(gain_product >>> G_FRAC);
    z_full       = Z_FULL_W'(gain_rounded) - Z_FULL_W'(fbf_sum);
    z_nxt        = z_full[Z_W-1:0];
    z_over       = 1'b0;
    if (z_full > Z_FULL_W'(32767)) begin
      z_nxt  = 16'sh7fff;
      z_over = 1'b1;
    end else if (z_full < -Z_FULL_W'(32768)) begin
      z_nxt  = -16'sh8000;
      z_over = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cycle_r == CYCLE_W'(CYC_Z)) begin
      z_r <= z_nxt;
    end
  end

  // SLICER
  logic   data_r;
  logic   switch_armed_r;
  idx_t   switch_idx_r;
  const_e data_const_r;  // taken at the switch, so an apply before the retrain changes nothing
  logic   switch_hit;
  logic   use_data;
  const_e slice_const;
  idx_t   switch_distance;
  z_t     slice_err;
  logic   slice_sat_err;
  logic   slice_err_large;
  logic   slice_outside;

  always_comb begin
    switch_distance = cursor_idx - switch_idx_r;
    switch_hit      = switch_armed_r && !switch_distance[IDX_W-1];
    use_data        = pass_data_ok && (data_r || switch_hit);
    slice_const     = use_data ? data_const_r : CONST_PAM2;
    dec_push        = (cycle_r == CYCLE_W'(CYC_SLICE)) && pass_dec;
  end

  gdf_dfe_slicer u_slicer (
      .i_z        (z_r),
      .i_const    (slice_const),
      .i_err_large(i_cfg.dfe.err_large),
      .o_level    (slice_level),
      .o_err      (slice_err),
      .o_sat_err  (slice_sat_err),
      .o_err_large(slice_err_large),
      .o_outside  (slice_outside)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r         <= 1'b0;
      switch_armed_r <= 1'b0;
      switch_idx_r   <= '0;
      data_const_r   <= CONST_PAM2;
    end else begin
      if (dec_push) begin
        data_r <= use_data;
        if (!pass_data_ok || switch_hit) begin
          switch_armed_r <= 1'b0;
        end
      end
      if (i_slice_switch) begin
        switch_armed_r <= 1'b1;
        switch_idx_r <= i_slice_switch_idx;
        data_const_r   <= (i_cfg.common.data_const > CONST_PAM32) ? CONST_PAM32 : i_cfg.common.data_const;
      end
    end
  end

  // SATURATION EVENTS
  logic seen_ffe_r;
  logic seen_fbf_r;
  logic seen_g_r;
  logic seen_u_r;
  logic seen_z_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_ffe_r <= 1'b0;
      seen_fbf_r <= 1'b0;
      seen_g_r   <= 1'b0;
      seen_u_r   <= 1'b0;
      seen_z_r   <= 1'b0;
    end else if (i_res_valid) begin
      seen_ffe_r <= 1'b0;
      seen_fbf_r <= 1'b0;
      seen_g_r   <= 1'b0;
      seen_u_r   <= 1'b0;
      seen_z_r   <= 1'b0;
    end else begin
      seen_ffe_r <= seen_ffe_r || ffe_sat_coef;
      seen_fbf_r <= seen_fbf_r || fbf_sat_coef;
      seen_g_r   <= seen_g_r || ffe_sat_g;
      seen_u_r   <= seen_u_r || ffe_sat_u;
      seen_z_r   <= seen_z_r || (cycle_r == CYCLE_W'(CYC_Z) && z_over);
    end
  end

  // DECISION OUTPUTS
  logic [G_EXP_W-1:0] g_exp;

  always_comb begin
    g_exp = '0;
    for (int b = 1; b < G_W; b++) begin
      if (g_visible[b]) begin
        g_exp = G_EXP_W'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_valid      <= 1'b0;
      o_dec_level      <= '0;
      o_dec_idx        <= '0;
      o_dec_data_const <= 1'b0;
      o_dec_const      <= CONST_PAM2;
      o_z              <= '0;
      o_err            <= '0;
      o_err_large      <= 1'b0;
      err_outside_r    <= 1'b0;
      o_x_cursor       <= '0;
      o_cm1            <= '0;
      o_g              <= '0;
      o_g_exp          <= '0;
      o_sat_u          <= 1'b0;
      o_sat_z          <= 1'b0;
      o_sat_err        <= 1'b0;
      o_sat_ffe        <= 1'b0;
      o_sat_fbf        <= 1'b0;
      o_sat_g          <= 1'b0;
      err_valid_r      <= 1'b0;
    end else begin
      o_dec_valid <= dec_push;
      o_sat_u     <= dec_push && seen_u_r;
      o_sat_z     <= dec_push && seen_z_r;
      o_sat_err   <= dec_push && slice_sat_err;
      o_sat_ffe   <= dec_push && seen_ffe_r;
      o_sat_fbf   <= dec_push && seen_fbf_r;
      o_sat_g     <= dec_push && seen_g_r;
      if (cycle_r == CYCLE_W'(CYC_SLICE)) begin
        err_valid_r <= pass_dec;
      end
      if (dec_push) begin
        o_dec_level      <= slice_level;
        o_dec_idx        <= cursor_idx;
        o_dec_data_const <= use_data;
        o_dec_const      <= slice_const;
        o_z              <= z_r;
        o_err            <= slice_err;
        o_err_large      <= slice_err_large;
        err_outside_r    <= slice_outside;
        o_x_cursor       <= cursor;
        o_cm1            <= ffe_coef[FFE_TAPS-2];
        o_g              <= g_visible;
        o_g_exp          <= g_exp;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sat_x <= 1'b0;
    end else begin
      o_sat_x <= i_res_valid && x_over;
    end
  end

  // SNAPSHOT READ
  gdf_dfe_snap u_snap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ffe_coef (ffe_coef),
      .i_fbf_coef (fbf_coef),
      .i_g        (g_visible),
      .i_snap_rd  (i_snap_rd),
      .i_snap_addr(i_snap_addr),
      .o_snap_data(o_snap_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [GAP_W-1:0] gap_r;
  logic             seen_res_r;
  logic             hist_valid_r;
  idx_t             hist_idx_r;
  idx_t             u_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r        <= '0;
      seen_res_r   <= 1'b0;
      hist_valid_r <= 1'b0;
      hist_idx_r   <= '0;
      u_idx_r      <= '0;
    end else begin
      if (i_res_valid) begin
        gap_r      <= GAP_W'(1);
        seen_res_r <= 1'b1;
      end else if (gap_r != '1) begin
        gap_r <= gap_r + GAP_W'(1);
      end
      if (dec_push) begin
        hist_valid_r <= 1'b1;
        hist_idx_r   <= cursor_idx;
      end
      if (cycle_r == CYCLE_W'(CYC_GAIN)) begin
        u_idx_r <= cursor_idx;
      end
    end
  end

  logic pass_upd_any;
  assign pass_upd_any = pass_upd_ffe || pass_upd_fbf || pass_upd_g;

  // Every update pairs the error with the regressors of the same symbol
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cycle_r == CYCLE_W'(CYC_UPDATE_FIRST) && pass_upd_any |->
      pass_regr_idx == o_dec_idx && u_idx_r == o_dec_idx && hist_idx_r == o_dec_idx);

  // The FBF of decision n sees decisions up to n - 1 only
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cycle_r == CYCLE_W'(CYC_NEWEST) && pass_dec && hist_valid_r |->
      hist_idx_r == cursor_idx - IDX_W'(1));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_push |-> cycle_r == CYCLE_W'(CYC_SLICE));

  // Passes never overlap in the shared resources
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid |-> cycle_r == '0 || cycle_r >= CYCLE_W'(DFE_PASS_CLOCKS));

  // Residual spacing of the block
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && seen_res_r |-> gap_r >= GAP_W'(RES_SPACING_MIN));

  // An update needs the decision of the previous pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cycle_r == CYCLE_W'(CYC_UPDATE_FIRST) && pass_upd_any |-> err_valid_r && pass_dec);
`endif

endmodule
