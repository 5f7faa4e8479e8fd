// Receiver monitor: MSE and SNR, echo and signal power, loss of signal, burst detector, snapshot.
module gdf_mon
  import gdf_pkg::*;
#(
    parameter int SILENT_LOS_TIME = 8192
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input cfg_t  i_cfg,
    input mode_t i_mode,

    input logic                     i_adc_valid,
    input logic  [       ADC_W-1:0] i_adc_data,
    input logic                     i_rx_valid,
    input line_t                    i_rx_sample,
    input logic                     i_res_valid,
    input line_t                    i_residual,
    input logic                     i_dec_valid,
    input logic                     i_dec_data_const,
    input idx_t                     i_dec_idx,
    input z_t                       i_err,
    input logic                     i_err_large,
    input x_t                       i_x_cursor,
    input logic  [     G_EXP_W-1:0] i_g_exp,
    input logic  [NORM_SHIFT_W-1:0] i_norm_shift,

    output logic        o_echo_conv,
    output logic        o_margin_ok,
    output logic        o_margin_entry,
    output logic        o_los,
    output logic        o_burst_active,
    output logic        o_burst_limit,
    output logic        o_burst_start,
    output logic        o_g_release,
    output logic        o_suspect,
    output logic [15:0] o_mse,
    output logic [ 7:0] o_snr,
    output logic [15:0] o_resid_power,
    output logic [15:0] o_input_power,

    input  logic                   i_snap_req,
    output logic                   o_snap_hold,
    output logic                   o_snap_rd,
    output logic [SNAP_ADDR_W-1:0] o_snap_addr,
    input  logic [     SNAP_W-1:0] i_ec_snap_data,
    input  logic [     SNAP_W-1:0] i_dfe_snap_data,
    input  logic [SNAP_ADDR_W-1:0] i_snap_raddr,
    output logic [     SNAP_W-1:0] o_snap_rdata,
    output logic                   o_snap_busy,
    output idx_t                   o_snap_idx,
    output logic                   o_snap_done,

    output logic o_sat_mon
);

  localparam int POWER_DROP = 4;  // power samples keep the upper 16 of the 20 line bits
  localparam int LOS_LEVEL_SHIFT = 4;
  localparam int RATIO_W = 16;
  localparam int HISTORY = BURST_WINDOW_MAX;
  localparam int COUNT_W = $clog2(HISTORY) + 1;
  localparam logic [31:0] MSE_RESET = 32'h00FF_FFFF;
  localparam logic [SHIFT_W-1:0] MSE_RELEASE_SHIFT = SHIFT_W'(5);
  localparam int OVERLOAD_HOLD = 40;  // decisions marked after a full-scale ADC word
  localparam int HOLD_W = $clog2(OVERLOAD_HOLD + 1);

  // SNR CONSTANTS
  // Units of 1/256 dB: 771 is round(2560 log10 2), TAB[m] is round(2560 log10(1 + m/32)),
  // K is round(2560 log10(1024 Ps)) for the mean symbol power Ps of each constellation.
  localparam int SNR_W = 15;
  localparam logic [SNR_W-1:0] LOG2_STEP = 15'd771;
  localparam logic [9:0] LOG_TABLE[32] = '{
      10'd0,
      10'd34,
      10'd67,
      10'd100,
      10'd131,
      10'd161,
      10'd191,
      10'd220,
      10'd248,
      10'd276,
      10'd302,
      10'd328,
      10'd354,
      10'd379,
      10'd403,
      10'd427,
      10'd451,
      10'd474,
      10'd496,
      10'd518,
      10'd540,
      10'd561,
      10'd582,
      10'd602,
      10'd622,
      10'd642,
      10'd661,
      10'd680,
      10'd699,
      10'd717,
      10'd735,
      10'd753
  };
  // Codes above PAM-32 never reach the table, and their entries repeat PAM-32.
  localparam logic [SNR_W-1:0] SIGNAL_LOG[8] = '{
      15'd13871,
      15'd14120,
      15'd14174,
      15'd14187,
      15'd14190,
      15'd14190,
      15'd14190,
      15'd14190
  };

  // AVERAGES
  logic [31:0] mse_avg;
  logic [31:0] input_avg;
  logic [31:0] resid_avg;
  logic mse_written;
  logic input_written;
  logic resid_written;
  logic [SHIFT_W-1:0] mse_shift_r;

  // A released g settles faster than the MSE average would forget its transient. The shift is
  // taken with the decision, because the average applies it six cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mse_shift_r <= '0;
    end else if (i_dec_valid) begin
      mse_shift_r <= (o_g_release && (i_cfg.mon.mse_shift > MSE_RELEASE_SHIFT)) ?
          MSE_RELEASE_SHIFT : i_cfg.mon.mse_shift;
    end
  end

  gdf_mon_avg #(
      .RESET_VALUE(MSE_RESET)
  ) u_mse (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_dec_valid),
      .i_sample (i_err),
      .i_limit  (1'b0),
      .i_hold   (1'b0),
      .i_shift  (mse_shift_r),
      .o_avg    (mse_avg),
      .o_written(mse_written)
  );

  gdf_mon_avg u_input_power (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_rx_valid),
      .i_sample (i_rx_sample[LINE_W-1:POWER_DROP]),
      .i_limit  (1'b0),
      .i_hold   (1'b0),
      .i_shift  (i_cfg.mon.power_shift),
      .o_avg    (input_avg),
      .o_written(input_written)
  );

  gdf_mon_avg u_resid_power (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_res_valid),
      .i_sample (i_residual[LINE_W-1:POWER_DROP]),
      .i_limit  (1'b0),
      .i_hold   (1'b0),
      .i_shift  (i_cfg.mon.power_shift),
      .o_avg    (resid_avg),
      .o_written(resid_written)
  );

  // CANCELLER ERROR
  // In full duplex the canceller adapts on the slicer error referred to the line, and the
  // residual still carries the far end there, so the echo flag uses the power of that error.
  // The sample is (-e) 2^(12 - E - s), the canceller's error scaling with the power drop.
  localparam int ERR_SHIFT_MAX = 12;  // largest left shift, at E = 0 and s = 0
  localparam int ERR_WIDE_W = Z_W + 1 + ERR_SHIFT_MAX;
  localparam logic signed [ERR_WIDE_W-1:0] SAMPLE_MAX = ERR_WIDE_W'(32767);
  localparam logic signed [ERR_WIDE_W-1:0] SAMPLE_MIN = -ERR_WIDE_W'(32768);

  logic signed [Z_W:0] err_negated;
  logic signed [5:0] err_shift;
  logic signed [ERR_WIDE_W-1:0] err_wide;
  logic err_sample_valid_r;
  logic signed [15:0] err_sample_r;
  logic err_sample_sat_r;
  logic [31:0] error_avg;
  logic error_written;

  assign err_negated = -(Z_W + 1)'(i_err);
  assign err_shift   = 6'(ERR_SHIFT_MAX) - 6'(i_g_exp) - 6'(i_norm_shift);

  always_comb begin
    if (err_shift >= 0) begin
      err_wide = ERR_WIDE_W'(err_negated) <<< err_shift;
    end else begin
      err_wide = ERR_WIDE_W'(err_negated) >>> (-err_shift);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_sample_valid_r <= 1'b0;
      err_sample_r       <= '0;
      err_sample_sat_r   <= 1'b0;
    end else begin
      err_sample_valid_r <= i_dec_valid;
      err_sample_sat_r   <= 1'b0;
      if (i_dec_valid) begin
        if (err_wide > SAMPLE_MAX) begin
          err_sample_r     <= 16'sh7FFF;
          err_sample_sat_r <= 1'b1;
        end else if (err_wide < SAMPLE_MIN) begin
          err_sample_r     <= -16'sh8000;
          err_sample_sat_r <= 1'b1;
        end else begin
          err_sample_r <= err_wide[15:0];
        end
      end
    end
  end

  gdf_mon_avg u_error_power (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (err_sample_valid_r),
      .i_sample (err_sample_r),
      .i_limit  (1'b0),
      .i_hold   (1'b0),
      .i_shift  (i_cfg.mon.power_shift),
      .o_avg    (error_avg),
      .o_written(error_written)
  );

  assign o_mse         = (mse_avg[31:24] != '0) ? 16'hFFFF : mse_avg[23:8];
  assign o_input_power = input_avg[31:16];
  assign o_resid_power = resid_avg[31:16];
  assign o_sat_mon     = (mse_written && (mse_avg[31:24] != '0)) || err_sample_sat_r;

  // MARGIN
  // margin_mse belongs to PAM-4 and scales with the square of the data constellation's spacing.
  logic [15:0] margin_threshold;
  logic [15:0] entry_threshold;
  logic margin_ok_r;
  logic margin_entry_r;

  always_comb begin
    case (i_cfg.common.data_const)
      CONST_PAM2: begin
        margin_threshold = (i_cfg.mon.margin_mse[15:14] != '0) ? 16'hFFFF : {i_cfg.mon.margin_mse[13:0], 2'b00};
      end
      CONST_PAM4:  margin_threshold = i_cfg.mon.margin_mse;
      CONST_PAM8:  margin_threshold = i_cfg.mon.margin_mse >> 2;
      CONST_PAM16: margin_threshold = i_cfg.mon.margin_mse >> 4;
      default:     margin_threshold = i_cfg.mon.margin_mse >> 6;
    endcase
  end

  // Entry threshold of PAM-8 and larger, a guard below the margin threshold
  always_comb begin
    entry_threshold = margin_threshold;
    if ((i_cfg.common.data_const != CONST_PAM2) && (i_cfg.common.data_const != CONST_PAM4)) begin
      unique case (i_cfg.mon.entry_guard)
        2'd0: entry_threshold = margin_threshold;
        2'd1: entry_threshold = margin_threshold - (margin_threshold >> 2);
        2'd2:
        entry_threshold = margin_threshold - (margin_threshold >> 2) - (margin_threshold >> 3);
        default: entry_threshold = (margin_threshold >> 1) + (margin_threshold >> 4);
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      margin_ok_r    <= 1'b0;
      margin_entry_r <= 1'b0;
    end else begin
      margin_ok_r    <= o_mse < margin_threshold;
      margin_entry_r <= o_mse < entry_threshold;
    end
  end

  assign o_margin_ok    = margin_ok_r;
  assign o_margin_entry = margin_entry_r;

  // SNR
  // Four stages: leading one, the two log terms, their sum, the difference from K.
  logic [3:0] lead_r;
  logic [4:0] mantissa_r;
  logic [3:0] lead;
  logic [15:0] normalized;
  logic [SNR_W-1:0] octave_log_r;
  logic [9:0] fraction_log_r;
  logic [SNR_W-1:0] mse_log_r;
  logic [2:0] mse_zero_r;
  const_e snr_const_r[3];
  logic [SNR_W-1:0] snr_fine;
  logic [7:0] snr_r;

  always_comb begin
    lead = '0;
    for (int bit_pos = 0; bit_pos < 16; bit_pos++) begin
      if (o_mse[bit_pos]) begin
        lead = 4'(bit_pos);
      end
    end
    normalized = o_mse << (4'd15 - lead);
  end

  assign snr_fine = SIGNAL_LOG[snr_const_r[2]] - mse_log_r + SNR_W'(32);

  // Reset puts every stage at the values of the reset MSE (65535) in 2-PAM, so o_snr reads the
  // SNR of that MSE from the first cycle instead of the result of an all-zero pipeline.
  localparam logic [3:0] RESET_LEAD = 4'd15;
  localparam logic [4:0] RESET_MANTISSA = 5'd31;
  localparam logic [SNR_W-1:0] RESET_OCTAVE_LOG = LOG2_STEP * SNR_W'(RESET_LEAD);
  localparam logic [SNR_W-1:0] RESET_MSE_LOG = RESET_OCTAVE_LOG + SNR_W'(LOG_TABLE[RESET_MANTISSA]);
  localparam logic [SNR_W-1:0] RESET_SNR_FINE = SIGNAL_LOG[CONST_PAM2] - RESET_MSE_LOG + SNR_W'(32);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_r         <= RESET_LEAD;
      mantissa_r     <= RESET_MANTISSA;
      octave_log_r   <= RESET_OCTAVE_LOG;
      fraction_log_r <= LOG_TABLE[RESET_MANTISSA];
      mse_log_r      <= RESET_MSE_LOG;
      mse_zero_r     <= '0;
      snr_const_r    <= '{default: CONST_PAM2};
      snr_r          <= RESET_SNR_FINE[13:6];
    end else begin
      lead_r <= lead;
      mantissa_r <= normalized[14:10];
      mse_zero_r <= {mse_zero_r[1:0], (o_mse == '0)};
      snr_const_r[0] <= (i_mode.phase != PHASE_4) ? CONST_PAM2 :
          (i_cfg.common.data_const > CONST_PAM32) ? CONST_PAM32 : i_cfg.common.data_const;
      snr_const_r[1] <= snr_const_r[0];
      snr_const_r[2] <= snr_const_r[1];

      octave_log_r <= LOG2_STEP * SNR_W'(lead_r);
      fraction_log_r <= LOG_TABLE[mantissa_r];
      mse_log_r <= octave_log_r + SNR_W'(fraction_log_r);

      snr_r <= mse_zero_r[2] ? 8'd255 : snr_fine[13:6];
    end
  end

  assign o_snr = snr_r;

  // ECHO CONVERGENCE
  // The threshold is the input power times echo_ratio, built by shifts and adds over 16 cycles.
  // The sum is kept in 16-bit halves, the upper half taking the lower half's carry a cycle late.
  localparam int HALF_W = 16;

  logic ratio_busy_r;
  logic ratio_flush_r;
  logic ratio_compare_r;
  logic [3:0] ratio_bit_r;
  logic [31:0] ratio_term_r;
  logic [HALF_W-1:0] sum_low_r;
  logic [HALF_W-1:0] sum_high_r;
  logic [HALF_W-1:0] high_pending_r;
  logic sum_carry_r;
  logic echo_conv_r;
  logic [RATIO_W-1:0] ratio_bits_r;
  logic [31:0] ratio_add;
  logic [HALF_W:0] sum_low_nxt;
  logic [31:0] echo_avg;

  assign echo_avg = i_mode.ec_err_dfe ? error_avg : resid_avg;

  assign ratio_add = ratio_bits_r[RATIO_W-1] ? ratio_term_r : '0;
  assign sum_low_nxt = {1'b0, sum_low_r} + {1'b0, ratio_add[HALF_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ratio_busy_r    <= 1'b0;
      ratio_flush_r   <= 1'b0;
      ratio_compare_r <= 1'b0;
      ratio_bit_r     <= '0;
      ratio_bits_r    <= '0;
      ratio_term_r    <= '0;
      sum_low_r       <= '0;
      sum_high_r      <= '0;
      high_pending_r  <= '0;
      sum_carry_r     <= 1'b0;
      echo_conv_r     <= 1'b0;
    end else begin
      ratio_flush_r   <= 1'b0;
      ratio_compare_r <= 1'b0;
      if (input_written) begin
        ratio_busy_r   <= 1'b1;
        ratio_bit_r    <= 4'(RATIO_W - 1);
        ratio_bits_r   <= i_cfg.mon.echo_ratio;
        ratio_term_r   <= input_avg >> 1;
        sum_low_r      <= '0;
        sum_high_r     <= '0;
        high_pending_r <= '0;
        sum_carry_r    <= 1'b0;
      end else if (ratio_busy_r || ratio_flush_r) begin
        sum_high_r               <= sum_high_r + high_pending_r + HALF_W'(sum_carry_r);
        high_pending_r           <= ratio_busy_r ? ratio_add[31:HALF_W] : '0;
        {sum_carry_r, sum_low_r} <= ratio_busy_r ? sum_low_nxt : {1'b0, sum_low_r};
        ratio_term_r             <= ratio_term_r >> 1;
        ratio_bits_r             <= ratio_bits_r << 1;
        ratio_bit_r              <= ratio_bit_r - 1'b1;
        if (ratio_busy_r && ratio_bit_r == '0) begin
          ratio_busy_r  <= 1'b0;
          ratio_flush_r <= 1'b1;
        end
        if (ratio_flush_r) begin
          ratio_compare_r <= 1'b1;
        end
      end
      if (ratio_compare_r) begin
        echo_conv_r <= (echo_avg[31:HALF_W] < sum_high_r)
            || ((echo_avg[31:HALF_W] == sum_high_r) && (echo_avg[HALF_W-1:0] < sum_low_r));
      end
    end
  end

  assign o_echo_conv = echo_conv_r;

  // LOSS OF SIGNAL
  logic los_below_r;
  logic los_r;
  logic [15:0] los_count_r;
  logic los_below;
  logic [15:0] los_count_nxt;

  assign los_below = resid_avg < {12'b0, i_cfg.mon.los_level, LOS_LEVEL_SHIFT'(0)};
  assign los_count_nxt = !los_below ? '0 : (los_count_r == '1) ? los_count_r : los_count_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      los_below_r <= 1'b1;
      los_r       <= 1'b0;
      los_count_r <= '0;
    end else if (resid_written) begin
      los_below_r <= los_below;
      los_count_r <= los_count_nxt;
      los_r       <= los_below && (los_count_nxt >= i_cfg.mon.los_time);
    end
  end


  // BURST DETECTOR
  logic [HISTORY-1:0] history_r;
  logic tick_r;
  logic arm_r;
  logic count_tick_r;
  logic count_arm_r;
  logic [HISTORY-1:0] window_mask_r;
  logic [COUNT_W-1:0] window_count;
  logic [COUNT_W-1:0] window_count_r;
  logic [7:0] window_size;
  logic burst_active_r;
  logic burst_start_r;
  logic [TIMER_W-1:0] burst_length_r;
  logic [TIMER_W-1:0] release_length;
  logic release_allowed;
  logic g_release_r;
  logic gain_watch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
      tick_r    <= 1'b0;
      arm_r     <= 1'b0;
    end else begin
      tick_r <= i_dec_valid;
      if (i_dec_valid) begin
        arm_r     <= i_mode.burst_arm;
        history_r <= i_mode.burst_arm ? {history_r[HISTORY-2:0], i_err_large} : '0;
      end
    end
  end

  assign window_size = (i_cfg.mon.burst_window > 8'(HISTORY)) ? 8'(HISTORY) : i_cfg.mon.burst_window;

  // The window mask is registered to keep the configuration compare off the count path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_mask_r <= '0;
    end else begin
      for (int bit_pos = 0; bit_pos < HISTORY; bit_pos++) begin
        window_mask_r[bit_pos] <= (8'(bit_pos) < window_size);
      end
    end
  end

  always_comb begin
    logic [3:0] group_count[HISTORY/8];

    // Count in groups of eight, then add the groups, to keep the adder tree shallow.
    window_count = '0;
    for (int group = 0; group < HISTORY / 8; group++) begin
      group_count[group] = '0;
      for (int bit_pos = 0; bit_pos < 8; bit_pos++) begin
        group_count[group] = group_count[group] + 4'(history_r[8*group+bit_pos] & window_mask_r[8*group+bit_pos]);
      end
      window_count = window_count + COUNT_W'(group_count[group]);
    end
  end

  // The count is registered, and the state follows a cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_tick_r   <= 1'b0;
      count_arm_r    <= 1'b0;
      window_count_r <= '0;
    end else begin
      count_tick_r <= tick_r;
      if (tick_r) begin
        count_arm_r    <= arm_r;
        window_count_r <= window_count;
      end
    end
  end

  // A burst that outlasts an eighth of its limit is taken as a level step, and g is released.
  assign release_length  = i_cfg.mon.burst_limit >> 3;

  // Decisions at the old gain are wrong past PAM-4, so a decision-directed g would settle wrong.
  assign release_allowed = (i_mode.phase != PHASE_4) || (i_cfg.common.data_const <= CONST_PAM4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_active_r <= 1'b0;
      burst_start_r  <= 1'b0;
      burst_length_r <= '0;
      g_release_r    <= 1'b0;
    end else begin
      burst_start_r <= 1'b0;
      if (count_tick_r) begin
        if (!count_arm_r) begin
          burst_active_r <= 1'b0;
          burst_length_r <= '0;
          g_release_r    <= 1'b0;
        end else if (!burst_active_r) begin
          if ((i_cfg.mon.burst_count != '0) && (8'(window_count_r) >= i_cfg.mon.burst_count)) begin
            burst_active_r <= 1'b1;
            burst_start_r  <= 1'b1;
            burst_length_r <= '0;
          end else if (margin_ok_r) begin
            g_release_r <= 1'b0;
          end
        end else if (window_count_r == '0) begin
          burst_active_r <= 1'b0;
          if (margin_ok_r) begin
            g_release_r <= 1'b0;
          end
        end else begin
          if (burst_length_r != '1) begin
            burst_length_r <= burst_length_r + 1'b1;
          end
          if ((burst_length_r >= release_length) && release_allowed) begin
            g_release_r <= 1'b1;
          end
        end
      end
    end
  end

  assign o_burst_active = burst_active_r;
  assign o_burst_start = burst_start_r;
  assign o_g_release = g_release_r || gain_watch;
  assign o_burst_limit = burst_active_r && (burst_length_r >= i_cfg.mon.burst_limit);

  // GAIN WATCH
  gdf_mon_gain u_gain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_phase         (i_mode.phase),
      .i_dec_valid     (i_dec_valid),
      .i_dec_data_const(i_dec_data_const),
      .i_err           (i_err),
      .i_x_cursor      (i_x_cursor),
      .o_watch         (gain_watch)
  );

  // SILENCE DETECTOR
  logic silent;
  logic silent_los;

  gdf_mon_silent #(
      .LOS_TIME(SILENT_LOS_TIME)
  ) u_silent (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_res_valid     (i_res_valid),
      .i_sample        (i_residual[LINE_W-1:POWER_DROP]),
      .i_dec_valid     (i_dec_valid),
      .i_dec_data_const(i_dec_data_const),
      .i_burst_active  (burst_active_r),
      .i_los_below     (los_below_r),
      .o_silent        (silent),
      .o_silent_los    (silent_los)
  );

  assign o_los = los_r || silent_los;

  // ADC OVERLOAD
  // A clipped sample can move the decisions of the next 29 symbols by one level with no large error
  // and no rise of the MSE, so the hold marks those decisions directly.
  localparam logic [ADC_W-1:0] ADC_FULL_HIGH = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam logic [ADC_W-1:0] ADC_FULL_LOW = {1'b1, {(ADC_W - 1) {1'b0}}};

  logic adc_full;
  logic [HOLD_W-1:0] overload_left_r;

  assign adc_full = i_adc_valid && (i_adc_data == ADC_FULL_HIGH || i_adc_data == ADC_FULL_LOW);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overload_left_r <= '0;
    end else if (adc_full) begin
      overload_left_r <= HOLD_W'(OVERLOAD_HOLD);
    end else if (i_dec_valid && overload_left_r != '0) begin
      overload_left_r <= overload_left_r - 1'b1;
    end
  end

  // SUSPECT MARK
  assign o_suspect = los_below_r || silent || burst_active_r || !margin_ok_r || overload_left_r != '0;

  // SNAPSHOT
  gdf_mon_snap u_snap (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_snap_req     (i_snap_req),
      .i_dec_valid    (i_dec_valid),
      .i_dec_idx      (i_dec_idx),
      .i_rx_valid     (i_rx_valid),
      .o_snap_hold    (o_snap_hold),
      .o_snap_rd      (o_snap_rd),
      .o_snap_addr    (o_snap_addr),
      .i_ec_snap_data (i_ec_snap_data),
      .i_dfe_snap_data(i_dfe_snap_data),
      .i_snap_raddr   (i_snap_raddr),
      .o_snap_rdata   (o_snap_rdata),
      .o_snap_busy    (o_snap_busy),
      .o_snap_idx     (o_snap_idx),
      .o_snap_done    (o_snap_done)
  );

  // Only the monitor's own configuration, the constellation and three mode fields are read.
  logic unused_bits;
  assign unused_bits = ^{
    i_cfg,
    i_mode,
    i_rx_sample[POWER_DROP-1:0],
    i_residual[POWER_DROP-1:0],
    mse_avg[7:0],
    error_written,
    normalized[15],
    normalized[9:0],
    snr_fine[SNR_W-1],
    snr_fine[5:0]
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_burst_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_burst_start |-> o_burst_active)
  else $error("burst start without an active burst");

  a_limit_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_burst_limit |-> o_burst_active)
  else $error("burst limit outside a burst");

  a_unarmed_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_tick_r && !count_arm_r |=> !o_burst_active)
  else $error("burst active while the detector is not armed");

  a_release_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_tick_r && !count_arm_r |=> !g_release_r)
  else $error("gain release while the detector is not armed");

  a_release_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(g_release_r) |-> o_burst_active)
  else $error("gain release outside a burst");

  a_los_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) los_r |-> los_below_r)
  else $error("loss of signal above the threshold");

  a_entry_within_margin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_margin_entry |-> o_margin_ok)
  else $error("entry flag up with the margin flag down");

  a_ratio_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    input_written |-> !ratio_busy_r && !ratio_flush_r && !ratio_compare_r)
  else $error("input power update during the echo threshold");

  f_window_count :
  assert property (@(posedge i_clk) !i_rst_n || window_count <= COUNT_W'(HISTORY));

  a_overload_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adc_full |=> o_suspect)
  else $error("full-scale ADC word without the suspect mark");

  f_overload_hold :
  assert property (@(posedge i_clk) !i_rst_n || overload_left_r <= HOLD_W'(OVERLOAD_HOLD));
`endif

endmodule
