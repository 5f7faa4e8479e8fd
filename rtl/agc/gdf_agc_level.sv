// Decision-free gain steering from the far-end level in data mode.
module gdf_agc_level
  import gdf_pkg::*;
#(
    parameter int POWER_W = 32
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  cfg_agc_t               i_cfg,
    input  phase_e                 i_phase,
    input  logic                   i_res_valid,
    input  gain_t                  i_g,
    input  logic                   i_burst_active,
    input  logic                   i_square_valid,
    input  logic     [POWER_W-1:0] i_square,
    input  logic                   i_power_valid,
    input  logic     [POWER_W-1:0] i_power,
    output logic                   o_steer,
    output logic                   o_steer_up
);

  // WIDTHS
  localparam int LEVEL_SHIFT_W = 4;
  localparam int POWER_LOG_W = $clog2(POWER_W) + 6;
  localparam int G_LOG_W = $clog2(G_W) + 6;
  localparam int Q_W = POWER_LOG_W + 2;
  localparam int ERROR_W = Q_W + 1;
  localparam int COUNT_W = 16;
  localparam int WATCH_TIMER_W = 2 ** LEVEL_SHIFT_W + 2;
  localparam int SETTLE_UNIT = 10;  // settle time in units of 1024 residuals
  localparam int COARSE_DROP = 5;  // coarse average 32 times faster than the fine one

  // RESIDUAL CAPTURE
  logic                      watch_r;
  logic                      blind_r;  // burst at the residual
  logic                      follow_r;  // fine average follows the coarse one
  gain_t                     g_r;
  logic  [LEVEL_SHIFT_W-1:0] fine_shift_r;
  logic  [LEVEL_SHIFT_W-1:0] coarse_shift_r;
  logic  [              5:0] fine_window_r;
  logic  [              5:0] coarse_window_r;
  logic  [              5:0] settle_r;
  logic  [WATCH_TIMER_W-1:0] coarse_timer_r;
  logic  [WATCH_TIMER_W-1:0] fine_timer_r;
  logic                      watch;
  logic  [LEVEL_SHIFT_W-1:0] coarse_shift;

  assign watch = i_cfg.level_enable && (i_phase == PHASE_4);
  assign coarse_shift = (i_cfg.level_shift < LEVEL_SHIFT_W'(COARSE_DROP)) ? '0 :
      i_cfg.level_shift - LEVEL_SHIFT_W'(COARSE_DROP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r         <= 1'b0;
      blind_r         <= 1'b0;
      follow_r        <= 1'b1;
      g_r             <= '0;
      fine_shift_r    <= '0;
      coarse_shift_r  <= '0;
      fine_window_r   <= '0;
      coarse_window_r <= '0;
      settle_r        <= '0;
    end else if (i_res_valid) begin
      watch_r         <= watch;
      blind_r         <= i_burst_active;
      follow_r        <= !watch || (coarse_timer_r != '0);
      g_r             <= i_g;
      fine_shift_r    <= i_cfg.level_shift;
      coarse_shift_r  <= coarse_shift;
      fine_window_r   <= i_cfg.level_window;
      coarse_window_r <= i_cfg.level_coarse;
      settle_r        <= i_cfg.level_settle;
    end
  end

  // LEVEL AVERAGES
  // Both start from the fast residual power at the entry to phase 4. The fine one follows the
  // coarse one while the coarse watch is active, so it does not lag a step already taken.
  logic        [POWER_W-1:0] coarse_r;
  logic        [POWER_W-1:0] fine_r;
  logic        [POWER_W-1:0] coarse_nxt;
  logic signed [  POWER_W:0] coarse_half;
  logic signed [  POWER_W:0] fine_half;
  logic signed [  POWER_W:0] coarse_diff_r;
  logic signed [  POWER_W:0] fine_diff_r;
  logic                      level_valid_r;

  // A square above four times the coarse average is taken as that, so an impulse moves the
  // averages far less than its energy would.
  logic        [POWER_W+1:0] square_limit;
  logic        [POWER_W-1:0] square;

  assign square_limit = {coarse_r, 2'b00};
  assign square = ((POWER_W + 2)'(i_square) > square_limit) ? POWER_W'(square_limit) : i_square;

  logic signed [POWER_W:0] coarse_step;
  logic signed [POWER_W:0] fine_step;

  assign coarse_step = $signed({1'b0, square}) - $signed({1'b0, coarse_r}) + coarse_half;
  assign fine_step   = $signed({1'b0, square}) - $signed({1'b0, fine_r}) + fine_half;

  assign coarse_half = (coarse_shift_r == '0) ? '0 : (POWER_W + 1)'(1) <<< (coarse_shift_r - 1'b1);
  assign fine_half   = (fine_shift_r == '0) ? '0 : (POWER_W + 1)'(1) <<< (fine_shift_r - 1'b1);
  assign coarse_nxt  = watch_r ? POWER_W'($signed({1'b0, coarse_r}) + coarse_diff_r) : i_power;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_r      <= '0;
      fine_r        <= '0;
      coarse_diff_r <= '0;
      fine_diff_r   <= '0;
      level_valid_r <= 1'b0;
    end else begin
      level_valid_r <= i_power_valid;
      if (i_square_valid) begin
        coarse_diff_r <= coarse_step >>> coarse_shift_r;
        fine_diff_r   <= fine_step >>> fine_shift_r;
      end
      if (i_power_valid) begin
        coarse_r <= coarse_nxt;
        fine_r   <= follow_r ? coarse_nxt : POWER_W'($signed({1'b0, fine_r}) + fine_diff_r);
      end
    end
  end

  // GAIN AT THE SLICER
  // Q is the log of g^2 times the far-end power, which a matched g holds constant.
  logic [POWER_LOG_W-1:0] coarse_log;
  logic [POWER_LOG_W-1:0] fine_log;
  logic [    G_LOG_W-1:0] g_log;
  logic [        Q_W-1:0] q_coarse_r;
  logic [        Q_W-1:0] q_fine_r;
  logic                   q_valid_r;

  gdf_agc_log2 #(
      .IN_W      (POWER_W),
      .FRACTION_W(6)
  ) u_coarse_log (
      .i_value(coarse_r),
      .o_log  (coarse_log)
  );

  gdf_agc_log2 #(
      .IN_W      (POWER_W),
      .FRACTION_W(6)
  ) u_fine_log (
      .i_value(fine_r),
      .o_log  (fine_log)
  );

  gdf_agc_log2 #(
      .IN_W      (G_W),
      .FRACTION_W(6)
  ) u_g_log (
      .i_value(g_r),
      .o_log  (g_log)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_coarse_r <= '0;
      q_fine_r   <= '0;
      q_valid_r  <= 1'b0;
    end else begin
      q_valid_r <= level_valid_r;
      if (level_valid_r) begin
        q_coarse_r <= (Q_W'(g_log) << 1) + Q_W'(coarse_log);
        q_fine_r   <= (Q_W'(g_log) << 1) + Q_W'(fine_log);
      end
    end
  end

  // DISTANCE FROM THE REFERENCE
  logic        [    Q_W-1:0] reference_r;
  logic signed [ERROR_W-1:0] coarse_error_r;
  logic signed [ERROR_W-1:0] fine_error_r;
  logic        [ERROR_W-1:0] coarse_distance;
  logic        [ERROR_W-1:0] fine_distance;
  logic                      error_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_error_r <= '0;
      fine_error_r   <= '0;
      error_valid_r  <= 1'b0;
    end else begin
      error_valid_r <= q_valid_r;
      if (q_valid_r) begin
        coarse_error_r <= $signed({1'b0, q_coarse_r}) - $signed({1'b0, reference_r});
        fine_error_r   <= $signed({1'b0, q_fine_r}) - $signed({1'b0, reference_r});
      end
    end
  end

  assign coarse_distance = coarse_error_r[ERROR_W-1] ? ERROR_W'(-coarse_error_r) :
      ERROR_W'(coarse_error_r);
  assign fine_distance = fine_error_r[ERROR_W-1] ? ERROR_W'(-fine_error_r) : ERROR_W'(fine_error_r);

  // WATCH TIMERS
  // A watch that sees its error beyond the window may steer for four of its time constants.
  logic [      COUNT_W-1:0] settle_count_r;
  logic                     armed_r;
  logic                     settled;
  logic [WATCH_TIMER_W-1:0] coarse_timer_nxt;
  logic [WATCH_TIMER_W-1:0] fine_timer_nxt;
  logic                     coarse_steer;
  logic                     fine_steer;
  logic                     coarse_trigger;
  logic                     fine_trigger;
  logic                     in_range;

  assign settled = (COUNT_W + 1)'(settle_count_r) + 1'b1 >= ((COUNT_W + 1)'(settle_r) << SETTLE_UNIT);

  // Either watch starts a coarse period, which hands over to a fine one at its end. Beyond
  // four coarse windows the level has gone rather than stepped, so nothing is steered.
  always_comb begin
    coarse_trigger = coarse_distance > ERROR_W'(coarse_window_r);
    fine_trigger = (coarse_timer_r == '0) && (fine_timer_r == '0) &&
        (fine_distance > ERROR_W'(fine_window_r));
    coarse_timer_nxt = coarse_timer_r;
    fine_timer_nxt = fine_timer_r;
    if (coarse_trigger || fine_trigger) begin
      coarse_timer_nxt = WATCH_TIMER_W'(4) << coarse_shift_r;
      fine_timer_nxt   = '0;
    end else if (coarse_timer_r != '0) begin
      coarse_timer_nxt = coarse_timer_r - 1'b1;
      if (coarse_timer_r == WATCH_TIMER_W'(1)) begin
        fine_timer_nxt = WATCH_TIMER_W'(4) << fine_shift_r;
      end
    end else if (fine_timer_r != '0) begin
      fine_timer_nxt = fine_timer_r - 1'b1;
    end
  end

  // Only a burst is steered from the level. Outside one the decisions follow the gain better than
  // the lagging averages, and a trigger on the faster coarse average's noise must steer nothing.
  assign in_range     = blind_r && (coarse_distance <= (ERROR_W'(coarse_window_r) << 2));
  assign coarse_steer = in_range && (coarse_distance > ERROR_W'(coarse_window_r >> 4));
  assign fine_steer   = in_range && (fine_distance > ERROR_W'(fine_window_r >> 4));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_count_r <= '0;
      armed_r        <= 1'b0;
      reference_r    <= '0;
      coarse_timer_r <= '0;
      fine_timer_r   <= '0;
      o_steer        <= 1'b0;
      o_steer_up     <= 1'b0;
    end else if (error_valid_r) begin
      if (!watch_r) begin
        settle_count_r <= '0;
        armed_r        <= 1'b0;
        coarse_timer_r <= '0;
        fine_timer_r   <= '0;
        o_steer        <= 1'b0;
        o_steer_up     <= 1'b0;
      end else if (!armed_r) begin
        if (settled) begin
          armed_r        <= 1'b1;
          reference_r    <= q_fine_r;
          settle_count_r <= '0;
        end else begin
          settle_count_r <= settle_count_r + 1'b1;
        end
      end else begin
        coarse_timer_r <= coarse_timer_nxt;
        fine_timer_r   <= fine_timer_nxt;
        if (coarse_timer_nxt != '0) begin
          o_steer    <= coarse_steer;
          o_steer_up <= coarse_steer && coarse_error_r < 0;
        end else if (fine_timer_nxt != '0) begin
          o_steer    <= fine_steer;
          o_steer_up <= fine_steer && fine_error_r < 0;
        end else begin
          o_steer    <= 1'b0;
          o_steer_up <= 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  steer_only_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_steer |-> armed_r)
  else $error("gain steering before the reference was taken");

  steer_only_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_valid_r |=> !o_steer || $past(
      blind_r
  ))
  else $error("gain steering outside a burst");

  up_only_steering :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_steer_up |-> o_steer)
  else $error("steering direction without a request");

  steer_changes_after_residual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_steer
  ) && $past(
      i_rst_n
  ) |-> $past(
      error_valid_r
  ))
  else $error("steering request changed outside its update");
`endif

endmodule
