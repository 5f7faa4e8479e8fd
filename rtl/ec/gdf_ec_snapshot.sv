// Echo canceller snapshot read port over the coefficient and step tap rings.
module gdf_ec_snapshot
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_snap_rd,
    input logic [SNAP_ADDR_W-1:0] i_snap_addr,

    // Ring state
    input logic signed [                   3:0] i_realign_pos,
    input logic                                 i_rotate,
    input logic        [$clog2(EC_SLOTS+1)-1:0] i_slot,

    output logic        [          $clog2(EC_SLOTS)-1:0] o_pos,
    input  logic signed [                 EC_COEF_W-1:0] i_coef     [EC_LANES],
    input  logic signed [EC_STEP_W-EC_SNAP_STEP_LOW-1:0] i_step     [EC_LANES],
    output logic        [                    SNAP_W-1:0] o_snap_data
);

  localparam int LANES = EC_LANES;
  localparam int SLOTS = EC_SLOTS;
  localparam int TAPS = EC_TAPS;
  localparam int SLOT_W = $clog2(SLOTS + 1);
  localparam int LANE_W = $clog2(LANES);
  localparam int TAP_W = $clog2(TAPS);
  localparam int POS_W = $clog2(SLOTS);
  localparam int RECIP = 171;  // floor(x * 171 / 2048) = floor(x / 12) for x < 288
  localparam int RECIP_SHIFT = 11;

  // SNAPSHOT ADDRESS
  // Stage A maps the logical tap to its lane and slot, stage B picks the ring position in
  // every lane, and stage C picks the lane.
  logic                     snap_a_valid_r;
  logic                     snap_a_hit_r;
  logic                     snap_a_step_r;
  logic        [SLOT_W-1:0] snap_a_slot_r;
  logic        [LANE_W-1:0] snap_a_lane_r;
  logic                     snap_b_valid_r;
  logic                     snap_b_hit_r;
  logic                     snap_b_step_r;
  logic        [LANE_W-1:0] snap_b_lane_r;
  logic signed [ TAP_W+1:0] snap_tap_calc;
  logic        [ TAP_W-1:0] snap_tap;
  logic        [ TAP_W+7:0] snap_prod;
  logic        [SLOT_W-1:0] snap_slot;
  logic        [LANE_W-1:0] snap_lane;
  logic        [ POS_W-1:0] snap_pos;
  logic signed [SLOT_W+1:0] snap_pos_calc;
  logic        [SLOT_W-1:0] rotations;
  logic                     snap_step;
  logic                     snap_hit;
  logic        [ TAP_W-1:0] snap_addr_tap;

  // Addresses 0 to 239 read the coefficients and 240 to 479 the step taps.
  always_comb begin
    snap_step     = i_snap_addr >= SNAP_ADDR_W'(TAPS) && i_snap_addr < SNAP_ADDR_W'(2 * TAPS);
    snap_hit      = i_snap_addr < SNAP_ADDR_W'(2 * TAPS);
    snap_addr_tap = snap_step ? TAP_W'(i_snap_addr - SNAP_ADDR_W'(TAPS)) : TAP_W'(i_snap_addr);
    snap_tap_calc = (TAP_W + 2)'(snap_addr_tap) - (TAP_W + 2)'(i_realign_pos);
    if (snap_tap_calc < 0) begin
      snap_tap_calc = snap_tap_calc + (TAP_W + 2)'(TAPS);
    end else if (snap_tap_calc >= (TAP_W + 2)'(TAPS)) begin
      snap_tap_calc = snap_tap_calc - (TAP_W + 2)'(TAPS);
    end
    snap_tap  = TAP_W'(snap_tap_calc);
    snap_prod = (TAP_W + 8)'(snap_tap) * (TAP_W + 8)'(RECIP);
    snap_slot = SLOT_W'(snap_prod >> RECIP_SHIFT);
    snap_lane = LANE_W'(snap_tap - TAP_W'(snap_slot) * TAP_W'(LANES));
    if (!snap_hit) begin
      snap_slot = '0;
      snap_lane = '0;
    end

    rotations = i_rotate ? i_slot : '0;
    snap_pos_calc = (SLOT_W + 2)'(snap_a_slot_r) - (SLOT_W + 2)'(rotations);
    if (snap_pos_calc < 0) begin
      snap_pos_calc = snap_pos_calc + (SLOT_W + 2)'(SLOTS);
    end
    snap_pos = POS_W'(snap_pos_calc);
  end

  assign o_pos = snap_pos;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_a_valid_r <= 1'b0;
      snap_a_hit_r   <= 1'b0;
      snap_a_step_r  <= 1'b0;
      snap_a_slot_r  <= '0;
      snap_a_lane_r  <= '0;
      snap_b_valid_r <= 1'b0;
      snap_b_hit_r   <= 1'b0;
      snap_b_step_r  <= 1'b0;
      snap_b_lane_r  <= '0;
    end else begin
      snap_a_valid_r <= i_snap_rd;
      snap_a_hit_r   <= snap_hit;
      snap_a_step_r  <= snap_step;
      snap_a_slot_r  <= snap_slot;
      snap_a_lane_r  <= snap_lane;
      snap_b_valid_r <= snap_a_valid_r;
      snap_b_hit_r   <= snap_a_hit_r;
      snap_b_step_r  <= snap_a_step_r;
      snap_b_lane_r  <= snap_a_lane_r;
    end
  end

  // LANE PICK
  logic signed [SNAP_W-1:0] snap_pick;

  always_comb begin
    snap_pick = '0;
    for (int l = 0; l < LANES; l++) begin
      if (snap_b_hit_r && snap_b_lane_r == LANE_W'(l)) begin
        snap_pick = snap_b_step_r ? SNAP_W'(i_step[l]) : SNAP_W'(i_coef[l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snap_data <= '0;
    end else if (snap_b_valid_r) begin
      o_snap_data <= SNAP_W'(snap_pick);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_snap_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   snap_a_valid_r |-> snap_a_slot_r < SLOT_W'(SLOTS));
`endif

endmodule
