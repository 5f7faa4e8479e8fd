// Miter of the normalization unit against its copy with mutant m31 applied.
module gdf_agc_norm_miter
  import gdf_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_res_valid,
    input line_t        i_residual,
    input logic         i_latch,
    input logic         i_quiet,
    input logic  [15:0] i_norm_target
);

  // UNITS
  logic [NORM_SHIFT_W-1:0] gold_shift;
  logic [NORM_SHIFT_W-1:0] mutant_shift;

  gdf_agc_norm u_gold (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_res_valid  (i_res_valid),
      .i_residual   (i_residual),
      .i_latch      (i_latch),
      .i_quiet      (i_quiet),
      .i_norm_target(i_norm_target),
      .o_norm_shift (gold_shift)
  );

  gdf_agc_norm_mutant u_mutant (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_res_valid  (i_res_valid),
      .i_residual   (i_residual),
      .i_latch      (i_latch),
      .i_quiet      (i_quiet),
      .i_norm_target(i_norm_target),
      .o_norm_shift (mutant_shift)
  );

  // ENVIRONMENT
  // The solver starts from any state, so the first cycle is held in reset.
  // Reset stays free after that, so resets in mid-operation are covered.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // CYCLES SINCE RESET
  // The spurious valid leaves the pipeline four cycles after reset, at the
  // power average, so both copies hold the same state from there on.
  localparam int SETTLE = 4;

  logic [2:0] since_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != '1) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  // PROPERTIES
  // Equal state after the spurious sample is the invariant that k-induction
  // needs, because the power average can differ for long with equal outputs.
  always_comb begin
    if (started_r) begin
      assert (gold_shift == mutant_shift);
    end

    if (started_r && since_reset_r >= SETTLE) begin
      assert (u_gold.s1_valid_r == u_mutant.s1_valid_r);
      assert (u_gold.s1_latch_r == u_mutant.s1_latch_r);
      assert (u_gold.s1_magnitude_r == u_mutant.s1_magnitude_r);
      assert (u_gold.target_log_r == u_mutant.target_log_r);
      assert (u_gold.s2_valid_r == u_mutant.s2_valid_r);
      assert (u_gold.s2_latch_r == u_mutant.s2_latch_r);
      assert (u_gold.s2_high_r == u_mutant.s2_high_r);
      assert (u_gold.s2_cross_r == u_mutant.s2_cross_r);
      assert (u_gold.s2_low_r == u_mutant.s2_low_r);
      assert (u_gold.s3_valid_r == u_mutant.s3_valid_r);
      assert (u_gold.s3_latch_r == u_mutant.s3_latch_r);
      assert (u_gold.s3_square_r == u_mutant.s3_square_r);
      assert (u_gold.power_r == u_mutant.power_r);
      assert (u_gold.power_diff_r == u_mutant.power_diff_r);
      assert (u_gold.diff_valid_r == u_mutant.diff_valid_r);
      assert (u_gold.diff_latch_r == u_mutant.diff_latch_r);
      assert (u_gold.s4_latch_r == u_mutant.s4_latch_r);
      assert (u_gold.s5_power_log_r == u_mutant.s5_power_log_r);
      assert (u_gold.s5_latch_r == u_mutant.s5_latch_r);
      assert (u_gold.o_norm_shift == u_mutant.o_norm_shift);
    end
  end

endmodule
