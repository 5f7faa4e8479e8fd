// AXI4-Stream data ports of the link, with the transmit FIFO and the receive bit path.
module gdf_stream
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    input mode_t i_mode,
    input logic  i_data_mode,
    input logic  i_const_apply,

    input  logic       i_tx_tvalid,
    output logic       o_tx_tready,
    input  logic [7:0] i_tx_tdata,

    output logic       o_rx_tvalid,
    input  logic       i_rx_tready,
    output logic [7:0] o_rx_tdata,
    output logic [1:0] o_rx_tuser,

    output logic                o_txd_valid,
    output logic [BITS_MAX-1:0] o_txd_data,
    input  logic                i_txd_pop,
    input  logic                i_tx_open,
    output logic                o_tx_drained,

    input logic   i_dec_valid,
    input level_t i_dec_level,
    input idx_t   i_dec_idx,
    input logic   i_dec_data_const,
    input const_e i_data_const,
    input logic   i_suspect,

    output logic                o_rx_bits_valid,
    output logic [BITS_MAX-1:0] o_rx_bits,
    output idx_t                o_rx_bits_idx,

    output logic o_tx_underrun_evt,
    output logic o_rx_overflow_evt,
    output logic o_tx_flush_drop_evt
);

  localparam int TX_FIFO_DEPTH = 16;
  localparam int TX_COUNT_W = $clog2(TX_FIFO_DEPTH) + 1;

  // TRANSMIT FIFO
  logic tx_push;
  logic tx_pop;
  logic tx_line_pop;
  logic tx_flush_pop;
  logic tx_empty;
  logic tx_full;
  logic tx_left;
  logic [TX_COUNT_W-1:0] tx_count;
  logic drain_r;
  logic flush_r;

  assign o_tx_tready  = i_dp_rst_n && i_tx_open && !tx_full && !drain_r && !flush_r;
  assign tx_push      = i_tx_tvalid && o_tx_tready;
  assign o_txd_valid  = i_dp_rst_n && !tx_empty && !flush_r;
  assign tx_line_pop  = i_txd_pop && o_txd_valid;
  assign tx_flush_pop = i_dp_rst_n && flush_r && !tx_empty && !i_txd_pop;
  assign tx_pop       = tx_line_pop || tx_flush_pop;

  // A beat is still queued after this cycle's push and pop.
  assign tx_left      = (tx_count + TX_COUNT_W'(tx_push)) != TX_COUNT_W'(tx_pop);

  gdf_stream_fifo #(
      .DEPTH(TX_FIFO_DEPTH),
      .WIDTH(BITS_MAX)
  ) u_tx_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_dp_rst_n),
      .i_push     (tx_push),
      .i_push_data(i_tx_tdata[BITS_MAX-1:0]),
      .i_pop      (tx_pop),
      .o_head     (o_txd_data),
      .o_empty    (tx_empty),
      .o_full     (tx_full),
      .o_count    (tx_count)
  );

  // CONSTELLATION APPLY
  // Queued beats belong to the old constellation: drain them in data mode, drop them outside it.
  // A drain that a retrain cuts short hands what is left to a flush.
  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      drain_r <= 1'b0;
      flush_r <= 1'b0;
    end else if (drain_r) begin
      drain_r <= i_data_mode;
      flush_r <= !i_data_mode && tx_left;
    end else if (flush_r) begin
      flush_r <= tx_left;
    end else if (i_const_apply) begin
      drain_r <= i_data_mode;
      flush_r <= !i_data_mode && tx_left;
    end
  end

  assign o_tx_drained        = drain_r && tx_empty;
  assign o_tx_flush_drop_evt = tx_flush_pop;
  assign o_tx_underrun_evt   = i_dp_rst_n && i_txd_pop && !o_txd_valid && i_tx_open;

  // RECEIVE PATH
  gdf_stream_rx u_rx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dp_rst_n       (i_dp_rst_n),
      .i_rx_invert      (i_mode.rx_invert),
      .i_dec_valid      (i_dec_valid),
      .i_dec_level      (i_dec_level),
      .i_dec_idx        (i_dec_idx),
      .i_dec_data_const (i_dec_data_const),
      .i_data_const     (i_data_const),
      .i_suspect        (i_suspect),
      .o_rx_bits_valid  (o_rx_bits_valid),
      .o_rx_bits        (o_rx_bits),
      .o_rx_bits_idx    (o_rx_bits_idx),
      .o_rx_tvalid      (o_rx_tvalid),
      .i_rx_tready      (i_rx_tready),
      .o_rx_tdata       (o_rx_tdata),
      .o_rx_tuser       (o_rx_tuser),
      .o_rx_overflow_evt(o_rx_overflow_evt)
  );

  // Only the crossed-pair flag of the mode vector is used here.
  logic unused_inputs;
  assign unused_inputs = ^{i_mode, i_tx_tdata[7:BITS_MAX]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tx_no_transfer_in_reset :
  assert property (@(posedge i_clk) !i_dp_rst_n |-> !o_tx_tready && !o_txd_valid)
  else $error("transmit port open while the datapath is in reset");

  a_tx_ready_open :
  assert property (@(posedge i_clk) o_tx_tready |-> i_tx_open)
  else $error("transmit ready while the direction is closed");

  a_tx_pop_open :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) tx_line_pop |-> i_tx_open)
  else $error("beat sent while the direction is closed");

  a_tx_pop_one_source :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) !(tx_line_pop && tx_flush_pop))
  else $error("line pop and flush pop in one cycle");

  a_tx_drain_closed :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) drain_r |-> !o_tx_tready)
  else $error("transmit ready during a drain");

  // Accepted beats are sent, flushed or still queued.
  logic [31:0] accepted_r;
  logic [31:0] sent_r;
  logic [31:0] flushed_r;

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      accepted_r <= '0;
      sent_r     <= '0;
      flushed_r  <= '0;
    end else begin
      accepted_r <= accepted_r + 32'(tx_push);
      sent_r     <= sent_r + 32'(tx_line_pop);
      flushed_r  <= flushed_r + 32'(tx_flush_pop);
    end
  end

  a_tx_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    accepted_r == sent_r + flushed_r + 32'(tx_count))
  else $error("transmit beat lost or repeated");

  f_tx_ready_room :
  assert property (@(posedge i_clk) !o_tx_tready || !tx_full);
`endif

endmodule
