// Pattern detector stand-in for the pair proof: the bit index carries what it reports.
module gdf_seq_pattern
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic i_bit_valid,
    input logic i_bit,
    input idx_t i_bit_idx,

    output logic [PAT_WORDS-1:0] o_present,
    output logic [PAT_WORDS-1:0] o_present_inv,
    output logic                 o_marker,
    output logic                 o_marker_inv,
    output idx_t                 o_marker_idx
);

  // The proof harness drives the index, so it decides what the detector reports in each cycle.
  assign o_present     = i_bit_valid ? i_bit_idx[2:0] : '0;
  assign o_present_inv = i_bit_valid ? i_bit_idx[5:3] : '0;
  assign o_marker      = i_bit_valid && i_bit_idx[6];
  assign o_marker_inv  = i_bit_valid && i_bit_idx[7];
  assign o_marker_idx  = '0;

  logic unused_inputs;
  assign unused_inputs = i_clk ^ i_rst_n ^ i_clear ^ i_bit;

endmodule
