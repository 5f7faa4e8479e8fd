// Timing error detector: Mueller and Mueller in acquisition, c[-1] + beta in tracking.
module gdf_ted
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t  i_cfg,
    input mode_t i_mode,

    input logic                    i_dec_valid,
    input level_t                  i_dec_level,
    input z_t                      i_z,
    input x_t                      i_x_cursor,
    input coef_t                   i_cm1,
    input logic   [BETA_IDX_W-1:0] i_beta_index,

    output logic  o_te_valid,
    output te_t   o_te,
    output coef_t o_beta_eff,
    output logic  o_beta_settled,
    output logic  o_sat_ted
);

  localparam int PROD_W = X_W + LEVEL_W;  // y times a
  localparam int MM_W = PROD_W + 1;  // difference of two products
  localparam int RAW_W = MM_W + 1;  // after the optional negation
  localparam int EQ_W = C_W + 1;  // c[-1] + beta
  localparam int SHIFT_SEL_W = 4;
  localparam logic signed [C_W-1:0] COEF_MAX = {1'b0, {(C_W - 1) {1'b1}}};
  localparam logic signed [TE_W-1:0] TE_MAX = {1'b0, {(TE_W - 1) {1'b1}}};
  localparam logic signed [TE_W-1:0] TE_MIN = {1'b1, {(TE_W - 1) {1'b0}}};

  // PREVIOUS SYMBOL
  x_t x_prev_r;
  z_t z_prev_r;
  level_t a_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_prev_r <= '0;
      z_prev_r <= '0;
      a_prev_r <= '0;
    end else if (i_dec_valid) begin
      x_prev_r <= i_x_cursor;
      z_prev_r <= i_z;
      a_prev_r <= i_dec_level;
    end
  end

  // STAGE 1: CAPTURE
  logic                          s1_valid_r;
  logic signed [        X_W-1:0] s1_y_plus_r;  // term added to the M&M error
  level_t                        s1_a_plus_r;
  logic signed [        X_W-1:0] s1_y_minus_r;  // term subtracted
  level_t                        s1_a_minus_r;
  coef_t                         s1_cm1_r;
  coef_t                         s1_cm1_neg_r;  // sat16(-c[-1]) for the handover
  logic                          s1_cm1_neg_sat_r;
  coef_t                         s1_target_r;
  logic                          s1_eq_r;
  logic                          s1_first_r;
  logic                          s1_negate_r;
  logic        [SHIFT_SEL_W-1:0] s1_shift_r;
  logic        [            7:0] s1_slew_r;
  logic                          sel_eq_r;  // last decision ran the equalizer detector

  logic                          sel_eq;
  logic                          sel_mm_z;
  coef_t                         target;

  logic signed [        X_W-1:0] y_cur;
  logic signed [        X_W-1:0] y_prev;
  logic                          mm_negate;
  logic signed [       EQ_W-1:0] cm1_neg;
  logic                          cm1_neg_sat;

  // The negation is taken by swapping the two products, so the later subtraction has no operand mux.
  assign y_cur       = sel_mm_z ? i_z : i_x_cursor;
  assign y_prev      = sel_mm_z ? z_prev_r : x_prev_r;
  assign mm_negate   = i_cfg.ted.mm_negate;
  assign cm1_neg     = -EQ_W'(i_cm1);
  assign cm1_neg_sat = (cm1_neg > EQ_W'(COEF_MAX));

  assign sel_eq      = (i_mode.ted_sel == TED_EQ);
  assign sel_mm_z    = (i_mode.ted_sel == TED_MM_Z);
  assign target      = i_cfg.ted.beta_table[i_beta_index*C_W+:C_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r       <= 1'b0;
      s1_y_plus_r      <= '0;
      s1_a_plus_r      <= '0;
      s1_y_minus_r     <= '0;
      s1_a_minus_r     <= '0;
      s1_cm1_r         <= '0;
      s1_cm1_neg_r     <= '0;
      s1_cm1_neg_sat_r <= 1'b0;
      s1_target_r      <= '0;
      s1_eq_r          <= 1'b0;
      s1_first_r       <= 1'b0;
      s1_negate_r      <= 1'b0;
      s1_shift_r       <= '0;
      s1_slew_r        <= '0;
      sel_eq_r         <= 1'b0;
    end else begin
      s1_valid_r <= i_dec_valid;
      if (i_dec_valid) begin
        s1_y_plus_r      <= mm_negate ? y_cur : y_prev;
        s1_a_plus_r      <= mm_negate ? a_prev_r : i_dec_level;
        s1_y_minus_r     <= mm_negate ? y_prev : y_cur;
        s1_a_minus_r     <= mm_negate ? i_dec_level : a_prev_r;
        s1_cm1_r         <= i_cm1;
        s1_cm1_neg_r     <= cm1_neg_sat ? COEF_MAX : cm1_neg[C_W-1:0];
        s1_cm1_neg_sat_r <= cm1_neg_sat;
        s1_target_r      <= target;
        s1_eq_r          <= sel_eq;
        s1_first_r       <= sel_eq && !sel_eq_r;
        s1_negate_r      <= i_cfg.ted.eq_negate;
        s1_shift_r       <= sel_eq ? i_cfg.ted.eq_shift : i_cfg.ted.mm_shift;
        s1_slew_r        <= i_cfg.ted.beta_slew;
        sel_eq_r         <= sel_eq;
      end
    end
  end

  // STAGE 2: PRODUCTS AND BETA
  logic signed [PROD_W-1:0] s2_prod_plus_r;
  logic signed [PROD_W-1:0] s2_prod_minus_r;
  logic signed [EQ_W-1:0] s2_eq_sum_r;
  logic s2_valid_r;
  logic s2_eq_r;
  logic s2_first_r;
  logic s2_negate_r;
  logic [SHIFT_SEL_W-1:0] s2_shift_r;
  logic s2_sat_r;
  coef_t beta_r;
  logic beta_settled_r;  // the ramp has reached the table entry

  logic handover_sat;
  coef_t beta_start;
  logic signed [EQ_W-1:0] beta_diff;
  logic signed [EQ_W-1:0] slew;
  coef_t beta_nxt;

  assign handover_sat = s1_first_r && s1_cm1_neg_sat_r;

  // The handover loads -c[-1], so the detector output is zero at that symbol.
  always_comb begin
    beta_start = beta_r;
    if (s1_first_r) begin
      beta_start = s1_cm1_neg_r;
    end
  end

  // Beta ramp
  assign beta_diff = EQ_W'(s1_target_r) - EQ_W'(beta_start);
  assign slew = EQ_W'({1'b0, s1_slew_r});

  always_comb begin
    beta_nxt = s1_target_r;
    if (s1_slew_r != '0) begin
      if (beta_diff > slew) begin
        beta_nxt = beta_start + C_W'(slew);
      end else if (beta_diff < -slew) begin
        beta_nxt = beta_start - C_W'(slew);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r      <= 1'b0;
      s2_prod_plus_r  <= '0;
      s2_prod_minus_r <= '0;
      s2_eq_sum_r     <= '0;
      s2_eq_r         <= 1'b0;
      s2_first_r      <= 1'b0;
      s2_negate_r     <= 1'b0;
      s2_shift_r      <= '0;
      s2_sat_r        <= 1'b0;
      beta_r          <= '0;
      beta_settled_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      if (s1_valid_r) begin
        s2_prod_plus_r  <= s1_y_plus_r * s1_a_plus_r;
        s2_prod_minus_r <= s1_y_minus_r * s1_a_minus_r;
        s2_eq_sum_r     <= EQ_W'(s1_cm1_r) + EQ_W'(beta_start);
        s2_eq_r         <= s1_eq_r;
        s2_first_r      <= s1_first_r;
        s2_negate_r     <= s1_negate_r;
        s2_shift_r      <= s1_shift_r;
        s2_sat_r        <= handover_sat;
        if (s1_eq_r) begin
          beta_r <= beta_nxt;
        end
        beta_settled_r <= s1_eq_r && (beta_nxt == s1_target_r);
      end
    end
  end

  // STAGE 3: DIFFERENCE AND SIGN
  logic signed [RAW_W-1:0] s3_raw_r;
  logic s3_valid_r;
  logic s3_first_r;
  logic [SHIFT_SEL_W-1:0] s3_shift_r;
  logic s3_sat_r;

  logic signed [RAW_W-1:0] mm_raw;
  logic signed [RAW_W-1:0] eq_raw;

  assign mm_raw = RAW_W'(s2_prod_plus_r) - RAW_W'(s2_prod_minus_r);
  assign eq_raw = s2_negate_r ? -RAW_W'(s2_eq_sum_r) : RAW_W'(s2_eq_sum_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_raw_r   <= '0;
      s3_first_r <= 1'b0;
      s3_shift_r <= '0;
      s3_sat_r   <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      if (s2_valid_r) begin
        s3_raw_r   <= s2_eq_r ? eq_raw : mm_raw;
        s3_first_r <= s2_first_r;
        s3_shift_r <= s2_shift_r;
        s3_sat_r   <= s2_sat_r;
      end
    end
  end

  // STAGE 4: SHIFT AND SATURATE
  logic signed [RAW_W-1:0] shifted;
  logic out_sat;
  te_t te_nxt;
  logic te_valid_r;
  te_t te_r;
  logic sat_r;

  assign shifted = s3_raw_r >>> s3_shift_r;

  always_comb begin
    out_sat = 1'b0;
    te_nxt  = shifted[TE_W-1:0];
    if (shifted > RAW_W'(TE_MAX)) begin
      out_sat = 1'b1;
      te_nxt  = TE_MAX;
    end else if (shifted < RAW_W'(TE_MIN)) begin
      out_sat = 1'b1;
      te_nxt  = TE_MIN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      te_valid_r <= 1'b0;
      te_r       <= '0;
      sat_r      <= 1'b0;
    end else begin
      te_valid_r <= s3_valid_r;
      sat_r      <= s3_valid_r && (out_sat || s3_sat_r);
      if (s3_valid_r) begin
        te_r <= te_nxt;
      end
    end
  end

  assign o_te_valid     = te_valid_r;
  assign o_te           = te_r;
  assign o_beta_eff     = beta_r;
  assign o_beta_settled = beta_settled_r;
  assign o_sat_ted      = sat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic  first_out_r;  // output of a handover symbol
  coef_t beta_past_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_out_r <= 1'b0;
    end else if (s3_valid_r) begin
      first_out_r <= s3_first_r && !s3_sat_r;
    end
  end

`ifndef FORMAL
  // Every decision gives exactly one error, four cycles later.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> ##4 o_te_valid)
  else $error("gdf_ted: missing timing error");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_te_valid |-> $past(i_dec_valid, 4))
  else $error("gdf_ted: timing error without a decision");

  // Hitless handover
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_te_valid && first_out_r) |-> (o_te == '0))
  else $error("gdf_ted: non-zero error at the handover");
`endif

  // The ramp never moves beta by more than the slew, except at the handover load.
  logic signed [EQ_W-1:0] beta_move;
  logic ramp_checked_r;
  logic signed [EQ_W-1:0] slew_past_r;

  assign beta_move = EQ_W'(beta_r) - EQ_W'(beta_past_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ramp_checked_r <= 1'b0;
      slew_past_r    <= '0;
      beta_past_r    <= '0;
    end else begin
      ramp_checked_r <= s1_valid_r && s1_eq_r && !s1_first_r && (s1_slew_r != '0);
      slew_past_r    <= slew;
      beta_past_r    <= beta_r;
    end
  end

`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ramp_checked_r |->
      ((beta_move <= slew_past_r) && (beta_move >= -slew_past_r)))
  else $error("gdf_ted: beta moved faster than the slew");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beta_settled |-> s2_eq_r)
  else $error("gdf_ted: beta settled after a decision off the equalizer detector");
`endif
`endif

endmodule
