// FBF taps on past decisions, with their updates, on shift-add lanes.
module gdf_dfe_fbf
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pass control, stable through the pass
    input logic               i_clear,
    input logic               i_upd,
    input logic               i_step_neg,
    input logic               i_step_zero,
    input logic [SHIFT_W-1:0] i_mu,
    input logic               i_leak,
    input logic [SHIFT_W-1:0] i_leak_shift,

    // Pass timing
    input logic                  i_issue,
    input logic [DFE_SLOT_W-1:0] i_slot,
    input logic                  i_newest_go,

    // Decision history
    input logic   i_push,
    input level_t i_push_level,

    output logic signed [DFE_FBF_SUM_W-1:0]          o_sum,
    output logic        [     FBF_TAPS-1:0][B_W-1:0] o_coef,
    output logic                                     o_sat_coef
);

  localparam int LANES = DFE_FBF_LANES;
  localparam int HIST = FBF_TAPS + 1;
  localparam int TAP_IDX_W = 7;
  localparam int PROD_W = B_W + LEVEL_W;
  localparam int TREE_W = PROD_W + 3;

  // STATE
  // Index m holds b[m + 1], and hist_r[m] holds a[n - 1 - m] during the pass of n.
  logic   [DFE_FBF_COEF_W-1:0] coef_r[FBF_TAPS];
  level_t                      hist_r[    HIST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < HIST; m++) begin
        hist_r[m] <= '0;
      end
    end else if (i_push) begin
      hist_r[0] <= i_push_level;
      for (int m = 1; m < HIST; m++) begin
        hist_r[m] <= hist_r[m-1];
      end
    end
  end

  // READ STAGE
  // Lane l in slot s takes b[2 + 8s + l].
  logic   [     TAP_IDX_W-1:0] tap_nxt    [LANES];
  logic   [         LANES-1:0] lane_nxt;

  logic                        rd_valid_r;
  logic                        rd_first_r;
  logic   [         LANES-1:0] rd_lane_r;
  logic   [DFE_FBF_COEF_W-1:0] rd_coef_r  [LANES];
  level_t                      rd_a_prod_r[LANES];
  level_t                      rd_a_upd_r [LANES];
  logic   [     TAP_IDX_W-1:0] rd_tap_r   [LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      tap_nxt[l]  = TAP_IDX_W'(1 + l) + {i_slot, 3'b000};
      lane_nxt[l] = i_issue && (tap_nxt[l] < TAP_IDX_W'(FBF_TAPS));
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
  logic   [DFE_FBF_COEF_W-1:0] rd_coef_nxt  [LANES];
  level_t                      rd_a_prod_nxt[LANES];
  level_t                      rd_a_upd_nxt [LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rd_coef_nxt[l]   = '0;
      rd_a_prod_nxt[l] = '0;
      rd_a_upd_nxt[l]  = '0;
      for (int m = 1 + l; m < FBF_TAPS; m += LANES) begin
        if (i_slot == DFE_SLOT_W'((m - 1) / LANES)) begin
          rd_coef_nxt[l]   = coef_r[m];
          rd_a_prod_nxt[l] = hist_r[m];
          rd_a_upd_nxt[l]  = hist_r[m+1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      rd_coef_r[l]   <= rd_coef_nxt[l];
      rd_a_prod_r[l] <= rd_a_prod_nxt[l];
      rd_a_upd_r[l]  <= rd_a_upd_nxt[l];
      rd_tap_r[l]    <= tap_nxt[l];
    end
  end

  // UPDATE STAGE
  // b[1] is updated with the first slot, from its own registers.
  logic [DFE_FBF_COEF_W-1:0] lms_coef       [LANES];
  logic [         LANES-1:0] lms_sat;
  logic [DFE_FBF_COEF_W-1:0] new_coef       [LANES];
  logic [DFE_FBF_COEF_W-1:0] lms_newest;
  logic                      lms_newest_sat;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_lms
    gdf_dfe_lms #(
        .COEF_W   (DFE_FBF_COEF_W),
        .REG_W    (LEVEL_W),
        .PRE_SHIFT(DFE_COEF_EXT + DFE_FBF_EXT),
        .UNSIGNED (1'b0)
    ) u_lms (
        .i_coef      (rd_coef_r[l]),
        .i_regressor (rd_a_upd_r[l]),
        .i_enable    (i_upd),
        .i_step_neg  (i_step_neg),
        .i_step_zero (i_step_zero),
        .i_mu_shift  (i_mu),
        .i_leak      (i_leak),
        .i_leak_shift(i_leak_shift),
        .o_coef      (lms_coef[l]),
        .o_sat       (lms_sat[l])
    );
  end

  gdf_dfe_lms #(
      .COEF_W   (DFE_FBF_COEF_W),
      .REG_W    (LEVEL_W),
      .PRE_SHIFT(DFE_COEF_EXT + DFE_FBF_EXT),
      .UNSIGNED (1'b0)
  ) u_lms_newest (
      .i_coef      (coef_r[0]),
      .i_regressor (hist_r[1]),
      .i_enable    (i_upd),
      .i_step_neg  (i_step_neg),
      .i_step_zero (i_step_zero),
      .i_mu_shift  (i_mu),
      .i_leak      (i_leak),
      .i_leak_shift(i_leak_shift),
      .o_coef      (lms_newest),
      .o_sat       (lms_newest_sat)
  );

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      new_coef[l] = i_clear ? '0 : lms_coef[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < FBF_TAPS; m++) begin
        coef_r[m] <= '0;
      end
    end else begin
      if (rd_valid_r) begin
        for (int m = 1; m < FBF_TAPS; m++) begin
          if (rd_lane_r[(m-1)%LANES] && rd_tap_r[(m-1)%LANES] == TAP_IDX_W'(m)) begin
            coef_r[m] <= new_coef[(m-1)%LANES];
          end
        end
      end
      if (rd_valid_r && rd_first_r) begin
        coef_r[0] <= i_clear ? '0 : lms_newest;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sat_coef <= 1'b0;
    end else begin
      o_sat_coef <= rd_valid_r && !i_clear && (|(lms_sat & rd_lane_r) || (rd_first_r && lms_newest_sat));
    end
  end

  logic                  up_valid_r;
  logic                  up_first_r;
  logic      [LANES-1:0] up_lane_r;
  fbf_coef_t             up_coef_r  [LANES];
  level_t                up_a_r     [LANES];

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
      up_coef_r[l] <= new_coef[l][DFE_FBF_COEF_W-1-:B_W];
      up_a_r[l]    <= rd_a_prod_r[l];
    end
  end

  // PRODUCTS
  logic signed [PROD_W-1:0] prod_r       [LANES];
  logic                     prod_valid_r;
  logic                     prod_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
      prod_first_r <= 1'b0;
    end else begin
      prod_valid_r <= up_valid_r;
      prod_first_r <= up_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (up_lane_r[l]) begin
        prod_r[l] <= up_coef_r[l] * up_a_r[l];
      end else begin
        prod_r[l] <= '0;
      end
    end
  end

  // LANE SUM
  logic signed [TREE_W-1:0] tree_nxt;
  logic signed [TREE_W-1:0] tree_r;
  logic                     tree_valid_r;
  logic                     tree_first_r;

  always_comb begin
    tree_nxt = '0;
    for (int l = 0; l < LANES; l++) begin
      tree_nxt = tree_nxt + TREE_W'(prod_r[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_valid_r <= 1'b0;
      tree_first_r <= 1'b0;
    end else begin
      tree_valid_r <= prod_valid_r;
      tree_first_r <= prod_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tree_r <= tree_nxt;
  end

  // ACCUMULATOR
  // The first slot starts from half a z LSB, so that the final shift rounds F half up.
  localparam logic signed [DFE_FBF_ACC_W-1:0] ROUND_HALF = DFE_FBF_ACC_W'(1) <<< (DFE_FBF_FRAC - 1);

  logic signed [DFE_FBF_ACC_W-1:0] acc_base;
  logic signed [DFE_FBF_ACC_W-1:0] acc_r;

  assign acc_base = tree_first_r ? ROUND_HALF : acc_r;

  always_ff @(posedge i_clk) begin
    if (tree_valid_r) begin
      acc_r <= acc_base + DFE_FBF_ACC_W'(tree_r);
    end
  end

  // NEWEST DECISION
  // a[n-1] joins the sum last, so the decision loop spans three clocks.
  logic signed [PROD_W-1:0] newest_prod;

  always_comb begin
    newest_prod = $signed(coef_r[0][DFE_FBF_COEF_W-1-:B_W]) * hist_r[0];
  end

  logic signed [DFE_FBF_ACC_W-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    if (i_newest_go) begin
      sum_r <= acc_r + DFE_FBF_ACC_W'(newest_prod);
    end
  end

  assign o_sum = DFE_FBF_SUM_W'(sum_r >>> DFE_FBF_FRAC);

  // OUTPUTS
  always_comb begin
    for (int m = 0; m < FBF_TAPS; m++) begin
      o_coef[m] = coef_r[m][DFE_FBF_COEF_W-1-:B_W];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // No decision enters the history while a pass reads it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !i_issue && !rd_valid_r && !i_newest_go);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> i_slot < DFE_SLOT_W'(DFE_SLOTS));

  // The sum of the older taps is complete when the newest joins it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_newest_go |-> !tree_valid_r && !prod_valid_r && !up_valid_r);
`endif

endmodule
