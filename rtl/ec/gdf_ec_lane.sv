// One echo canceller lane: rings of coefficients and step taps with their update and product.
module gdf_ec_lane
  import gdf_pkg::*;
#(
    parameter int SLOTS       = EC_SLOTS,
    parameter int COEF_W      = EC_COEF_W,
    parameter int LOW         = EC_COEF_LOW,
    parameter int STEP_W      = EC_ERR_W + EC_COEF_LOW,
    parameter int TAP_W       = EC_STEP_W,
    parameter int LEARN_W     = EC_ERR_W + EC_COEF_LOW,
    parameter int COMP_W      = 3,
    parameter int PROD_W      = EC_COEF_W + LEVEL_W,
    parameter int SNAP_STEP_W = EC_STEP_W - EC_SNAP_STEP_LOW,
    parameter int POS_W       = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Update stage, one slot a clock
    input logic                      i_rotate,
    input logic                      i_clear,
    input logic                      i_zero,
    input logic                      i_upd_en,
    input logic signed [ STEP_W-1:0] i_step,
    input level_t                    i_upd_level,
    input logic                      i_leak_en,
    input logic        [SHIFT_W-1:0] i_leak_shift,
    input level_t                    i_filt_level,
    input logic signed [ COMP_W-1:0] i_comp,            // master steps to add, stable over the pass
    input logic                      i_learn_en,
    input logic signed [LEARN_W-1:0] i_learn_step,
    input logic                      i_learn_up,
    input logic                      i_step_leak_en,
    input logic        [SHIFT_W-1:0] i_step_leak_shift,

    // Product, two clocks after the update
    output logic signed [PROD_W-1:0] o_product,
    output logic                     o_sat,
    output logic                     o_sat_step,

    // Snapshot
    input  logic        [      POS_W-1:0] i_snap_pos,
    output logic signed [     COEF_W-1:0] o_snap_coef,
    output logic signed [SNAP_STEP_W-1:0] o_snap_step
);

  localparam int ACC_W = COEF_W + LOW;
  localparam int SUM_W = ACC_W + 2;
  localparam int TAP_SUM_W = TAP_W + 2;
  localparam int MOVE_W = TAP_W + COMP_W - 1;
  localparam logic signed [SUM_W-1:0] COEF_MAX = SUM_W'((64'(1) << (ACC_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] COEF_MIN = -(SUM_W'(64'(1) << (ACC_W - 1)));
  localparam logic signed [TAP_SUM_W-1:0] TAP_MAX = TAP_SUM_W'((64'(1) << (TAP_W - 1)) - 1);
  localparam logic signed [TAP_SUM_W-1:0] TAP_MIN = -(TAP_SUM_W'(64'(1) << (TAP_W - 1)));
  localparam int DIGITS = LEVEL_W / 2;
  localparam logic [SUM_W-1:0] ALL_ONES = '1;
  localparam logic [TAP_SUM_W-1:0] TAP_ONES = '1;

  // RINGS
  // Slot t sits at ring_r[(t - rotations) mod SLOTS], and the last entry takes the updated value.
  logic signed [ ACC_W-1:0] ring_r       [SLOTS];
  logic signed [ TAP_W-1:0] step_ring_r  [SLOTS];
  logic signed [ ACC_W-1:0] coef_new;
  logic signed [ TAP_W-1:0] step_new;
  logic                     sat_new;
  logic                     step_sat_new;

  // COMPENSATION, ONE CLOCK AHEAD
  // The move of the slot that reaches the update logic next is formed from the step tap a
  // clock early, which keeps the multiple out of the update path.
  logic        [COMP_W-2:0] comp_abs;
  logic signed [ TAP_W-1:0] move_src;
  logic signed [MOVE_W-1:0] move_abs;
  logic signed [MOVE_W-1:0] move_nxt;
  logic signed [MOVE_W-1:0] move_r;

  always_comb begin
    move_src = i_rotate ? step_ring_r[1] : step_ring_r[0];
    comp_abs = i_comp[COMP_W-1] ? (COMP_W - 1)'(-i_comp) : (COMP_W - 1)'(i_comp);
    move_abs = '0;
    if (comp_abs[0]) begin
      move_abs = MOVE_W'(move_src);
    end
    if (comp_abs[1]) begin
      move_abs = move_abs + (MOVE_W'(move_src) <<< 1);
    end
    move_nxt = move_abs;
    if (i_comp[COMP_W-1]) begin
      move_nxt = -move_abs;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_r <= '0;
    end else begin
      move_r <= move_nxt;
    end
  end

  // UPDATE
  logic signed [    SUM_W-1:0] coef_in;
  logic signed [    SUM_W-1:0] leak;
  logic signed [    SUM_W-1:0] delta;
  logic signed [    SUM_W-1:0] move;
  logic signed [    SUM_W-1:0] sum;
  logic signed [TAP_SUM_W-1:0] step_in;
  logic signed [TAP_SUM_W-1:0] step_leak;
  logic signed [TAP_SUM_W-1:0] learn;
  logic signed [TAP_SUM_W-1:0] step_sum;
  logic                        leak_round;
  logic                        step_leak_round;

  always_comb begin
    // Leakage rounds toward zero, so a negative coefficient takes one more than the shift gives
    // when bits are shifted out.
    coef_in    = (i_clear || i_zero) ? '0 : SUM_W'(ring_r[0]);
    leak       = '0;
    leak_round = 1'b0;
    if (i_leak_en) begin
      leak       = coef_in >>> i_leak_shift;
      leak_round = coef_in[SUM_W-1] && ((coef_in & ~(ALL_ONES << i_leak_shift)) != '0);
    end

    delta = '0;
    learn = '0;
    if (i_upd_en && i_upd_level != '0) begin
      delta = i_upd_level[LEVEL_W-1] ? -SUM_W'(i_step) : SUM_W'(i_step);
      if (i_learn_en) begin
        learn = (i_upd_level[LEVEL_W-1] ^ !i_learn_up) ? -TAP_SUM_W'(i_learn_step) :
            TAP_SUM_W'(i_learn_step);
      end
    end

    move = (i_clear || i_zero) ? '0 : SUM_W'(move_r);
    sum  = coef_in - leak - SUM_W'(leak_round) + delta + move;

    if (i_clear) begin
      coef_new = '0;
      sat_new  = 1'b0;
    end else if (sum > COEF_MAX) begin
      coef_new = COEF_MAX[ACC_W-1:0];
      sat_new  = 1'b1;
    end else if (sum < COEF_MIN) begin
      coef_new = COEF_MIN[ACC_W-1:0];
      sat_new  = 1'b1;
    end else begin
      coef_new = sum[ACC_W-1:0];
      sat_new  = 1'b0;
    end

    step_in         = (i_clear || i_zero) ? '0 : TAP_SUM_W'(step_ring_r[0]);
    step_leak       = '0;
    step_leak_round = 1'b0;
    if (i_step_leak_en) begin
      step_leak = step_in >>> i_step_leak_shift;
      step_leak_round = step_in[TAP_SUM_W-1] && ((step_in & ~(TAP_ONES << i_step_leak_shift)) != '0);
    end
    step_sum = step_in - step_leak - TAP_SUM_W'(step_leak_round) + learn;

    if (i_clear) begin
      step_new     = '0;
      step_sat_new = 1'b0;
    end else if (step_sum > TAP_MAX) begin
      step_new     = TAP_MAX[TAP_W-1:0];
      step_sat_new = 1'b1;
    end else if (step_sum < TAP_MIN) begin
      step_new     = TAP_MIN[TAP_W-1:0];
      step_sat_new = 1'b1;
    end else begin
      step_new     = step_sum[TAP_W-1:0];
      step_sat_new = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SLOTS; i++) begin
        ring_r[i]      <= '0;
        step_ring_r[i] <= '0;
      end
    end else if (i_rotate) begin
      for (int i = 0; i < SLOTS - 1; i++) begin
        ring_r[i]      <= ring_r[i+1];
        step_ring_r[i] <= step_ring_r[i+1];
      end
      ring_r[SLOTS-1]      <= coef_new;
      step_ring_r[SLOTS-1] <= step_new;
    end
  end

  // PRODUCT STAGE REGISTERS
  level_t level_r;
  logic   rotated_r;
  logic   sat_r;
  logic   step_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r    <= '0;
      rotated_r  <= 1'b0;
      sat_r      <= 1'b0;
      step_sat_r <= 1'b0;
    end else begin
      level_r    <= i_rotate ? i_filt_level : '0;
      rotated_r  <= i_rotate;
      sat_r      <= i_rotate && sat_new;
      step_sat_r <= i_rotate && step_sat_new;
    end
  end

  // SHIFT-ADD PRODUCT
  // Radix-4 recoding of the level gives three digits in -2..2, so the product is three
  // selected and shifted copies of the coefficient. The selected copies are registered before
  // they are added, because the recoding, the select and the add miss the clock in one stage.
  // The copies take the coefficient rounded half up to the product's LSB, which adds the
  // highest low bit as a carry.
  localparam int PART_W = COEF_W + 2;

  logic        [ LEVEL_W:0] level_ext;
  logic signed [PART_W-1:0] partial         [DIGITS];
  logic signed [PART_W-1:0] partial_r       [DIGITS];
  logic signed [PART_W-1:0] coef_ext;
  logic                     part_sat_r;
  logic                     part_step_sat_r;

  always_comb begin
    level_ext = {level_r, 1'b0};
    coef_ext  = PART_W'(ring_r[SLOTS-1] >>> LOW) + PART_W'(ring_r[SLOTS-1][LOW-1]);
    for (int d = 0; d < DIGITS; d++) begin
      case (level_ext[2*d+:3])
        3'b001, 3'b010: partial[d] = coef_ext;
        3'b011: partial[d] = coef_ext <<< 1;
        3'b100: partial[d] = -(coef_ext <<< 1);
        3'b101, 3'b110: partial[d] = -coef_ext;
        default: partial[d] = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_sat_r      <= 1'b0;
      part_step_sat_r <= 1'b0;
      for (int d = 0; d < DIGITS; d++) begin
        partial_r[d] <= '0;
      end
    end else begin
      part_sat_r      <= sat_r;
      part_step_sat_r <= step_sat_r;
      for (int d = 0; d < DIGITS; d++) begin
        partial_r[d] <= rotated_r ? partial[d] : '0;
      end
    end
  end

  logic signed [PROD_W-1:0] product;

  always_comb begin
    product = '0;
    for (int d = 0; d < DIGITS; d++) begin
      product = product + (PROD_W'(partial_r[d]) <<< (2 * d));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_product  <= '0;
      o_sat      <= 1'b0;
      o_sat_step <= 1'b0;
    end else begin
      o_product  <= product;
      o_sat      <= part_sat_r;
      o_sat_step <= part_step_sat_r;
    end
  end

  // SNAPSHOT SLOT SELECT
  // The port reads the upper bits, coefficients in the product's LSB and step taps in
  // 2^-4 of it.
  logic signed [     COEF_W-1:0] snap_pick;
  logic signed [SNAP_STEP_W-1:0] snap_step_pick;

  always_comb begin
    snap_pick      = '0;
    snap_step_pick = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (i_snap_pos == POS_W'(i)) begin
        snap_pick      = ring_r[i][ACC_W-1:LOW];
        snap_step_pick = step_ring_r[i][TAP_W-1:EC_SNAP_STEP_LOW];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snap_coef <= '0;
      o_snap_step <= '0;
    end else begin
      o_snap_coef <= snap_pick;
      o_snap_step <= snap_step_pick;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_snap_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap_pos < POS_W'(SLOTS));
  a_clear_no_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rotate && i_clear |-> !sat_new && !step_sat_new);
  a_comp_stable_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rotate && $past(
      i_rotate
  ) |-> i_comp == $past(
      i_comp
  ));
`endif

endmodule
