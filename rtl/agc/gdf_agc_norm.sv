// Receive-alone residual power and the equalizer input normalization shift.
module gdf_agc_norm
  import gdf_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_res_valid,
    input  line_t                    i_residual,
    input  logic                     i_latch,
    input  logic                     i_quiet,
    input  logic  [            15:0] i_norm_target,
    output logic  [NORM_SHIFT_W-1:0] o_norm_shift,
    output logic                     o_square_valid,
    output logic  [            31:0] o_square,
    output logic                     o_power_valid,   // o_power shows the new average
    output logic  [            31:0] o_power
);

  // WIDTHS
  localparam int RES_DROP = 4;
  localparam int MAG_W = LINE_W - RES_DROP;
  localparam int HALF_W = MAG_W / 2;
  localparam int SQUARE_W = 2 * MAG_W - 1;
  localparam int POWER_W = 32;
  localparam int POWER_SHIFT = 8;
  localparam int RP_LOG_W = $clog2(POWER_W) + 4;
  localparam int TARGET_LOG_W = $clog2(16) + 4;
  localparam int TARGET_OFFSET = 240;  // 16 * 14 for the target scale, plus 16 to round
  localparam int SHIFT_DIFF_W = RP_LOG_W + 2;
  localparam logic [NORM_SHIFT_W-1:0] SHIFT_RESET = NORM_SHIFT_W'(4);

  // STAGE 1: MAGNITUDE
  logic                           s1_valid_r;
  logic                           s1_latch_r;
  logic        [       MAG_W-1:0] s1_magnitude_r;
  logic signed [       MAG_W-1:0] reduced;

  // The target is read with the latching residual and held until the next one,
  // which comes later than the end of this pipeline.
  logic        [TARGET_LOG_W-1:0] target_log;
  logic        [TARGET_LOG_W-1:0] target_log_r;

  gdf_agc_log2 #(
      .IN_W(16)
  ) u_target_log (
      .i_value(i_norm_target),
      .o_log  (target_log)
  );

  assign reduced = i_residual[LINE_W-1:RES_DROP];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r     <= 1'b0;
      s1_latch_r     <= 1'b0;
      s1_magnitude_r <= '0;
      target_log_r   <= '0;
    end else begin
      s1_valid_r <= i_res_valid;
      s1_latch_r <= i_res_valid && i_latch;
      if (i_res_valid && i_latch) begin
        target_log_r <= target_log;
      end
      if (i_res_valid) begin
        s1_magnitude_r <= reduced[MAG_W-1] ? MAG_W'(-reduced) : MAG_W'(reduced);
      end
    end
  end

  // STAGE 2: PARTIAL SQUARES
  logic                s2_valid_r;
  logic                s2_latch_r;
  logic [2*HALF_W-1:0] s2_high_r;
  logic [2*HALF_W-1:0] s2_cross_r;
  logic [2*HALF_W-1:0] s2_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_latch_r <= 1'b0;
      s2_high_r  <= '0;
      s2_cross_r <= '0;
      s2_low_r   <= '0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_latch_r <= s1_latch_r;
      if (s1_valid_r) begin
        s2_high_r  <= s1_magnitude_r[MAG_W-1:HALF_W] * s1_magnitude_r[MAG_W-1:HALF_W];
        s2_cross_r <= s1_magnitude_r[MAG_W-1:HALF_W] * s1_magnitude_r[HALF_W-1:0];
        s2_low_r   <= s1_magnitude_r[HALF_W-1:0] * s1_magnitude_r[HALF_W-1:0];
      end
    end
  end

  // STAGE 3: SQUARE
  logic                s3_valid_r;
  logic                s3_latch_r;
  logic [SQUARE_W-1:0] s3_square_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r  <= 1'b0;
      s3_latch_r  <= 1'b0;
      s3_square_r <= '0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_latch_r <= s2_latch_r;
      if (s2_valid_r) begin
        s3_square_r <= (SQUARE_W'(s2_high_r) << MAG_W) + (SQUARE_W'(s2_cross_r) << (HALF_W + 1)) +
            SQUARE_W'(s2_low_r);
      end
    end
  end

  // STAGE 4: AVERAGE
  // The difference is registered before the update, so each cycle holds one carry chain.
  logic        [POWER_W-1:0] power_r;
  logic signed [  POWER_W:0] power_diff;
  logic signed [  POWER_W:0] power_diff_r;
  logic                      diff_valid_r;
  logic                      diff_latch_r;
  logic                      s4_latch_r;
  logic                      power_valid_r;

  assign power_diff = $signed(
      {1'b0, POWER_W'(s3_square_r)}
  ) - $signed(
      {1'b0, power_r}
  ) + (POWER_W + 1)'(2 ** (POWER_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_r       <= '0;
      power_diff_r  <= '0;
      diff_valid_r  <= 1'b0;
      diff_latch_r  <= 1'b0;
      s4_latch_r    <= 1'b0;
      power_valid_r <= 1'b0;
    end else begin
      diff_valid_r <= s3_valid_r;
      power_valid_r <= diff_valid_r;
      diff_latch_r <= s3_latch_r;
      s4_latch_r <= diff_latch_r;
      if (s3_valid_r) begin
        power_diff_r <= power_diff >>> POWER_SHIFT;
      end
      if (diff_valid_r) begin
        power_r <= POWER_W'($signed({1'b0, power_r}) + power_diff_r);
      end
    end
  end

  assign o_square_valid = s3_valid_r;
  assign o_square       = POWER_W'(s3_square_r);
  assign o_power_valid  = power_valid_r;
  assign o_power        = power_r;

  // STAGE 5: LOGARITHM
  logic [RP_LOG_W-1:0] power_log;
  logic [RP_LOG_W-1:0] s5_power_log_r;
  logic                s5_latch_r;

  gdf_agc_log2 #(
      .IN_W(POWER_W)
  ) u_power_log (
      .i_value(power_r),
      .o_log  (power_log)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_power_log_r <= '0;
      s5_latch_r     <= 1'b0;
    end else begin
      s5_latch_r <= s4_latch_r;
      if (s4_latch_r) begin
        s5_power_log_r <= power_log;
      end
    end
  end

  // STAGE 6: SHIFT
  logic signed [SHIFT_DIFF_W-1:0] shift_diff;
  logic signed [SHIFT_DIFF_W-6:0] shift_wide;
  logic        [NORM_SHIFT_W-1:0] shift_new;

  assign shift_diff = SHIFT_DIFF_W'(target_log_r) + SHIFT_DIFF_W'(TARGET_OFFSET) -
      SHIFT_DIFF_W'(s5_power_log_r);
  assign shift_wide = shift_diff[SHIFT_DIFF_W-1:5];

  always_comb begin
    if (shift_wide < 0) begin
      shift_new = '0;
    end else if (shift_wide > (SHIFT_DIFF_W - 5)'(2 ** NORM_SHIFT_W - 1)) begin
      shift_new = '1;
    end else begin
      shift_new = shift_wide[NORM_SHIFT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_norm_shift <= SHIFT_RESET;
    end else if (i_quiet) begin
      o_norm_shift <= SHIFT_RESET;
    end else if (s5_latch_r) begin
      o_norm_shift <= shift_new;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  shift_changes_at_latch_or_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_norm_shift
  ) && $past(
      i_rst_n
  ) |-> $past(
      s5_latch_r || i_quiet
  ))
  else $error("normalization shift changed outside a latch");

  residual_power_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) power_r <= POWER_W'(2 ** 30))
  else $error("residual power above its bound");
`endif

endmodule
