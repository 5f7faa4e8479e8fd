// Equalizer pass control, sampled with each residual and held for the whole pass.
module gdf_dfe_ctrl
  import gdf_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input cfg_t  i_cfg,
    input mode_t i_mode,

    // Pass start and its holds
    input logic i_res_valid,
    input idx_t i_cursor_idx,
    input logic i_freeze,
    input logic i_g_release,
    input logic i_g_steer,
    input logic i_g_steer_up,
    input logic i_snap_hold,

    // Previous decision
    input logic i_err_valid,
    input z_t   i_err,
    input logic i_err_large,
    input logic i_err_outside,

    // Pass control
    output logic               o_dec,
    output logic               o_clear,
    output logic               o_upd_ffe,
    output logic               o_upd_fbf,
    output logic               o_upd_g,
    output logic               o_g_relative,
    output logic               o_g_floor,
    output logic               o_g_steer,
    output logic               o_g_steer_up,
    output logic               o_err_neg,
    output logic               o_err_zero,
    output logic               o_leak,
    output logic [SHIFT_W-1:0] o_leak_shift,
    output logic [SHIFT_W-1:0] o_mu_ffe,
    output logic [SHIFT_W-1:0] o_mu_cm1,
    output logic [SHIFT_W-1:0] o_mu_fbf,
    output logic [SHIFT_W-1:0] o_mu_g,
    output logic               o_data_ok,
    output idx_t               o_regr_idx
);

  localparam int FILL_W = 5;

  // START AFTER RESET
  logic [FILL_W-1:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (i_res_valid && fill_r != FILL_W'(FFE_TAPS - 1)) begin
      fill_r <= fill_r + FILL_W'(1);
    end
  end

  // LEAK COUNTER
  logic [7:0] leak_count_r;
  logic [7:0] leak_count_nxt;
  logic       leak_nxt;
  logic       quiet;

  always_comb begin
    quiet          = i_mode.phase == PHASE_QUIET;
    leak_nxt       = 1'b0;
    leak_count_nxt = '0;
    if (!quiet && i_cfg.dfe.leak_interval != '0) begin
      if ({1'b0, leak_count_r} + 9'd1 >= {1'b0, i_cfg.dfe.leak_interval}) begin
        leak_nxt = 1'b1;
      end else begin
        leak_count_nxt = leak_count_r + 8'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leak_count_r <= '0;
    end else if (i_res_valid) begin
      leak_count_r <= leak_count_nxt;
    end
  end

  // DATA-MODE SETTLING
  // The settle shift slows the FBF step, and the FFE step of every tap but c[-1], in data mode.
  // It counts allowed passes only, so a freeze or a snapshot hold neither advances nor restarts it.
  localparam int SETTLE_COUNT_W = 8 + DFE_SETTLE_UNIT + (1 << DFE_SETTLE_W) - 1;

  logic [  DFE_SETTLE_W-1:0] settle_r;
  logic [SETTLE_COUNT_W-1:0] settle_count_r;
  logic                      upd_base;
  logic                      settle_pass;
  logic                      settle_counting;
  logic                      settle_up;
  logic [SETTLE_COUNT_W-1:0] settle_count;
  logic [SETTLE_COUNT_W-1:0] settle_limit;
  logic [       SHIFT_W-1:0] mu_ffe_nxt;
  logic [         SHIFT_W:0] mu_ffe_sum;
  logic [         SHIFT_W:0] mu_fbf_sum;

  always_comb begin
    settle_pass     = upd_base && i_mode.phase == PHASE_4 && i_mode.dfe_gear == GEAR_W'(3);
    settle_count    = settle_count_r + 1'b1;
    settle_limit    = SETTLE_COUNT_W'(i_cfg.dfe.settle_time) << (DFE_SETTLE_UNIT + 32'(settle_r));
    settle_counting = settle_pass && settle_r < i_cfg.dfe.settle_max;
    settle_up       = settle_counting && settle_count >= settle_limit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r       <= '0;
      settle_count_r <= '0;
    end else if (i_res_valid) begin
      if (quiet || (upd_base && !settle_pass)) begin
        settle_r       <= '0;
        settle_count_r <= '0;
      end else if (settle_up) begin
        settle_r       <= settle_r + 1'b1;
        settle_count_r <= '0;
      end else if (settle_counting) begin
        settle_count_r <= settle_count;
      end
    end
  end

  // STEP SHIFTS
  function automatic logic [SHIFT_W-1:0] shift_clamp(input logic [SHIFT_W:0] value);
    return value[SHIFT_W] ? '1 : value[SHIFT_W-1:0];
  endfunction

  always_comb begin
    case (i_mode.dfe_gear)
      2'd0: begin
        mu_ffe_nxt = i_cfg.dfe.ffe_mu_shift_0;
        mu_fbf_sum = {1'b0, i_cfg.dfe.fbf_mu_shift_0};
      end
      2'd1: begin
        mu_ffe_nxt = i_cfg.dfe.ffe_mu_shift_1;
        mu_fbf_sum = {1'b0, i_cfg.dfe.fbf_mu_shift_1};
      end
      2'd2: begin
        mu_ffe_nxt = i_cfg.dfe.ffe_mu_shift_2;
        mu_fbf_sum = {1'b0, i_cfg.dfe.fbf_mu_shift_2};
      end
      default: begin
        mu_ffe_nxt = i_cfg.dfe.ffe_mu_shift_3;
        mu_fbf_sum = {1'b0, i_cfg.dfe.fbf_mu_shift_3};
      end
    endcase
    mu_ffe_sum = {1'b0, mu_ffe_nxt};
    if (settle_pass) begin
      mu_ffe_sum = mu_ffe_sum + (SHIFT_W + 1)'(settle_r);
      mu_fbf_sum = mu_fbf_sum + (SHIFT_W + 1)'(settle_r);
    end
  end

  // UPDATE ENABLES
  // A released g adapts through the burst on large errors as well. It takes the released enable
  // alone, which skips a decision beyond the grid, because clipped impulse samples there would pull
  // g down. Gear 2 acquires g the same way and by the same relative step, which reaches the loop's g
  // at any input scale, and the floor in gdf_dfe_ffe keeps an FBF that has taken over the decisions
  // from driving g to zero. Gear 3 takes the same regressor at its own shift, so g comes back from a
  // steer or a release within a few thousand decisions.
  logic g_acquire;
  logic g_relative;
  logic g_fine;
  logic upd_release;
  logic upd_steer;
  logic upd_g;

  always_comb begin
    g_acquire = i_mode.dfe_gear == 2'd2 && !i_g_release && !i_g_steer;
    g_relative = i_g_release || g_acquire;
    g_fine = i_mode.dfe_gear == 2'd3 && !i_g_release && !i_g_steer;
    upd_base    = i_err_valid && !quiet && !i_freeze && !i_snap_hold && !(i_mode.burst_arm && i_err_large);
    upd_release = i_err_valid && !quiet && !i_snap_hold && g_relative && !i_err_outside;
    upd_steer = i_err_valid && !quiet && !i_snap_hold && i_g_steer;
    upd_g = (upd_base && !g_relative) || upd_release || upd_steer;
  end

  // PASS REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec        <= 1'b0;
      o_clear      <= 1'b0;
      o_upd_ffe    <= 1'b0;
      o_upd_fbf    <= 1'b0;
      o_upd_g      <= 1'b0;
      o_g_relative <= 1'b0;
      o_g_floor    <= 1'b0;
      o_g_steer    <= 1'b0;
      o_g_steer_up <= 1'b0;
      o_err_neg    <= 1'b0;
      o_err_zero   <= 1'b0;
      o_leak       <= 1'b0;
      o_leak_shift <= '0;
      o_mu_ffe     <= '0;
      o_mu_cm1     <= '0;
      o_mu_fbf     <= '0;
      o_mu_g       <= '0;
      o_data_ok    <= 1'b0;
      o_regr_idx   <= '0;
    end else if (i_res_valid) begin
      o_dec        <= fill_r == FILL_W'(FFE_TAPS - 1);
      o_clear      <= quiet;
      o_upd_ffe    <= upd_base && !i_g_steer && i_mode.ffe_adapt;
      o_upd_fbf    <= upd_base && !i_g_steer && i_mode.fbf_adapt;
      o_upd_g      <= upd_g && i_mode.g_adapt;
      o_g_relative <= g_relative || i_g_steer || g_fine;
      o_g_floor    <= g_acquire;
      o_g_steer    <= i_g_steer;
      o_g_steer_up <= i_g_steer_up;
      o_err_neg    <= i_err < 0;
      o_err_zero   <= i_err == '0;
      o_leak       <= leak_nxt;
      o_leak_shift <= i_cfg.dfe.leak_shift;
      o_mu_ffe     <= shift_clamp(mu_ffe_sum);
      o_mu_cm1     <= mu_ffe_nxt;
      o_mu_fbf     <= shift_clamp(mu_fbf_sum);
      if (g_relative || i_g_steer) begin
        o_mu_g <= '0;
      end else begin
        case (i_mode.dfe_gear)
          2'd0:    o_mu_g <= i_cfg.dfe.g_mu_shift_0;
          2'd1:    o_mu_g <= i_cfg.dfe.g_mu_shift_1;
          2'd2:    o_mu_g <= i_cfg.dfe.g_mu_shift_2;
          default: o_mu_g <= i_cfg.dfe.g_mu_shift_3;
        endcase
      end
      o_data_ok  <= (i_mode.phase == PHASE_3B) || (i_mode.phase == PHASE_4);
      o_regr_idx <= i_cursor_idx;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Only a data-mode pass at gear 3 keeps the settle shift
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && (quiet || (upd_base && !settle_pass)) |=> settle_r == '0);

  // A released or acquisition pass skips a decision beyond the grid
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && g_relative && !i_g_steer && i_err_outside |=> !o_upd_g);
`endif

endmodule
