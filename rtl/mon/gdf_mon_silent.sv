// Fast drop of the residual power against its own level while the receive direction is open.
module gdf_mon_silent #(
    parameter int LOS_TIME = 8192
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_res_valid,
    input  logic signed [15:0] i_sample,
    input  logic               i_dec_valid,
    input  logic               i_dec_data_const,
    input  logic               i_burst_active,
    input  logic               i_los_below,
    output logic               o_silent,
    output logic               o_silent_los
);

  localparam int FAST_SHIFT = 4;
  localparam int REF_SHIFT = 10;
  localparam int RATIO_SHIFT = 4;
  localparam int COUNT_W = $clog2(LOS_TIME) + 1;

  // ARMED
  logic armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
    end else if (i_dec_valid) begin
      armed_r <= i_dec_data_const;
    end
  end

  // AVERAGES
  logic [31:0] fast_avg;
  logic [31:0] reference_avg;
  logic fast_written;
  logic reference_written;

  gdf_mon_avg u_fast_power (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_res_valid),
      .i_sample (i_sample),
      .i_limit  (1'b0),
      .i_hold   (1'b0),
      .i_shift  (5'(FAST_SHIFT)),
      .o_avg    (fast_avg),
      .o_written(fast_written)
  );

  // While armed the reference takes samples limited to four times itself and holds through a
  // burst or LOS below, so a disturbance does not lift it above the signal that follows.
  gdf_mon_avg #(
      .LIMIT(1'b1)
  ) u_reference_power (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_res_valid),
      .i_sample (i_sample),
      .i_limit  (armed_r),
      .i_hold   (armed_r && (i_burst_active || i_los_below)),
      .i_shift  (5'(REF_SHIFT)),
      .o_avg    (reference_avg),
      .o_written(reference_written)
  );

  // DROP
  logic silent_r;
  logic drop;

  assign drop = fast_avg < (reference_avg >> RATIO_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      silent_r <= 1'b0;
    end else begin
      silent_r <= armed_r && (silent_r || (fast_written && drop));
    end
  end

  // LOSS OF SIGNAL AFTER A HELD DROP
  // A silence that no retrain follows is taken as loss of signal after LOS_TIME residuals, so a
  // false drop costs one retrain instead of a receive port that stays marked.
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic silent_los_r;

  assign count_nxt = (count_r == COUNT_W'(LOS_TIME)) ? count_r : count_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      silent_los_r <= 1'b0;
    end else if (!silent_r) begin
      count_r      <= '0;
      silent_los_r <= 1'b0;
    end else if (fast_written) begin
      count_r      <= count_nxt;
      silent_los_r <= count_nxt == COUNT_W'(LOS_TIME);
    end
  end

  assign o_silent     = silent_r;
  assign o_silent_los = silent_los_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) silent_r |-> $past(armed_r))
  else $error("silence flag outside the receive direction");

  a_written_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fast_written == reference_written)
  else $error("fast and reference averages out of step");

  a_los_after_silence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) silent_los_r |-> $past(silent_r))
  else $error("silence loss of signal without the silence flag");
`endif

endmodule
