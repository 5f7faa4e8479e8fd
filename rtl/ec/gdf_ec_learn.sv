// Echo canceller step learning: the learning step of a pass and the taps that take it.
module gdf_ec_learn
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pass context
    input  logic signed [             EC_ERR_W-1:0] i_step,
    input  logic        [              SHIFT_W-1:0] i_shift,
    output logic signed [EC_ERR_W+EC_STEP_FRAC-1:0] o_learn_step,

    // Read stage
    input  logic        [$clog2(EC_SLOTS+1)-1:0] i_slot,
    input  logic signed [                   3:0] i_pos,
    output logic                                 o_learn_tap[EC_LANES]
);

  localparam int LANES = EC_LANES;
  localparam int TAPS = EC_TAPS;
  localparam int TAP_W = $clog2(TAPS);
  localparam int ERR_W = EC_ERR_W;
  localparam int LEARN_W = ERR_W + EC_STEP_FRAC;

  // LEARNING STEP
  // The step taps take the coefficient step 2^(EC_STEP_FRAC - learn_shift) times, exact up
  // to a shift of EC_STEP_FRAC and rounded half away from zero above it, so that increments
  // of opposite sign stay symmetric. A negative step adds one less than the half before the
  // arithmetic shift, which gives that rounding without taking the magnitude.
  logic        [SHIFT_W:0] learn_down;
  logic signed [ERR_W-1:0] learn_half;
  logic signed [  ERR_W:0] learn_sum;

  always_comb begin
    learn_down = (SHIFT_W + 1)'(i_shift) - (SHIFT_W + 1)'(EC_STEP_FRAC);
    learn_half = '0;
    learn_sum  = '0;
    if (learn_down[SHIFT_W] || learn_down == '0) begin
      o_learn_step = LEARN_W'(i_step) <<< (SHIFT_W'(EC_STEP_FRAC) - i_shift);
    end else if (learn_down >= (SHIFT_W + 1)'(ERR_W)) begin
      o_learn_step = '0;
    end else begin
      learn_half = ERR_W'(1) << (learn_down - 1'b1);
      learn_sum = (ERR_W + 1)'(i_step) + (ERR_W + 1)'(learn_half) - (ERR_W + 1)'(i_step[ERR_W-1]);
      o_learn_step = LEARN_W'(learn_sum >>> learn_down);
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
