// Step-tap cover points of the echo canceller, from the mode fields and its own ports.
module gdf_cover_ec
  import gdf_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input cfg_t                    i_cfg,
    input mode_t                   i_mode,
    input logic                    i_rx_valid,
    input logic                    i_step_done,
    input logic                    i_step_dir,
    input logic                    i_realign,
    input logic                    i_realign_dir,
    input logic                    i_snap_rd,
    input logic  [SNAP_ADDR_W-1:0] i_snap_addr,
    input logic                    i_sat_step
);

  localparam int WINDOW_W = $bits(i_cfg.ec.step_learn_window);

  // LEARNING WINDOW
  // Receive symbols since the last step, held at the window length once it has run out.
  logic [WINDOW_W-1:0] since_step_r;
  logic                stepped_r;
  logic                in_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_step_r <= '0;
      stepped_r    <= 1'b0;
    end else if (i_step_done) begin
      since_step_r <= '0;
      stepped_r    <= 1'b1;
    end else if (i_rx_valid && in_window) begin
      since_step_r <= since_step_r + 1'b1;
    end
  end

  assign in_window = stepped_r && (since_step_r < i_cfg.ec.step_learn_window);

  // STEP TAPS
  covergroup cg_step_taps @(posedge i_clk);
    compensate: coverpoint i_mode.phase iff (i_rst_n && i_mode.ec_step_en && i_step_done) {
      bins phase_3a = {PHASE_3A}; bins phase_3b = {PHASE_3B}; bins phase_4 = {PHASE_4};
    }
    learn: coverpoint i_mode.phase iff (i_rst_n && i_mode.ec_step_en && i_rx_valid && in_window) {
      bins phase_3a = {PHASE_3A}; bins phase_3b = {PHASE_3B}; bins phase_4 = {PHASE_4};
    }
    direction: coverpoint i_step_dir iff (i_rst_n && i_mode.ec_step_en && i_step_done) {
      bins earlier = {1'b0}; bins later = {1'b1};
    }
    next_step: coverpoint in_window iff (i_rst_n && i_mode.ec_step_en && i_step_done) {
      bins inside_window = {1'b1}; bins after_window = {1'b0};
    }
    realign: coverpoint i_realign_dir iff (i_rst_n && i_mode.ec_step_en && i_realign) {
      bins down = {1'b0}; bins up = {1'b1};
    }
    snapshot: coverpoint i_snap_addr iff (i_rst_n && i_snap_rd) {
      bins coefficients = {[0 : EC_TAPS - 1]}; bins step_taps = {[EC_TAPS : 2 * EC_TAPS - 1]};
    }
    saturation: coverpoint i_sat_step iff (i_rst_n) {bins seen = {1'b1};}
  endgroup

  cg_step_taps step_taps = new();

endmodule
