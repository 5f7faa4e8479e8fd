// Transmit and receive FIFO cover points of the stream ports.
module gdf_cover_stream (
    input logic i_clk,
    input logic i_dp_rst_n,
    input logic i_data_mode,
    input logic i_tx_empty,
    input logic i_tx_full,
    input logic i_tx_underrun,
    input logic i_rx_empty,
    input logic i_rx_full,
    input logic i_rx_overflow
);

  logic [1:0] tx_level;  // full, empty
  logic [1:0] rx_level;

  assign tx_level = {i_tx_full, i_tx_empty};
  assign rx_level = {i_rx_full, i_rx_empty};

  // TRANSMIT FIFO
  covergroup cg_tx_fifo @(posedge i_clk);
    level: coverpoint tx_level iff (i_dp_rst_n && i_data_mode) {
      bins empty = {2'b01}; bins partial = {2'b00}; bins full = {2'b10};
    }
    underrun: coverpoint i_tx_underrun iff (i_dp_rst_n) {bins seen = {1'b1};}
  endgroup

  // RECEIVE FIFO
  covergroup cg_rx_fifo @(posedge i_clk);
    level: coverpoint rx_level iff (i_dp_rst_n && i_data_mode) {
      bins empty = {2'b01}; bins partial = {2'b00}; bins full = {2'b10};
    }
    overflow: coverpoint i_rx_overflow iff (i_dp_rst_n) {bins seen = {1'b1};}
  endgroup

  cg_tx_fifo tx_fifo = new();
  cg_rx_fifo rx_fifo = new();

endmodule
