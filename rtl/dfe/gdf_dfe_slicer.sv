// Nearest-level slicer on the level grid with the slicer error.
module gdf_dfe_slicer
  import gdf_pkg::*;
(
    input  z_t               i_z,
    input  const_e           i_const,
    input  logic   [Z_W-1:0] i_err_large,
    output level_t           o_level,
    output z_t               o_err,
    output logic             o_sat_err,
    output logic             o_err_large,
    output logic             o_outside
);

  localparam int SHIFT_IDX_W = 4;
  localparam int PAM32_SHIFT = 10;  // z LSB between the decision boundaries of PAM-32, log2
  localparam int ERR_FULL_W = Z_W + 2;

  // DECISION REGION
  // h is log2 of the level spacing in z LSB, so q = z >> h numbers the region.
  logic        [SHIFT_IDX_W-1:0] shift;
  logic signed [        Z_W-1:0] region;
  logic signed [        Z_W-1:0] half;
  logic signed [        Z_W-1:0] region_clamped;

  always_comb begin
    case (i_const)
      CONST_PAM4:  shift = 4'd13;
      CONST_PAM8:  shift = 4'd12;
      CONST_PAM16: shift = 4'd11;
      CONST_PAM32: shift = 4'd10;
      default:     shift = 4'd14;
    endcase
    region = i_z >>> shift;
    half = Z_W'(1) <<< (4'd14 - shift);
    region_clamped = region;
    o_outside = (region >= half) || (region < -half);
    if (region >= half) begin
      region_clamped = half - Z_W'(1);
    end else if (region < -half) begin
      region_clamped = -half;
    end
  end

  // LEVEL
  logic signed [Z_W-1:0] level_wide;

  always_comb begin
    level_wide = ((region_clamped <<< 1) + Z_W'(1)) <<< (shift - SHIFT_IDX_W'(PAM32_SHIFT));
    o_level    = level_wide[LEVEL_W-1:0];
  end

  // ERROR
  logic signed [ERR_FULL_W-1:0] err_full;
  logic signed [ERR_FULL_W-1:0] err_limit;

  always_comb begin
    err_full  = (ERR_FULL_W'(o_level) <<< Z_FRAC) - ERR_FULL_W'(i_z);
    o_sat_err = 1'b0;
    o_err     = err_full[Z_W-1:0];
    if (err_full > ERR_FULL_W'(32767)) begin
      o_err     = 16'sh7fff;
      o_sat_err = 1'b1;
    end else if (err_full < -ERR_FULL_W'(32768)) begin
      o_err     = -16'sh8000;
      o_sat_err = 1'b1;
    end
    // The threshold is given at the 2-PAM spacing and halves with each finer constellation.
    err_limit   = ERR_FULL_W'({1'b0, i_err_large} >> (4'd14 - shift));
    o_err_large = (ERR_FULL_W'(o_err) > err_limit) || (ERR_FULL_W'(o_err) < -err_limit);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every decision is a nonzero level of the grid
  always_comb begin
    if (!$isunknown(i_z) && !$isunknown(i_const)) begin
      assert (level_wide != '0 && level_wide <= Z_W'(31) && level_wide >= -Z_W'(31));
    end
  end
`endif

endmodule
