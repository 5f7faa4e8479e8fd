// Decision-error burst cover points of the monitor.
module gdf_cover_mon (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_burst_active,
    input logic i_burst_limit
);

  covergroup cg_burst @(posedge i_clk);
    burst: coverpoint i_burst_active iff (i_rst_n) {
      bins start = (1'b0 => 1'b1); bins finish = (1'b1 => 1'b0);
    }
    limit: coverpoint i_burst_limit iff (i_rst_n) {bins reached = {1'b1};}
  endgroup

  cg_burst burst = new();

endmodule
