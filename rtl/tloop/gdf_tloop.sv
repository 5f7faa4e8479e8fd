// Timing loop: PI filter, NCO phase register and 1/128 UI step requests with one outstanding.
module gdf_tloop
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t  i_cfg,
    input mode_t i_mode,

    input logic i_rx_valid,
    input logic i_te_valid,
    input te_t  i_te,
    input logic i_freeze,

    output logic o_phase_req,
    output logic o_phase_dir,
    input  logic i_phase_ack,

    output logic               o_step_done,
    output logic               o_dither_done,
    output logic               o_realign,
    output logic               o_realign_dir,
    output logic        [23:0] o_freq,
    output logic signed [15:0] o_phase_count,

    output logic o_sat_int,
    output logic o_sat_out
);

  localparam int LOOP_W = 32;  // proportional term, integrator, loop output
  localparam int TE_ALIGN = 16;  // te enters both paths at bit 16
  localparam int FREQ_EXTRA = 8;  // integrator bits below the phase LSB
  localparam int BOUND_ZEROS = 16;  // freq_limit counts 2^-24 UI a symbol
  localparam int STEP_W = 16;  // count of 1/128 UI steps
  localparam int SUB_W = 25;  // phase bits below one step
  localparam int DB_FRAC = 6;  // dead band in 1/64 step
  localparam int ERR_W = STEP_W + DB_FRAC;
  localparam int INTERVAL_UNIT_W = 7;  // min_step_interval counts 128 updates
  localparam int GAP_W = 8 + INTERVAL_UNIT_W;
  localparam int DITHER_N_W = 9;  // one bit above the setting, which rounds up to even
  localparam int DITHER_W = 16;
  localparam int UI_STEPS = PHASE_STEPS_PER_UI;
  localparam logic signed [LOOP_W-1:0] LOOP_MAX = {1'b0, {(LOOP_W - 1) {1'b1}}};
  localparam logic signed [LOOP_W-1:0] LOOP_MIN = {1'b1, {(LOOP_W - 1) {1'b0}}};

  // GEAR SHIFTS
  logic [SHIFT_W-1:0] kp_shift;
  logic [SHIFT_W-1:0] ki_shift;

  always_comb begin
    unique case (i_mode.tloop_gear)
      2'd0: begin
        kp_shift = i_cfg.tloop.kp_shift_0;
        ki_shift = i_cfg.tloop.ki_shift_0;
      end
      2'd1: begin
        kp_shift = i_cfg.tloop.kp_shift_1;
        ki_shift = i_cfg.tloop.ki_shift_1;
      end
      2'd2: begin
        kp_shift = i_cfg.tloop.kp_shift_2;
        ki_shift = i_cfg.tloop.ki_shift_2;
      end
      default: begin
        kp_shift = i_cfg.tloop.kp_shift_3;
        ki_shift = i_cfg.tloop.ki_shift_3;
      end
    endcase
  end

  // STAGE 1: SCALE THE ERROR
  logic signed [LOOP_W-1:0] te_aligned;
  logic signed [LOOP_W-1:0] s1_prop_r;
  logic signed [LOOP_W-1:0] s1_int_r;
  logic s1_valid_r;
  logic s1_flywheel_r;
  logic s1_hold_r;

  assign te_aligned = LOOP_W'(i_te) <<< TE_ALIGN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r    <= 1'b0;
      s1_prop_r     <= '0;
      s1_int_r      <= '0;
      s1_flywheel_r <= 1'b0;
      s1_hold_r     <= 1'b0;
    end else begin
      s1_valid_r <= i_te_valid && i_mode.tloop_enable && !i_mode.tloop_dither;
      if (i_te_valid) begin
        s1_prop_r     <= te_aligned >>> kp_shift;
        s1_int_r      <= te_aligned >>> ki_shift;
        s1_flywheel_r <= i_mode.tloop_flywheel;
        s1_hold_r     <= i_freeze || i_mode.tloop_int_freeze || i_mode.tloop_flywheel;
      end
    end
  end

  // STAGE 2: INTEGRATOR AND LOOP OUTPUT
  logic signed [LOOP_W-1:0] freq_r;
  logic signed [LOOP_W-1:0] s2_out_r;
  logic s2_valid_r;
  logic sat_int_r;
  logic sat_out_r;

  logic signed [LOOP_W-1:0] freq_phase;
  logic signed [LOOP_W:0] freq_bound;
  logic signed [LOOP_W:0] int_sum;
  logic signed [LOOP_W:0] out_sum;
  logic signed [LOOP_W-1:0] int_sat;
  logic signed [LOOP_W-1:0] out_sat;
  logic int_clamp;
  logic out_clamp;

  assign freq_phase = freq_r >>> FREQ_EXTRA;
  assign freq_bound = (LOOP_W + 1)'({i_cfg.tloop.freq_limit, BOUND_ZEROS'(0)});
  assign int_sum = (LOOP_W + 1)'(freq_r) + (LOOP_W + 1)'(s1_int_r);
  assign out_sum = (LOOP_W + 1)'(s1_prop_r) + (LOOP_W + 1)'(freq_phase);

  // The integrator stops at freq_limit either side of zero, so a detector biased by wrong
  // decisions cannot wind it up to thousands of ppm.
  assign int_clamp = (int_sum > freq_bound) || (int_sum < -freq_bound);
  assign int_sat = !int_clamp ? int_sum[LOOP_W-1:0] :
      (int_sum[LOOP_W] ? -freq_bound[LOOP_W-1:0] : freq_bound[LOOP_W-1:0]);

  // A 33-bit sum of two 32-bit values overflows exactly when its top two bits differ.
  assign out_clamp = out_sum[LOOP_W] ^ out_sum[LOOP_W-1];
  assign out_sat = out_clamp ? (out_sum[LOOP_W] ? LOOP_MIN : LOOP_MAX) : out_sum[LOOP_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_r     <= '0;
      s2_out_r   <= '0;
      s2_valid_r <= 1'b0;
      sat_int_r  <= 1'b0;
      sat_out_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      sat_int_r  <= s1_valid_r && !s1_hold_r && int_clamp;
      sat_out_r  <= s1_valid_r && !s1_flywheel_r && out_clamp;
      if (s1_valid_r) begin
        s2_out_r <= s1_flywheel_r ? freq_phase : out_sat;
        if (!s1_hold_r) begin
          freq_r <= int_sat;
        end
      end
    end
  end

  // STAGE 3 AND 4: PHASE REGISTER
  // The 41-bit add is split at the step boundary over two cycles.
  logic [ SUB_W-1:0] phase_sub_r;
  logic [STEP_W-1:0] phase_step_r;
  logic              s3_carry_r;
  logic [STEP_W-1:0] s3_out_high_r;
  logic              s3_valid_r;
  logic              s4_valid_r;

  logic [   SUB_W:0] sub_sum;
  logic [STEP_W-1:0] loop_move;
  logic [STEP_W-1:0] dither_move;

  assign sub_sum   = {1'b0, phase_sub_r} + {1'b0, s2_out_r[SUB_W-1:0]};
  assign loop_move = s3_valid_r ? s3_out_high_r + STEP_W'(s3_carry_r) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_sub_r   <= '0;
      phase_step_r  <= '0;
      s3_carry_r    <= 1'b0;
      s3_out_high_r <= '0;
      s3_valid_r    <= 1'b0;
      s4_valid_r    <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      if (s2_valid_r) begin
        phase_sub_r   <= sub_sum[SUB_W-1:0];
        s3_carry_r    <= sub_sum[SUB_W];
        s3_out_high_r <= STEP_W'(s2_out_r >>> SUB_W);
      end
      phase_step_r <= phase_step_r + loop_move + dither_move;
    end
  end

  // PHASE ERROR AGAINST THE ACKNOWLEDGED COUNT
  logic [STEP_W-1:0] ack_count_r;
  logic signed [ERR_W-1:0] phase_err;

  assign phase_err = {phase_step_r - ack_count_r, phase_sub_r[SUB_W-1-:DB_FRAC]};

  // STEP DECISION
  logic req_r;
  logic dir_r;
  logic tick_seen_r;  // receive tick since the last raise
  logic [GAP_W-1:0] gap_r;  // loop updates since the last raise

  logic [GAP_W-1:0] gap_now;
  logic [GAP_W-1:0] min_gap;
  logic full_duplex;
  logic restrict_steps;  // master in full duplex
  logic [7:0] dead_band;
  logic signed [ERR_W-1:0] up_limit;
  logic signed [ERR_W-1:0] down_limit;
  logic want_up;
  logic want_down;
  logic interval_ok;
  logic loop_raise;
  logic raise;
  logic dither;
  logic dither_raise;
  logic dither_up;
  logic ack;

  assign gap_now = (gap_r == '1) ? gap_r : gap_r + 1'b1;
  assign full_duplex = (i_mode.phase == PHASE_3A) || (i_mode.phase == PHASE_3B) ||
      (i_mode.phase == PHASE_4);
  assign restrict_steps = i_mode.master && full_duplex;
  assign dead_band = restrict_steps ? i_cfg.tloop.dead_band : '0;
  assign min_gap = {i_cfg.tloop.min_step_interval, INTERVAL_UNIT_W'(0)};
  assign up_limit = ERR_W'(1 << DB_FRAC) + ERR_W'(dead_band);
  assign down_limit = -ERR_W'(dead_band);
  assign want_up = (phase_err >= up_limit);
  assign want_down = (phase_err < down_limit);
  assign interval_ok = !restrict_steps || (gap_now >= min_gap);
  assign loop_raise = s4_valid_r && (want_up || want_down) && !req_r && tick_seen_r && interval_ok &&
      !dither;
  assign raise = loop_raise || dither_raise;

  // DITHER
  logic [DITHER_N_W-1:0] dither_count_r;  // dither steps raised
  logic [DITHER_W-1:0] dither_wait_r;  // receive symbols since the last ack, saturating
  logic dither_done_r;
  logic [DITHER_N_W-1:0] dither_steps;

  // An odd count is rounded up, so the dither always ends where it started and a setting of
  // one still teaches the step taps.
  assign dither_steps = DITHER_N_W'(i_cfg.tloop.dither_steps) + DITHER_N_W'(i_cfg.tloop.dither_steps[0]);
  assign dither = i_mode.tloop_dither;
  assign dither_up = !dither_count_r[0];
  assign dither_raise = dither && (dither_count_r < dither_steps) &&
      (dither_wait_r >= i_cfg.tloop.dither_interval) && !req_r && tick_seen_r;
  assign dither_move = !dither_raise ? '0 : (dither_up ? STEP_W'(1) : '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dither_count_r <= '0;
      dither_wait_r  <= '1;
      dither_done_r  <= 1'b0;
    end else begin
      dither_done_r <= dither && (dither_count_r >= dither_steps) && !req_r &&
          (dither_wait_r >= i_cfg.tloop.dither_interval);
      if (!dither) begin
        dither_count_r <= '0;
        dither_wait_r  <= '1;
      end else begin
        if (dither_raise) begin
          dither_count_r <= dither_count_r + 1'b1;
        end
        if (ack) begin
          dither_wait_r <= '0;
        end else if (i_rx_valid && (dither_wait_r != '1)) begin
          dither_wait_r <= dither_wait_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r       <= 1'b0;
      dir_r       <= 1'b0;
      tick_seen_r <= 1'b0;
      gap_r       <= '0;
    end else begin
      if (raise) begin
        req_r <= 1'b1;
        dir_r <= dither_raise ? dither_up : want_up;
      end else if (i_phase_ack) begin
        req_r <= 1'b0;
      end

      if (raise) begin
        tick_seen_r <= 1'b0;
      end else if (i_rx_valid) begin
        tick_seen_r <= 1'b1;
      end

      if (raise) begin
        gap_r <= '0;
      end else if (s4_valid_r) begin
        gap_r <= gap_now;
      end
    end
  end

  // ACKNOWLEDGED STEPS AND UI WRAPS
  logic [STEP_W-1:0] realign_base_r;
  logic step_done_r;
  logic realign_r;
  logic realign_dir_r;

  logic [STEP_W-1:0] ack_count_nxt;
  logic signed [STEP_W-1:0] ui_moved;
  logic wrap_up;
  logic wrap_down;

  assign ack = i_phase_ack && req_r;
  assign ack_count_nxt = dir_r ? ack_count_r + 1'b1 : ack_count_r - 1'b1;
  assign ui_moved = ack_count_nxt - realign_base_r;
  assign wrap_up = (ui_moved == STEP_W'(UI_STEPS));
  assign wrap_down = (ui_moved == -STEP_W'(UI_STEPS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_count_r    <= '0;
      realign_base_r <= '0;
      step_done_r    <= 1'b0;
      realign_r      <= 1'b0;
      realign_dir_r  <= 1'b0;
    end else begin
      step_done_r <= ack;
      realign_r   <= 1'b0;
      if (ack) begin
        ack_count_r <= ack_count_nxt;
      end
      if (i_mode.phase == PHASE_QUIET) begin
        realign_base_r <= ack ? ack_count_nxt : ack_count_r;
      end else if (ack && (wrap_up || wrap_down)) begin
        realign_base_r <= wrap_up ? realign_base_r + STEP_W'(UI_STEPS) :
            realign_base_r - STEP_W'(UI_STEPS);
        if (i_mode.master) begin
          realign_r     <= 1'b1;
          realign_dir_r <= wrap_up;
        end
      end
    end
  end

  // OUTPUTS
  // Gate the request with the reset, because req_r clears only at the end of the first reset cycle.
  assign o_phase_req   = req_r && i_rst_n;
  assign o_phase_dir   = dir_r;
  assign o_step_done   = step_done_r;
  assign o_dither_done = dither_done_r;
  assign o_realign     = realign_r;
  assign o_realign_dir = realign_dir_r;
  assign o_freq        = freq_r[LOOP_W-1-:24];
  assign o_phase_count = ack_count_r;
  assign o_sat_int     = sat_int_r;
  assign o_sat_out     = sat_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Formal helpers
  logic tick_seen_past_r;  // a receive tick since the last raise, one cycle late
  logic req_past_r;
  logic dir_past_r;
  logic ack_past_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_seen_past_r <= 1'b0;
      req_past_r       <= 1'b0;
      dir_past_r       <= 1'b0;
      ack_past_r       <= 1'b0;
    end else begin
      tick_seen_past_r <= tick_seen_r;
      req_past_r       <= o_phase_req;
      dir_past_r       <= o_phase_dir;
      ack_past_r       <= i_phase_ack;
    end
  end

  // Yosys proves only the one-expression forms below, so the concurrent forms are left out there.
`ifndef FORMAL
  // Request withdrawn in reset
  assert property (@(posedge i_clk) !i_rst_n |-> !o_phase_req)
  else $error("gdf_tloop: request high in reset");

  // Phase handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_phase_req && !i_phase_ack) |=> o_phase_req)
  else $error("gdf_tloop: request dropped before its ack");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_phase_req && !i_phase_ack) |=> $stable(
      o_phase_dir
  ))
  else $error("gdf_tloop: direction changed while requested");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_phase_req && i_phase_ack) |=> !o_phase_req)
  else $error("gdf_tloop: request held after its ack");

  // One step per receive symbol: a new request needs a receive tick since the last one.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_phase_req) |-> tick_seen_past_r)
  else $error("gdf_tloop: two requests in one receive symbol");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_done |-> $past(o_phase_req))
  else $error("gdf_tloop: step counted without a request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_realign |-> (o_step_done && i_mode.master))
  else $error("gdf_tloop: realign without a master step");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_phase_req && i_phase_ack) |=>
      (o_phase_count == $past(
      o_phase_count
  ) + ($past(
      o_phase_dir
  ) ? 16'sd1 : -16'sd1)))
  else $error("gdf_tloop: acknowledged step not one count in the requested direction");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_phase_req && i_phase_ack) |=> $stable(
      o_phase_count
  ))
  else $error("gdf_tloop: phase count moved without an ack");
`endif

  // One-expression forms for the formal proof
  always_ff @(posedge i_clk) begin
    assert (i_rst_n || !o_phase_req);
    if (i_rst_n) begin
      assert (!(req_past_r && !ack_past_r) || o_phase_req);
      assert (!(req_past_r && !ack_past_r) || (o_phase_dir == dir_past_r));
      assert (!(o_phase_req && !req_past_r) || tick_seen_past_r);
    end
  end
`endif

endmodule
