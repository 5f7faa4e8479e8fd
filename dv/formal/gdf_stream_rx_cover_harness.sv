// Reachability harness of the receive stream: one data decision every other cycle.
module gdf_stream_rx_cover_harness
  import gdf_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input level_t i_dec_level,
    input logic   i_suspect,
    input logic   i_rx_tready
);

  logic                unused_rx_bits_valid;
  logic [BITS_MAX-1:0] unused_rx_bits;
  idx_t                unused_rx_bits_idx;
  logic                rx_tvalid;
  logic [         7:0] unused_rx_tdata;
  logic [         1:0] rx_tuser;
  logic                unused_rx_overflow_evt;
  logic                dec_valid_r;
  idx_t                dec_idx_r;

  gdf_stream_rx u_rx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dp_rst_n       (i_rst_n),
      .i_rx_invert      (1'b0),
      .i_dec_valid      (dec_valid_r),
      .i_dec_level      (i_dec_level),
      .i_dec_idx        (dec_idx_r),
      .i_dec_data_const (1'b1),
      .i_data_const     (CONST_PAM4),
      .i_suspect        (i_suspect),
      .o_rx_bits_valid  (unused_rx_bits_valid),
      .o_rx_bits        (unused_rx_bits),
      .o_rx_bits_idx    (unused_rx_bits_idx),
      .o_rx_tvalid      (rx_tvalid),
      .i_rx_tready      (i_rx_tready),
      .o_rx_tdata       (unused_rx_tdata),
      .o_rx_tuser       (rx_tuser),
      .o_rx_overflow_evt(unused_rx_overflow_evt)
  );

  // ENVIRONMENT
  // Reset in the first cycle only, then the densest decision stream the unit takes.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      dec_idx_r   <= '0;
    end else begin
      dec_valid_r <= !dec_valid_r;
      dec_idx_r   <= dec_idx_r + idx_t'(dec_valid_r);
    end
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // REACHABILITY
  // The first beat of a receive opening carries the first mark (tuser bit 1).
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (rx_tvalid && rx_tuser[1]);
    end
  end

endmodule
