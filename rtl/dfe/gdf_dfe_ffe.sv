// FFE precursor taps and the gain g, with their updates, on two shared multipliers.
module gdf_dfe_ffe
  import gdf_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input gain_t i_g_init,

    // Window x[k - p] at index p, cursor at the top, stable through the pass
    input logic [FFE_TAPS-1:0][X_W-1:0] i_window,

    // Pass control, stable through the pass
    input logic               i_clear,
    input logic               i_upd_ffe,
    input logic               i_upd_g,
    input logic               i_g_relative,
    input logic               i_g_floor,
    input logic               i_g_steer,
    input logic               i_g_steer_up,
    input logic               i_step_neg,
    input logic               i_step_zero,
    input logic [SHIFT_W-1:0] i_mu_ffe,
    input logic [SHIFT_W-1:0] i_mu_cm1,
    input logic [SHIFT_W-1:0] i_mu_g,
    input logic               i_leak,
    input logic [SHIFT_W-1:0] i_leak_shift,

    // Pass timing
    input logic                  i_issue,
    input logic [DFE_SLOT_W-1:0] i_slot,
    input logic                  i_gain_go,

    output logic signed [DFE_GAIN_PROD_W-1:0]          o_gain_product,
    output logic                                       o_sat_u,
    output logic        [       FFE_TAPS-2:0][C_W-1:0] o_coef,
    output gain_t                                      o_g,
    output logic                                       o_sat_coef,
    output logic                                       o_sat_g
);

  localparam int MULT_A_W = 17;
  localparam int ACC_W = 36;
  localparam int ACC_FRAC = C_W - 2;
  localparam int PRECURSORS = FFE_TAPS - 1;
  localparam int TAP_IDX_W = 5;
  localparam int LANES = 2;
  localparam int LAST_SLOT = DFE_SLOTS - 1;
  localparam int ROUND_GAIN = 1 << (G_FRAC - 1);

  // COEFFICIENTS
  // Index p holds c[-(23 - p)], the snapshot order.
  logic [DFE_COEF_ACC_W-1:0] coef_r     [PRECURSORS];
  logic [DFE_COEF_ACC_W-1:0] g_r;
  x_t                        u_r;

  // READ STAGE
  logic                      rd_valid_r;
  logic                      rd_first_r;
  logic [         LANES-1:0] rd_lane_r;
  logic [DFE_COEF_ACC_W-1:0] rd_coef_r  [     LANES];
  x_t                        rd_x_prod_r[     LANES];
  x_t                        rd_x_upd_r [     LANES];
  logic [     TAP_IDX_W-1:0] rd_tap_r   [     LANES];

  logic [     TAP_IDX_W-1:0] tap_nxt    [     LANES];
  logic [         LANES-1:0] lane_nxt;

  always_comb begin
    tap_nxt[0]  = {i_slot, 1'b0};
    tap_nxt[1]  = {i_slot, 1'b1};
    lane_nxt[0] = i_issue;
    lane_nxt[1] = i_issue && (i_slot != DFE_SLOT_W'(LAST_SLOT));
    for (int l = 0; l < LANES; l++) begin
      if (!lane_nxt[l]) begin
        tap_nxt[l] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_first_r <= 1'b0;
      rd_lane_r  <= '0;
    end else begin
      rd_valid_r <= i_issue;
      rd_first_r <= i_issue && (i_slot == '0);
      rd_lane_r  <= lane_nxt;
    end
  end

  // Each lane sees only its own twelve taps, so its read mux is selected by the slot alone.
  logic [DFE_COEF_ACC_W-1:0] rd_coef_nxt  [LANES];
  x_t                        rd_x_prod_nxt[LANES];
  x_t                        rd_x_upd_nxt [LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rd_coef_nxt[l]   = '0;
      rd_x_prod_nxt[l] = '0;
      rd_x_upd_nxt[l]  = '0;
      for (int p = l; p < PRECURSORS; p += LANES) begin
        if (i_slot == DFE_SLOT_W'(p / LANES)) begin
          rd_coef_nxt[l]   = coef_r[p];
          rd_x_prod_nxt[l] = i_window[p];
          rd_x_upd_nxt[l]  = i_window[p+1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      rd_coef_r[l]   <= rd_coef_nxt[l];
      rd_x_prod_r[l] <= rd_x_prod_nxt[l];
      rd_x_upd_r[l]  <= rd_x_upd_nxt[l];
      rd_tap_r[l]    <= tap_nxt[l];
    end
  end

  // UPDATE STAGE
  // c[-1] keeps the gear's step while the other taps settle, because the timing loop reads it.
  logic [SHIFT_W-1:0] lms_mu[LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lms_mu[l] = (rd_tap_r[l] == TAP_IDX_W'(PRECURSORS - 1)) ? i_mu_cm1 : i_mu_ffe;
    end
  end

  logic [DFE_COEF_ACC_W-1:0] lms_coef  [LANES];
  logic [         LANES-1:0] lms_sat;
  logic [DFE_COEF_ACC_W-1:0] new_coef  [LANES];
  logic [DFE_COEF_ACC_W-1:0] lms_g;
  logic                      lms_g_sat;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_lms
    gdf_dfe_lms #(
        .COEF_W   (DFE_COEF_ACC_W),
        .REG_W    (X_W),
        .PRE_SHIFT(0),
        .UNSIGNED (1'b0)
    ) u_lms (
        .i_coef      (rd_coef_r[l]),
        .i_regressor (rd_x_upd_r[l]),
        .i_enable    (i_upd_ffe),
        .i_step_neg  (i_step_neg),
        .i_step_zero (i_step_zero),
        .i_mu_shift  (lms_mu[l]),
        .i_leak      (i_leak),
        .i_leak_shift(i_leak_shift),
        .o_coef      (lms_coef[l]),
        .o_sat       (lms_sat[l])
    );
  end

  // A released g steps by 2^-G_RELATIVE_SHIFT of itself, in the direction of sign(u), so that it
  // follows a level step at the same rate in both directions and on every loop. Gear 3 shifts the
  // same regressor by its own step shift.
  localparam int G_RELATIVE_SHIFT = 9;
  // A steered g takes its direction from the AGC instead of the error.
  x_t   g_regressor;
  logic g_step_neg;
  logic g_step_zero;

  always_comb begin
    g_regressor = u_r;
    g_step_neg  = i_step_neg;
    g_step_zero = i_step_zero;
    if (i_g_relative) begin
      g_regressor = X_W'(g_r[DFE_COEF_ACC_W-1:G_RELATIVE_SHIFT]);
      if (u_r[X_W-1] && !i_g_steer) begin
        g_regressor = -g_regressor;
      end
    end
    if (i_g_steer) begin
      g_step_neg  = !i_g_steer_up;
      g_step_zero = 1'b0;
    end
  end

  gdf_dfe_lms #(
      .COEF_W   (DFE_COEF_ACC_W),
      .REG_W    (X_W),
      .PRE_SHIFT(0),
      .UNSIGNED (1'b1)
  ) u_lms_g (
      .i_coef      (g_r),
      .i_regressor (g_regressor),
      .i_enable    (i_upd_g),
      .i_step_neg  (g_step_neg),
      .i_step_zero (g_step_zero),
      .i_mu_shift  (i_mu_g),
      .i_leak      (i_leak),
      .i_leak_shift(i_leak_shift),
      .o_coef      (lms_g),
      .o_sat       (lms_g_sat)
  );

  // An acquisition update holds g at or above half of its start value.
  logic [DFE_COEF_ACC_W-1:0] g_floor;
  logic [DFE_COEF_ACC_W-1:0] new_g;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      new_coef[l] = i_clear ? '0 : lms_coef[l];
    end
    g_floor = {1'b0, i_g_init, (DFE_COEF_EXT - 1)'(0)};
    new_g   = lms_g;
    if (i_clear) begin
      new_g = {i_g_init, DFE_COEF_EXT'(0)};
    end else if (i_upd_g && i_g_floor && lms_g < g_floor) begin
      new_g = g_floor;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < PRECURSORS; p++) begin
        coef_r[p] <= '0;
      end
      g_r <= {i_g_init, DFE_COEF_EXT'(0)};
    end else begin
      if (rd_valid_r) begin
        for (int p = 0; p < PRECURSORS; p++) begin
          if (rd_lane_r[p%LANES] && rd_tap_r[p%LANES] == TAP_IDX_W'(p)) begin
            coef_r[p] <= new_coef[p%LANES];
          end
        end
      end
      if (rd_valid_r && rd_first_r) begin
        g_r <= new_g;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sat_coef <= 1'b0;
      o_sat_g    <= 1'b0;
    end else begin
      o_sat_coef <= rd_valid_r && !i_clear && |(lms_sat & rd_lane_r);
      o_sat_g    <= rd_valid_r && rd_first_r && !i_clear && lms_g_sat;
    end
  end

  logic              up_valid_r;
  logic              up_first_r;
  logic  [LANES-1:0] up_lane_r;
  coef_t             up_coef_r  [LANES];
  x_t                up_x_r     [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_valid_r <= 1'b0;
      up_first_r <= 1'b0;
      up_lane_r  <= '0;
    end else begin
      up_valid_r <= rd_valid_r;
      up_first_r <= rd_first_r;
      up_lane_r  <= rd_lane_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      up_coef_r[l] <= new_coef[l][DFE_COEF_ACC_W-1-:C_W];
      up_x_r[l]    <= rd_x_prod_r[l];
    end
  end

  // MULTIPLIERS
  // Multiplier A also forms g u once the last precursor product has left it.
  logic signed [       MULT_A_W-1:0] mult_a  [LANES];
  logic signed [            X_W-1:0] mult_b  [LANES];
  logic signed [DFE_GAIN_PROD_W-1:0] mult_add[LANES];
  logic signed [DFE_GAIN_PROD_W-1:0] product [LANES];
  x_t                                u_sat;
  logic                              u_over;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      mult_a[l] = '0;
      if (up_lane_r[l]) begin
        mult_a[l] = MULT_A_W'(up_coef_r[l]);
      end
      mult_b[l]   = up_x_r[l];
      mult_add[l] = '0;
    end
    if (i_gain_go) begin
      mult_a[0]   = $signed({1'b0, g_r[DFE_COEF_ACC_W-1-:G_W]});
      mult_b[0]   = u_sat;
      mult_add[0] = DFE_GAIN_PROD_W'(ROUND_GAIN);
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_mult
    gdf_dfe_mult #(
        .A_W(MULT_A_W),
        .B_W(X_W),
        .P_W(DFE_GAIN_PROD_W)
    ) u_mult (
        .i_clk    (i_clk),
        .i_a      (mult_a[l]),
        .i_b      (mult_b[l]),
        .i_add    (mult_add[l]),
        .o_product(product[l])
    );
  end

  logic m1_valid_r;
  logic m1_first_r;
  logic m2_valid_r;
  logic m2_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_valid_r <= 1'b0;
      m1_first_r <= 1'b0;
      m2_valid_r <= 1'b0;
      m2_first_r <= 1'b0;
    end else begin
      m1_valid_r <= up_valid_r;
      m1_first_r <= up_first_r;
      m2_valid_r <= m1_valid_r;
      m2_first_r <= m1_first_r;
    end
  end

  // ACCUMULATOR
  // The cursor tap and the rounding constant of u seed the sum.
  logic signed [ACC_W-1:0] acc_r;
  logic signed [ACC_W-1:0] acc_seed;
  logic signed [ACC_W-1:0] acc_base;

  always_comb begin
    acc_seed = (ACC_W'($signed(i_window[FFE_TAPS-1])) <<< ACC_FRAC) + ACC_W'(1 << (ACC_FRAC - 1));
    acc_base = m2_first_r ? acc_seed : acc_r;
  end

  always_ff @(posedge i_clk) begin
    if (m2_valid_r) begin
      acc_r <= acc_base + ACC_W'(product[0]) + ACC_W'(product[1]);
    end
  end

  // FFE OUTPUT
  localparam int U_FULL_W = ACC_W - ACC_FRAC;
  logic signed [U_FULL_W-1:0] u_full;

  always_comb begin
    u_full = U_FULL_W'(acc_r >>> ACC_FRAC);
    u_over = 1'b0;
    u_sat  = u_full[X_W-1:0];
    if (u_full > U_FULL_W'(32767)) begin
      u_sat  = 16'sh7fff;
      u_over = 1'b1;
    end else if (u_full < -U_FULL_W'(32768)) begin
      u_sat  = -16'sh8000;
      u_over = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u_r     <= '0;
      o_sat_u <= 1'b0;
    end else begin
      o_sat_u <= i_gain_go && u_over;
      if (i_gain_go) begin
        u_r <= u_sat;
      end
    end
  end

  // OUTPUTS
  assign o_gain_product = product[0];
  assign o_g = g_r[DFE_COEF_ACC_W-1-:G_W];

  always_comb begin
    for (int p = 0; p < PRECURSORS; p++) begin
      o_coef[p] = coef_r[p][DFE_COEF_ACC_W-1-:C_W];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Multiplier A is free for g u only after the last precursor product left it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gain_go |-> !up_valid_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> i_slot <= DFE_SLOT_W'(LAST_SLOT));

  // The accumulator is seeded exactly once a pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue && i_slot == '0 |-> !rd_valid_r);

  // An acquisition update never leaves g below its floor
  logic floor_write;
  assign floor_write = rd_valid_r && rd_first_r && !i_clear && i_upd_g && i_g_floor;
  assert property (@(posedge i_clk) disable iff (!i_rst_n) floor_write |=> g_r >= $past(g_floor));
`endif

endmodule
