// Proof harness of the transmit stream: no transfer in reset, and every accepted beat accounted for.
module gdf_stream_tx_harness
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    input mode_t i_mode,
    input logic  i_data_mode,
    input logic  i_const_apply,

    input logic       i_tx_tvalid,
    input logic [7:0] i_tx_tdata,
    input logic       i_rx_tready,

    input logic i_txd_pop,
    input logic i_tx_open,

    input logic   i_dec_valid,
    input level_t i_dec_level,
    input idx_t   i_dec_idx,
    input logic   i_dec_data_const,
    input const_e i_data_const,
    input logic   i_suspect
);

  localparam int COUNT_W = 6;  // beat counts modulo 64, past the FIFO depth

  logic                tx_tready;
  logic                txd_valid;
  logic [BITS_MAX-1:0] unused_txd_data;
  logic                tx_drained;
  logic                tx_underrun_evt;
  logic                tx_flush_drop_evt;
  logic                unused_rx_tvalid;
  logic [         7:0] unused_rx_tdata;
  logic [         1:0] unused_rx_tuser;
  logic                unused_rx_bits_valid;
  logic [BITS_MAX-1:0] unused_rx_bits;
  idx_t                unused_rx_bits_idx;
  logic                unused_rx_overflow_evt;

  gdf_stream u_stream (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dp_rst_n         (i_dp_rst_n),
      .i_mode             (i_mode),
      .i_data_mode        (i_data_mode),
      .i_const_apply      (i_const_apply),
      .i_tx_tvalid        (i_tx_tvalid),
      .o_tx_tready        (tx_tready),
      .i_tx_tdata         (i_tx_tdata),
      .o_rx_tvalid        (unused_rx_tvalid),
      .i_rx_tready        (i_rx_tready),
      .o_rx_tdata         (unused_rx_tdata),
      .o_rx_tuser         (unused_rx_tuser),
      .o_txd_valid        (txd_valid),
      .o_txd_data         (unused_txd_data),
      .i_txd_pop          (i_txd_pop),
      .i_tx_open          (i_tx_open),
      .o_tx_drained       (tx_drained),
      .i_dec_valid        (i_dec_valid),
      .i_dec_level        (i_dec_level),
      .i_dec_idx          (i_dec_idx),
      .i_dec_data_const   (i_dec_data_const),
      .i_data_const       (i_data_const),
      .i_suspect          (i_suspect),
      .o_rx_bits_valid    (unused_rx_bits_valid),
      .o_rx_bits          (unused_rx_bits),
      .o_rx_bits_idx      (unused_rx_bits_idx),
      .o_tx_underrun_evt  (tx_underrun_evt),
      .o_rx_overflow_evt  (unused_rx_overflow_evt),
      .o_tx_flush_drop_evt(tx_flush_drop_evt)
  );

  // ENVIRONMENT
  // The solver starts from any state, so the first cycle is held in reset. The soft reset
  // is asserted whenever the hard one is, decisions are never in consecutive cycles, and
  // gdf_tx pops only while its direction is open.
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
    assume (!i_txd_pop || i_tx_open);
  end

  // BEAT ACCOUNTING
  logic [COUNT_W-1:0] accepted_r;
  logic [COUNT_W-1:0] sent_r;
  logic [COUNT_W-1:0] dropped_r;
  logic [COUNT_W-1:0] queued;
  logic               sent;

  assign sent   = i_txd_pop && txd_valid;
  assign queued = accepted_r - sent_r - dropped_r;

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      accepted_r <= '0;
      sent_r     <= '0;
      dropped_r  <= '0;
    end else begin
      accepted_r <= accepted_r + COUNT_W'(i_tx_tvalid && tx_tready);
      sent_r     <= sent_r + COUNT_W'(sent);
      dropped_r  <= dropped_r + COUNT_W'(tx_flush_drop_evt);
    end
  end

  // OLD CONSTELLATION
  // After an apply outside data mode, and after a drain that a retrain cut short, the beats
  // still queued must go to a flush.
  logic must_flush_r;

  always_ff @(posedge i_clk) begin
    must_flush_r <= i_dp_rst_n && ((u_stream.drain_r && !i_data_mode) ||
        (i_const_apply && !i_data_mode && !u_stream.drain_r && !u_stream.flush_r));
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    // No transfer while the data path is in reset, checked from the arbitrary first cycle on
    assert (i_dp_rst_n || (!tx_tready && !txd_valid && !tx_underrun_evt && !tx_flush_drop_evt));

    if (started_r) begin
      // Beats accepted only while the direction is open, and never while a drain is reported
      assert (!tx_tready || i_tx_open);
      assert (!tx_tready || !tx_drained);

      // Beats of the old constellation are flushed, never sent
      assert (!must_flush_r || !i_dp_rst_n || u_stream.flush_r || (u_stream.tx_count == '0));

      // Every accepted beat is sent, dropped by a flush or still queued
      assert (!i_dp_rst_n || (COUNT_W'(u_stream.tx_count) == queued));
      assert (!i_dp_rst_n || !(sent && tx_flush_drop_evt));

      // A flush of the old constellation's beats sends and accepts nothing
      assert (!u_stream.flush_r || (!txd_valid && !tx_tready));

      // Underrun only for a line pop of an open direction that finds nothing to send
      assert (!tx_underrun_evt || (i_txd_pop && !txd_valid && i_tx_open));
      assert (!(i_dp_rst_n && i_txd_pop && !txd_valid) || tx_underrun_evt);
    end
  end

endmodule
