// Echo canceller update setup: the update step, the regressor address and the entering tap.
module gdf_ec_update
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                    i_valid,
    input logic        [              SHIFT_W-1:0] i_mu_shift,
    input logic signed [             EC_ERR_W-1:0] i_err,
    input logic        [$clog2(EC_HIST_DEPTH)-1:0] i_addr,
    input logic        [                      4:0] i_delay,
    input logic signed [                      3:0] i_pos,
    input logic signed [                      3:0] i_err_pos,
    input logic                                    i_realign_up,

    output logic signed [ EC_ERR_W+EC_COEF_LOW-1:0] o_step,
    output logic        [$clog2(EC_HIST_DEPTH)-1:0] o_upd_addr,
    output logic        [   $clog2(EC_SLOTS+1)-1:0] o_zero_slot,
    output logic        [     $clog2(EC_LANES)-1:0] o_zero_lane
);

  localparam int LANES = EC_LANES;
  localparam int SLOTS = EC_SLOTS;
  localparam int TAPS = EC_TAPS;
  localparam int DEPTH = EC_HIST_DEPTH;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int SLOT_W = $clog2(SLOTS + 1);
  localparam int LANE_W = $clog2(LANES);
  localparam int TAP_W = $clog2(TAPS);
  localparam int ERR_W = EC_ERR_W;
  localparam int LOW = EC_COEF_LOW;
  localparam int STEP_W = ERR_W + LOW;
  localparam int RECIP = 171;  // floor(x * 171 / 2048) = floor(x / 12) for x < 288
  localparam int RECIP_SHIFT = 11;

  typedef logic signed [3:0] pos_t;

  logic signed [   ERR_W:0] step_sum;
  logic        [ SHIFT_W:0] step_down;
  logic signed [ADDR_W+1:0] upd_addr_calc;
  pos_t                     zero_pos;
  logic signed [ TAP_W+1:0] zero_tap_calc;
  logic        [ TAP_W-1:0] zero_tap;
  logic        [ TAP_W+7:0] zero_prod;

  always_comb begin
    // Shifts up to LOW are exact in the coefficient's low bits, and larger ones round half up.
    step_down = (SHIFT_W + 1)'(i_mu_shift) - (SHIFT_W + 1)'(LOW);
    step_sum  = '0;
    if (step_down[SHIFT_W] || step_down == '0) begin
      o_step = STEP_W'(i_err) <<< (SHIFT_W'(LOW) - i_mu_shift);
    end else if (step_down >= (SHIFT_W + 1)'(ERR_W)) begin
      o_step = '0;
    end else begin
      step_sum = (ERR_W + 1)'(i_err) + ((ERR_W + 1)'(1) <<< (step_down - 1'b1));
      o_step   = STEP_W'(step_sum >>> step_down);
    end

    // Address of the error symbol's tap 0 at the offset in force for it. A pass moves the
    // realign position by one at most, so the address never passes the current one.
    upd_addr_calc = (ADDR_W + 2)'(i_addr) - (ADDR_W + 2)'(i_delay) - (ADDR_W + 2)'(i_pos) +
        (ADDR_W + 2)'(i_err_pos);
    if (upd_addr_calc < 0) begin
      upd_addr_calc = upd_addr_calc + (ADDR_W + 2)'(DEPTH);
    end
    o_upd_addr = ADDR_W'(upd_addr_calc);

    // entering tap: physical (-max(old, new position)) mod 240
    zero_pos = i_realign_up ? i_pos : i_pos + 4'sd1;
    zero_tap_calc = -(TAP_W + 2)'(zero_pos);
    if (zero_tap_calc < 0) begin
      zero_tap_calc = zero_tap_calc + (TAP_W + 2)'(TAPS);
    end
    zero_tap    = TAP_W'(zero_tap_calc);
    zero_prod   = (TAP_W + 8)'(zero_tap) * (TAP_W + 8)'(RECIP);
    o_zero_slot = SLOT_W'(zero_prod >> RECIP_SHIFT);
    o_zero_lane = LANE_W'(zero_tap - TAP_W'(o_zero_slot) * TAP_W'(LANES));
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_update_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> upd_addr_calc < (ADDR_W + 2)'(DEPTH));
`endif

endmodule
