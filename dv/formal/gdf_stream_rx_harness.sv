// Proof harness of the receive stream's output register under hard and soft resets.
module gdf_stream_rx_harness
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    input logic   i_rx_invert,
    input logic   i_dec_valid,
    input level_t i_dec_level,
    input idx_t   i_dec_idx,
    input logic   i_dec_data_const,
    input const_e i_data_const,
    input logic   i_suspect,

    input logic i_rx_tready
);

  logic                unused_rx_bits_valid;
  logic [BITS_MAX-1:0] unused_rx_bits;
  idx_t                unused_rx_bits_idx;
  logic                rx_tvalid;
  logic [         7:0] rx_tdata;
  logic [         1:0] rx_tuser;
  logic                unused_rx_overflow_evt;

  gdf_stream_rx u_rx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dp_rst_n       (i_dp_rst_n),
      .i_rx_invert      (i_rx_invert),
      .i_dec_valid      (i_dec_valid),
      .i_dec_level      (i_dec_level),
      .i_dec_idx        (i_dec_idx),
      .i_dec_data_const (i_dec_data_const),
      .i_data_const     (i_data_const),
      .i_suspect        (i_suspect),
      .o_rx_bits_valid  (unused_rx_bits_valid),
      .o_rx_bits        (unused_rx_bits),
      .o_rx_bits_idx    (unused_rx_bits_idx),
      .o_rx_tvalid      (rx_tvalid),
      .i_rx_tready      (i_rx_tready),
      .o_rx_tdata       (rx_tdata),
      .o_rx_tuser       (rx_tuser),
      .o_rx_overflow_evt(unused_rx_overflow_evt)
  );

  // ENVIRONMENT
  // The solver starts from any state, so the first cycle is held in reset. The soft reset
  // is asserted whenever the hard one is, as at the top level, and decisions are never in
  // consecutive cycles.
  logic started_r = 1'b0;
  logic dec_valid_r;

  always_ff @(posedge i_clk) begin
    started_r   <= 1'b1;
    dec_valid_r <= i_dec_valid;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (i_rst_n || !i_dp_rst_n);
    assume (!(dec_valid_r && i_dec_valid));
  end

  // PORT HISTORY
  logic       live_r;  // out of hard reset in the previous cycle
  logic       soft_r;  // soft reset alone in the previous cycle
  logic       offer_r;  // beat offered and not taken in the previous cycle
  logic       valid_r;
  logic [7:0] data_r;
  logic [1:0] user_r;

  always_ff @(posedge i_clk) begin
    live_r  <= i_rst_n;
    soft_r  <= i_rst_n && !i_dp_rst_n;
    offer_r <= i_rst_n && rx_tvalid && !i_rx_tready;
    valid_r <= rx_tvalid;
    data_r  <= rx_tdata;
    user_r  <= rx_tuser;
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    // Nothing offered in a hard reset or in the cycle after it. This one is checked in the
    // first cycle too, whose state is arbitrary, so it covers a reset that finds a beat offered.
    assert ((i_rst_n && live_r) || !rx_tvalid);

    if (started_r) begin
      // An offered beat stays unchanged until it is taken or a hard reset drops it
      assert (!offer_r || !i_rst_n || (rx_tvalid && (rx_tdata == data_r) && (rx_tuser == user_r)));

      // Nothing new is offered while the data path is in soft reset
      assert (!soft_r || !rx_tvalid || (valid_r && (rx_tdata == data_r) && (rx_tuser == user_r)));

      // Bits above the symbol width are zero
      assert (!rx_tvalid || (rx_tdata[7:BITS_MAX] == '0));
    end
  end

endmodule
