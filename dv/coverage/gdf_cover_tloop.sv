// Phase step, dither and realign cover points of the timing loop.
module gdf_cover_tloop
  import gdf_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input mode_t i_mode,
    input logic  i_phase_req,
    input logic  i_phase_dir,
    input logic  i_phase_ack,
    input logic  i_realign,
    input logic  i_realign_dir,
    input logic  i_dither_done
);

  logic step_taken;

  assign step_taken = i_rst_n && i_phase_req && i_phase_ack;

  // STEPS
  // Direction 1 moves the sampling instant later.
  covergroup cg_steps @(posedge i_clk);
    role: coverpoint i_mode.master iff (step_taken) {bins slave = {1'b0}; bins master = {1'b1};}
    direction: coverpoint i_phase_dir iff (step_taken) {bins earlier = {1'b0}; bins later = {1'b1};}
    role_by_direction: cross role, direction;
    dither: coverpoint i_phase_dir iff (step_taken && i_mode.tloop_dither) {
      bins earlier = {1'b0}; bins later = {1'b1};
    }
    dither_done: coverpoint i_dither_done iff (i_rst_n && i_mode.tloop_dither) {bins seen = {1'b1};}
  endgroup

  // REALIGNS
  covergroup cg_realign @(posedge i_clk);
    direction: coverpoint i_realign_dir iff (i_rst_n && i_realign) {
      bins down = {1'b0}; bins up = {1'b1};
    }
  endgroup

  cg_steps   steps = new();
  cg_realign realign = new();

endmodule
