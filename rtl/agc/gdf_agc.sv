// AGC: PGA code, equalizer input normalization, attenuation estimate and beta table index.
module gdf_agc
  import gdf_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cfg_t                     i_cfg,
    input  mode_t                    i_mode,
    input  logic                     i_rx_valid,
    input  logic                     i_sym_strobe,
    input  logic  [            15:0] i_adc_power,
    input  logic                     i_res_valid,
    input  line_t                    i_residual,
    input  gain_t                    i_g,
    input  logic                     i_burst_active,
    output logic  [       PGA_W-1:0] o_pga_code,
    output logic  [NORM_SHIFT_W-1:0] o_norm_shift,
    output logic  [  BETA_IDX_W-1:0] o_beta_index,
    output logic  [             7:0] o_atten,
    output logic                     o_g_steer,
    output logic                     o_g_steer_up
);

  // WIDTHS AND CONSTANTS
  localparam int LOG_W = 8;  // logarithm of a 16-bit word
  localparam int ERROR_W = LOG_W + 1;
  localparam int ATTEN_W = 14;  // 1/16 dB, signed
  localparam int ATTEN_FULL_SCALE = 672;  // 3 * L(16384), full-scale sine at code 0
  localparam int ATTEN_G_OFFSET = 1082;  // 96 log2(2^25 / 13549), lossless at unity transmit gain
  localparam int PGA_MAX = 2 ** PGA_W - 1;
  localparam int ATTEN_MAX = 255;
  localparam int BETA_MAX = BETA_NUM - 1;
  localparam int BETA_STEP = 8;  // 4 dB in 0.5 dB units
  localparam int INDEX_W = 10;

  // TICK CAPTURE
  logic                     tick_valid_r;
  logic                     tick_decide_r;
  logic                     tick_acquire_r;  // acquisition rule, also for an idle overload
  logic                     tick_from_g_r;
  logic                     tick_alone_r;
  logic                     tick_quiet_r;
  logic                     tick_idle_r;
  logic                     tick_steering_r;  // g may be steered, so the estimate holds
  logic  [       LOG_W-1:0] tick_power_log_r;
  logic  [       LOG_W-1:0] tick_target_log_r;
  logic  [             3:0] tick_hysteresis_r;
  logic  [             3:0] tick_index_hysteresis_r;
  gain_t                    tick_g_r;
  logic  [       PGA_W-1:0] tick_code_r;
  logic  [NORM_SHIFT_W-1:0] tick_shift_r;
  logic  [             7:0] interval_count_r;
  logic  [             9:0] overload_count_r;
  logic                     agc_active;
  logic                     idle_decide;
  logic                     decide;
  logic  [             7:0] interval;
  logic  [       LOG_W-1:0] target_log;
  logic  [       LOG_W-1:0] tick_power_log;

  gdf_agc_log2 #(
      .IN_W(16)
  ) u_target_log (
      .i_value(i_cfg.agc.power_target),
      .o_log  (target_log)
  );

  gdf_agc_log2 #(
      .IN_W(16)
  ) u_power_log (
      .i_value(i_adc_power),
      .o_log  (tick_power_log)
  );

  // Overload watch
  logic signed [ERROR_W-1:0] tick_error;
  logic signed [ERROR_W-1:0] window;
  logic                      overload;

  // An idle AGC still lowers the code on overload, so that a code climbed on noise alone
  // cannot clip the far end down to the loss-of-signal threshold for good. It waits four
  // intervals, which leaves the usual path (the flag clears, the stage acquires) untouched.
  assign tick_error = ERROR_W'(target_log) - ERROR_W'(tick_power_log);
  assign window = (ERROR_W'(i_cfg.agc.hysteresis) <<< 2) + ERROR_W'(2);
  assign overload = tick_error < -window;
  assign agc_active = i_mode.agc_acquire || i_mode.agc_track;
  assign interval = (i_cfg.agc.interval == '0) ? 8'd1 : i_cfg.agc.interval;
  assign idle_decide = !agc_active && overload &&
      (11'(overload_count_r) + 11'd1 >= (11'(interval) << 2));
  assign decide = (agc_active && (9'(interval_count_r) + 9'd1 >= 9'(interval))) || idle_decide;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_count_r        <= '0;
      overload_count_r        <= '0;
      tick_valid_r            <= 1'b0;
      tick_decide_r           <= 1'b0;
      tick_acquire_r          <= 1'b0;
      tick_from_g_r           <= 1'b0;
      tick_alone_r            <= 1'b0;
      tick_quiet_r            <= 1'b0;
      tick_idle_r             <= 1'b0;
      tick_steering_r         <= 1'b0;
      tick_power_log_r        <= '0;
      tick_target_log_r       <= '0;
      tick_hysteresis_r       <= '0;
      tick_index_hysteresis_r <= '0;
      tick_g_r                <= '0;
      tick_code_r             <= '0;
      tick_shift_r            <= '0;
    end else begin
      tick_valid_r  <= i_rx_valid;
      tick_decide_r <= i_rx_valid && decide;
      tick_quiet_r  <= i_rx_valid && i_mode.phase == PHASE_QUIET;
      if (i_rx_valid) begin
        if (!agc_active || decide) begin
          interval_count_r <= '0;
        end else begin
          interval_count_r <= interval_count_r + 8'd1;
        end
        if (agc_active || !overload || idle_decide) begin
          overload_count_r <= '0;
        end else begin
          overload_count_r <= overload_count_r + 10'd1;
        end
        tick_acquire_r          <= i_mode.agc_acquire || !agc_active;
        tick_idle_r             <= !agc_active;
        tick_steering_r         <= i_cfg.agc.level_enable && i_mode.phase == PHASE_4;
        tick_from_g_r           <= i_mode.atten_from_g;
        tick_alone_r            <= !i_mode.atten_from_g && i_mode.tx_src == TXSRC_SILENT;
        tick_power_log_r        <= tick_power_log;
        tick_target_log_r       <= target_log;
        tick_hysteresis_r       <= i_cfg.agc.hysteresis;
        tick_index_hysteresis_r <= i_cfg.agc.index_hysteresis;
        tick_g_r                <= i_g;
        tick_code_r             <= o_pga_code;
        tick_shift_r            <= o_norm_shift;
      end
    end
  end

  // LOGARITHMS
  logic [LOG_W-1:0] g_log;
  logic             log_valid_r;
  logic             log_decide_r;
  logic [LOG_W-1:0] power_log_r;
  logic [LOG_W-1:0] target_log_r;
  logic [LOG_W-1:0] g_log_r;

  gdf_agc_log2 #(
      .IN_W(G_W)
  ) u_g_log (
      .i_value(tick_g_r),
      .o_log  (g_log)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r  <= 1'b0;
      log_decide_r <= 1'b0;
      power_log_r  <= '0;
      target_log_r <= '0;
      g_log_r      <= '0;
    end else begin
      log_valid_r  <= tick_valid_r;
      log_decide_r <= tick_decide_r;
      if (tick_valid_r) begin
        power_log_r  <= tick_power_log_r;
        target_log_r <= tick_target_log_r;
        g_log_r      <= g_log;
      end
    end
  end

  // ERROR AND RAW ESTIMATES
  logic                      est_valid_r;
  logic                      est_decide_r;
  logic signed [ERROR_W-1:0] power_error_r;
  logic signed [ATTEN_W-1:0] atten_alone_r;
  logic signed [ATTEN_W-1:0] atten_g_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_valid_r   <= 1'b0;
      est_decide_r  <= 1'b0;
      power_error_r <= '0;
      atten_alone_r <= '0;
      atten_g_r     <= '0;
    end else begin
      est_valid_r  <= log_valid_r;
      est_decide_r <= log_decide_r;
      if (log_valid_r) begin
        power_error_r <= ERROR_W'(target_log_r) - ERROR_W'(power_log_r);
        atten_alone_r <= ATTEN_W'(ATTEN_FULL_SCALE) - ATTEN_W'(3) * ATTEN_W'(power_log_r) +
            ATTEN_W'(12) * ATTEN_W'(tick_code_r);
        atten_g_r <= ATTEN_W'(6) * (ATTEN_W'(g_log_r) + (ATTEN_W'(tick_shift_r) <<< 4)) -
            ATTEN_W'(ATTEN_G_OFFSET);
      end
    end
  end

  // PGA DECISION
  logic signed [ERROR_W-1:0] track_threshold;
  logic signed [  ERROR_W:0] acquire_step;
  logic signed [  ERROR_W:0] code_sum;
  logic        [  PGA_W-1:0] code_new;
  logic        [  PGA_W-1:0] pending_code_r;
  logic                      pending_r;
  logic                      pending_track_r;

  assign track_threshold = (ERROR_W'(tick_hysteresis_r) <<< 2) + ERROR_W'(2);
  assign acquire_step = ((ERROR_W + 1)'(power_error_r) + (ERROR_W + 1)'(2)) >>> 2;

  always_comb begin
    if (tick_acquire_r) begin
      code_sum = (ERROR_W + 1)'(tick_code_r) + acquire_step;
    end else if (power_error_r > track_threshold) begin
      code_sum = (ERROR_W + 1)'(tick_code_r) + (ERROR_W + 1)'(1);
    end else if (power_error_r < -track_threshold) begin
      code_sum = (ERROR_W + 1)'(tick_code_r) - (ERROR_W + 1)'(1);
    end else begin
      code_sum = (ERROR_W + 1)'(tick_code_r);
    end

    if (code_sum < 0) begin
      code_new = '0;
    end else if (code_sum > (ERROR_W + 1)'(PGA_MAX)) begin
      code_new = PGA_W'(PGA_MAX);
    end else begin
      code_new = code_sum[PGA_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_code_r  <= '0;
      pending_r       <= 1'b0;
      pending_track_r <= 1'b0;
      o_pga_code      <= '0;
    end else begin
      if (est_decide_r) begin
        pending_code_r  <= code_new;
        pending_r       <= 1'b1;
        pending_track_r <= !tick_acquire_r;
      end else if (i_sym_strobe) begin
        pending_r <= 1'b0;
      end
      if (i_sym_strobe && pending_r) begin
        o_pga_code <= pending_code_r;
      end
    end
  end

  // ATTENUATION
  // A tick in which this end transmits without atten_from_g gives no estimate, since
  // its ADC power holds echo. A tick in which g may be steered gives none either, because a
  // level step moves g without moving the best phase. o_atten and o_beta_index then hold.
  logic                      atten_fine_valid_r;
  logic signed [ATTEN_W-1:0] atten_fine_r;
  logic                      atten_source_r;  // the last estimate came from g
  logic                      atten_reload_r;  // load the index without hysteresis
  logic signed [ATTEN_W-1:0] atten_sum;
  logic signed [ATTEN_W-4:0] atten_rounded;
  logic                      estimate;

  assign estimate = (tick_from_g_r || tick_alone_r) && !tick_steering_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      atten_fine_valid_r <= 1'b0;
      atten_fine_r       <= '0;
      atten_source_r     <= 1'b0;
      atten_reload_r     <= 1'b0;
    end else begin
      atten_fine_valid_r <= est_valid_r && estimate;
      if (est_valid_r && estimate) begin
        atten_source_r <= tick_from_g_r;
        atten_reload_r <= tick_from_g_r != atten_source_r;
        atten_fine_r   <= tick_from_g_r ? atten_g_r : atten_alone_r;
      end
    end
  end

  // Dropping the three low bits of the sum is the floor division by 8.
  assign atten_sum     = atten_fine_r + ATTEN_W'(4);
  assign atten_rounded = atten_sum[ATTEN_W-1:3];

  logic atten_valid_r;
  logic index_reload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_atten        <= '0;
      atten_valid_r  <= 1'b0;
      index_reload_r <= 1'b0;
    end else begin
      atten_valid_r <= atten_fine_valid_r;
      if (atten_fine_valid_r) begin
        index_reload_r <= atten_reload_r;
        if (atten_rounded < 0) begin
          o_atten <= '0;
        end else if (atten_rounded > (ATTEN_W - 3)'(ATTEN_MAX)) begin
          o_atten <= 8'(ATTEN_MAX);
        end else begin
          o_atten <= atten_rounded[7:0];
        end
      end
    end
  end

  // BETA INDEX
  logic [INDEX_W-1:0] index_low;
  logic [INDEX_W-1:0] index_high;
  logic [INDEX_W-1:0] band;
  logic [INDEX_W-1:0] atten_value;
  logic               index_outside;

  assign band          = INDEX_W'(tick_index_hysteresis_r) << 1;
  assign index_low     = INDEX_W'(o_beta_index) * INDEX_W'(BETA_STEP);
  assign index_high    = index_low + INDEX_W'(BETA_STEP) + band;
  assign atten_value   = INDEX_W'(o_atten);
  assign index_outside = atten_value + band < index_low || atten_value >= index_high;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beta_index <= '0;
    end else if (atten_valid_r && (index_reload_r || index_outside)) begin
      o_beta_index <= (o_atten[7:3] > 5'(BETA_MAX)) ? BETA_IDX_W'(BETA_MAX) : o_atten[BETA_IDX_W+2:3];
    end
  end

  // NORMALIZATION
  logic        square_valid;
  logic [31:0] square;
  logic        power_valid;
  logic [31:0] power;

  gdf_agc_norm u_norm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_res_valid   (i_res_valid),
      .i_residual    (i_residual),
      .i_latch       (i_mode.norm_latch),
      .i_quiet       (tick_quiet_r),
      .i_norm_target (i_cfg.agc.norm_target),
      .o_norm_shift  (o_norm_shift),
      .o_square_valid(square_valid),
      .o_square      (square),
      .o_power_valid (power_valid),
      .o_power       (power)
  );

  // GAIN STEERING
  gdf_agc_level u_level (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg.agc),
      .i_phase       (i_mode.phase),
      .i_res_valid   (i_res_valid),
      .i_g           (i_g),
      .i_burst_active(i_burst_active),
      .i_square_valid(square_valid),
      .i_square      (square),
      .i_power_valid (power_valid),
      .i_power       (power),
      .o_steer       (o_g_steer),
      .o_steer_up    (o_g_steer_up)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  tracking_moves_one_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sym_strobe && pending_r && pending_track_r |=>
      o_pga_code == $past(
      o_pga_code
  ) + 1'b1 || o_pga_code == $past(
      o_pga_code
  ) - 1'b1 || o_pga_code == $past(
      o_pga_code
  ))
  else $error("tracking moved the PGA code by more than one");

  strobe_after_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sym_strobe |-> !tick_decide_r && !log_decide_r && !est_decide_r)
  else $error("symbol strobe while a PGA decision is in the pipeline");

  idle_decision_lowers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      est_decide_r && tick_idle_r |-> code_new < tick_code_r || tick_code_r == '0)
  else $error("an idle PGA decision did not lower the code");

  decision_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) est_decide_r |-> !pending_r)
  else $error("PGA decision overwrote a pending code");

  code_changes_after_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_pga_code
  ) && $past(
      i_rst_n
  ) |-> $past(
      i_sym_strobe
  ))
  else $error("PGA code changed outside the symbol strobe");
`endif

endmodule
