// Echo canceller step learning: the learning step of a pass and the taps that take it.
module gdf_ec_learn
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pass context
    input  logic signed [EC_ERR_W+EC_COEF_LOW-1:0] i_step,
    input  logic        [             SHIFT_W-1:0] i_shift,
    output logic signed [EC_ERR_W+EC_COEF_LOW-1:0] o_learn_step,

    // Read stage
    input  logic        [$clog2(EC_SLOTS+1)-1:0] i_slot,
    input  logic signed [                   3:0] i_pos,
    output logic                                 o_learn_tap[EC_LANES]
);

  localparam int LANES = EC_LANES;
  localparam int TAPS = EC_TAPS;
  localparam int TAP_W = $clog2(TAPS);
  localparam int STEP_W = EC_ERR_W + EC_COEF_LOW;

  // LEARNING STEP
  // The step taps share the coefficients' LSB and take the update step 2^-learn_shift times,
  // rounded half away from zero, so that increments of opposite sign stay symmetric. A
  // negative step adds one less than the half before the arithmetic shift, which gives that
  // rounding without taking the magnitude.
  logic signed [STEP_W-1:0] learn_half;
  logic signed [  STEP_W:0] learn_sum;

  always_comb begin
    learn_half = '0;
    learn_sum  = '0;
    if (i_shift == '0) begin
      o_learn_step = i_step;
    end else if (i_shift >= SHIFT_W'(STEP_W)) begin
      o_learn_step = '0;
    end else begin
      learn_half = STEP_W'(1) << (i_shift - 1'b1);
      learn_sum = (STEP_W + 1)'(i_step) + (STEP_W + 1)'(learn_half) -
          (STEP_W + 1)'(i_step[STEP_W-1]);
      o_learn_step = STEP_W'(learn_sum >>> i_shift);
    end
  end

  // LEARNING REGION
  // Only the first EC_LEARN_TAPS logical taps learn, which hold nearly all of a step's change.
  // Logical tap j of physical tap p is (p + R) mod 240. The flag is registered from the read
  // stage, where the pass context is already in place.
  logic signed [TAP_W+1:0] learn_tap_calc[LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      learn_tap_calc[l] = (TAP_W + 2)'(i_slot) * (TAP_W + 2)'(LANES) + (TAP_W + 2)'(l) +
          (TAP_W + 2)'(i_pos);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        o_learn_tap[l] <= 1'b0;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        o_learn_tap[l] <= (learn_tap_calc[l] >= 0 &&
            learn_tap_calc[l] < (TAP_W + 2)'(EC_LEARN_TAPS)) ||
            learn_tap_calc[l] >= (TAP_W + 2)'(TAPS);
      end
    end
  end

endmodule
