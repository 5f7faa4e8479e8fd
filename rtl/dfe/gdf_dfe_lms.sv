// One sign-error LMS step with leakage and saturation on a stored coefficient.
module gdf_dfe_lms
  import gdf_pkg::*;
#(
    parameter int COEF_W = 24,
    parameter int REG_W = 16,
    parameter int PRE_SHIFT = 0,
    parameter bit UNSIGNED = 1'b0
) (
    input  logic [ COEF_W-1:0] i_coef,
    input  logic [  REG_W-1:0] i_regressor,
    input  logic               i_enable,
    input  logic               i_step_neg,
    input  logic               i_step_zero,
    input  logic [SHIFT_W-1:0] i_mu_shift,
    input  logic               i_leak,
    input  logic [SHIFT_W-1:0] i_leak_shift,
    output logic [ COEF_W-1:0] o_coef,
    output logic               o_sat
);

  localparam int STEP_W = REG_W + PRE_SHIFT + 1;
  localparam int ROUND_W = STEP_W + 1;
  localparam int SUM_W = COEF_W + 2;
  localparam logic signed [SUM_W-1:0] COEF_MAX =
      UNSIGNED ? SUM_W'((64'(1) << COEF_W) - 1) : SUM_W'((64'(1) << (COEF_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] COEF_MIN = UNSIGNED ? '0 : -(SUM_W'(64'(1) << (COEF_W - 1)));

  logic signed [ STEP_W-1:0] scaled;
  logic        [SHIFT_W-1:0] mu;
  logic signed [ROUND_W-1:0] rounded;
  logic signed [ STEP_W-1:0] step;
  logic signed [ STEP_W-1:0] delta;
  logic signed [  SUM_W-1:0] coef_ext;
  logic signed [  SUM_W-1:0] leak;
  logic                      leak_round;
  logic signed [  SUM_W-1:0] sum;

  // STEP
  // The step rounds half away from zero, so a negative regressor moves the coefficient exactly as far
  // as a positive one. A shift past STEP_W leaves the same zero step as STEP_W, so it is clamped there.
  always_comb begin
    scaled = STEP_W'($signed(i_regressor)) <<< PRE_SHIFT;
    mu = i_mu_shift;
    if (i_mu_shift > SHIFT_W'(STEP_W)) begin
      mu = SHIFT_W'(STEP_W);
    end
    rounded = ROUND_W'(scaled);
    if (mu != '0) begin
      rounded = rounded + (ROUND_W'(1) <<< (mu - 1'b1)) - ROUND_W'(scaled < 0);
    end
    step = STEP_W'(rounded >>> mu);
    if (i_step_zero) begin
      delta = '0;
    end else if (i_step_neg) begin
      delta = -step;
    end else begin
      delta = step;
    end
  end

  // LEAK AND SUM
  // The leak truncates toward zero. A negative coefficient whose shifted-out bits are not all zero
  // gets one back, which the sum takes as a carry.
  always_comb begin
    if (UNSIGNED) begin
      coef_ext = $signed({2'b00, i_coef});
    end else begin
      coef_ext = SUM_W'($signed(i_coef));
    end
    leak       = '0;
    leak_round = 1'b0;
    if (i_leak) begin
      leak       = coef_ext >>> i_leak_shift;
      leak_round = coef_ext < 0 && (coef_ext & ((SUM_W'(1) <<< i_leak_shift) - SUM_W'(1))) != '0;
    end
    sum = coef_ext + SUM_W'(delta) - leak - SUM_W'(leak_round);
  end

  // SATURATE
  always_comb begin
    o_coef = i_coef;
    o_sat  = 1'b0;
    if (i_enable) begin
      if (sum > COEF_MAX) begin
        o_coef = COEF_MAX[COEF_W-1:0];
        o_sat  = 1'b1;
      end else if (sum < COEF_MIN) begin
        o_coef = COEF_MIN[COEF_W-1:0];
        o_sat  = 1'b1;
      end else begin
        o_coef = sum[COEF_W-1:0];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!i_enable && !$isunknown(i_coef)) begin
      assert (o_coef == i_coef && !o_sat);
    end
  end
`endif

endmodule
