// Proof harness of the activation sequencer, seen from its ports with free inputs.
module gdf_seq_harness
  import gdf_pkg::*;
#(
    parameter int MIN_GAP = 2  // cycles between receive ticks
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,

    input logic i_rx_valid,
    input idx_t i_rx_idx,

    input logic                i_rx_bits_valid,
    input logic [BITS_MAX-1:0] i_rx_bits,
    input idx_t                i_rx_bits_idx,

    input logic i_echo_conv,
    input logic i_margin_ok,
    input logic i_margin_entry,
    input logic i_los,
    input logic i_burst_limit,
    input logic i_realign_overrun,
    input logic i_tx_data_active,
    input logic i_tx_drained,
    input logic i_beta_settled,
    input logic i_dither_done,
    input logic [FREQ_W-1:0] i_freq,

    input logic i_retrain_cmd,
    input logic i_apply,
    input logic i_const_apply
);

  localparam int GAP_W = $clog2(MIN_GAP + 1);

  mode_t  mode;
  logic   unused_slice_switch;
  idx_t   unused_slice_switch_idx;
  logic   data_mode;
  cause_e cause;
  logic   retrain_evt;
  logic   data_up_evt;

  gdf_seq u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_rx_valid        (i_rx_valid),
      .i_rx_idx          (i_rx_idx),
      .i_rx_bits_valid   (i_rx_bits_valid),
      .i_rx_bits         (i_rx_bits),
      .i_rx_bits_idx     (i_rx_bits_idx),
      .i_echo_conv       (i_echo_conv),
      .i_margin_ok       (i_margin_ok),
      .i_margin_entry    (i_margin_entry),
      .i_los             (i_los),
      .i_burst_limit     (i_burst_limit),
      .i_realign_overrun (i_realign_overrun),
      .i_tx_data_active  (i_tx_data_active),
      .i_tx_drained      (i_tx_drained),
      .i_beta_settled    (i_beta_settled),
      .i_dither_done     (i_dither_done),
      .i_freq            (i_freq),
      .i_retrain_cmd     (i_retrain_cmd),
      .i_apply           (i_apply),
      .i_const_apply     (i_const_apply),
      .o_mode            (mode),
      .o_slice_switch    (unused_slice_switch),
      .o_slice_switch_idx(unused_slice_switch_idx),
      .o_data_mode       (data_mode),
      .o_cause           (cause),
      .o_retrain_evt     (retrain_evt),
      .o_data_up_evt     (data_up_evt)
  );

  // ENVIRONMENT
  // The solver starts from any state, so the first cycle is held in reset.
  logic started_r = 1'b0;
  logic [GAP_W-1:0] since_rx_r;  // cycles since the last receive tick, saturating
  cfg_t cfg_past_r;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    cfg_past_r <= i_cfg;
    if (!i_rst_n) begin
      since_rx_r <= GAP_W'(MIN_GAP);
    end else if (i_rx_valid) begin
      since_rx_r <= '0;
    end else if (since_rx_r != GAP_W'(MIN_GAP)) begin
      since_rx_r <= since_rx_r + 1'b1;
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_rx_valid || (since_rx_r >= GAP_W'(MIN_GAP - 1)));
  end

  // PORT HISTORY
  logic  live_r;  // out of reset in the previous cycle
  logic  tick_r;  // i_rx_valid one cycle back
  logic  tick_past_r;  // i_rx_valid two cycles back
  logic  flags_r;  // both flags at the i_rx_valid one cycle back
  logic  flags_past_r;
  mode_t mode_past_r;
  logic  data_mode_past_r;
  logic  cfg_held_r;
  logic  cfg_held;  // timer settings unchanged since reset
  logic  los_r;
  logic  los_past_r;  // i_los two cycles back, at the tick that decided the mode

  assign cfg_held = cfg_held_r && (!live_r || (i_cfg.seq == cfg_past_r.seq));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r           <= 1'b0;
      tick_r           <= 1'b0;
      tick_past_r      <= 1'b0;
      flags_r          <= 1'b0;
      flags_past_r     <= 1'b0;
      mode_past_r      <= '0;
      data_mode_past_r <= 1'b0;
      cfg_held_r       <= 1'b1;
      los_r            <= 1'b0;
      los_past_r       <= 1'b0;
    end else begin
      live_r           <= 1'b1;
      tick_r           <= i_rx_valid;
      tick_past_r      <= tick_r;
      flags_r          <= i_rx_valid && i_echo_conv && i_margin_ok;
      flags_past_r     <= flags_r;
      mode_past_r      <= mode;
      data_mode_past_r <= data_mode;
      cfg_held_r       <= cfg_held;
      los_r            <= i_los;
      los_past_r       <= los_r;
    end
  end

  // PHASE COUNT
  // Ticks since the phase was entered, counted from the ports. A change of phase or a
  // retrain event shows the entry one cycle after the deciding tick. A slave's phase 1 counts
  // again from every tick that leaves its stage in WAIT, where no AGC field is set.
  logic [TIMER_W-1:0] count_r;
  logic [TIMER_W-1:0] count;
  logic entered;
  logic phase_changed;
  logic slave_waits;

  assign phase_changed = (mode.phase != mode_past_r.phase);
  assign slave_waits = (mode.phase == PHASE_1) && !mode.master && !mode.agc_acquire && !mode.norm_latch &&
      !mode.agc_track;
  assign entered = retrain_evt || phase_changed || slave_waits;

  always_comb begin
    count = count_r;
    if (live_r && tick_past_r) begin
      if (entered) begin
        count = '0;
      end else if (count_r != '1) begin
        count = count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count;
    end
  end

  // Each timed phase ends at the tick that finds its count at the limit. A master's 3A runs
  // p3a_time + 1 symbols and then a dither stage of at most p3b_limit + 1.
  logic [TIMER_W:0] limit;
  logic [TIMER_W:0] quiet_hold;  // longest quiet state of a master that hears the slave
  logic timed;
  logic [TIMER_W:0] dither_phase_count;  // phase count that the dither stage count implies

  assign dither_phase_count = (TIMER_W + 1)'(u_seq.u_timers.ra_cnt_r) +
      (TIMER_W + 1)'(i_cfg.seq.p3a_time) + 1'b1;

  assign quiet_hold = (TIMER_W + 1)'(i_cfg.seq.quiet_time) + (TIMER_W + 1)'(i_cfg.seq.p2_limit);

  always_comb begin
    timed = 1'b1;
    unique case (mode.phase)
      PHASE_QUIET: limit = quiet_hold;
      PHASE_1:     limit = (TIMER_W + 1)'(mode.master ? i_cfg.seq.p1_time : i_cfg.seq.p1_limit);
      PHASE_2:     limit = (TIMER_W + 1)'(i_cfg.seq.p2_limit);
      PHASE_3A:
      limit = u_seq.dither_r ? (TIMER_W + 1)'(i_cfg.seq.p3a_time) + (TIMER_W + 1)'(i_cfg.seq.p3b_limit) + 1'b1 :
          (TIMER_W + 1)'(i_cfg.seq.p3a_time);
      PHASE_3B:    limit = (TIMER_W + 1)'(i_cfg.seq.p3b_limit);
      default: begin
        limit = '1;
        timed = 1'b0;
      end
    endcase
  end

  // Allowed phase order: forward by one, or back to quiet.
  logic [2:0] phase_next;

  always_comb begin
    unique case (mode_past_r.phase)
      PHASE_QUIET: phase_next = PHASE_1;
      PHASE_1:     phase_next = PHASE_2;
      PHASE_2:     phase_next = PHASE_3A;
      PHASE_3A:    phase_next = PHASE_3B;
      PHASE_3B:    phase_next = PHASE_4;
      default:     phase_next = PHASE_QUIET;
    endcase
  end

  // HANDOVER HELPERS
  logic handed_past_r;
  logic steady_past_r;  // handover allowed at the previous cycle
  logic receive_alone_handed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handed_past_r <= 1'b0;
      steady_past_r <= 1'b0;
    end else begin
      handed_past_r <= u_seq.u_stages.handed_r;
      steady_past_r <= u_seq.u_stages.handed_r ||
          (u_seq.u_timers.handover_r && (u_seq.u_stages.steady_r || u_seq.u_timers.handover_limit_r));
    end
  end

  assign receive_alone_handed = mode.ffe_adapt && (mode.ted_sel != TED_MM_X) &&
      (mode.master ? (mode.phase == PHASE_2) : (mode.phase <= PHASE_1));

  // CONSTELLATION APPLY
  // Pulses are held until a tick takes them, and the tick's outcome shows one cycle later. Only
  // a constellation apply made with o_data_mode high drains, as in the stream, and any other
  // apply held with it retrains at once.
  logic       apply_held_r;  // apply that keeps the constellation
  logic       const_held_r;  // constellation apply made outside data mode
  logic       const_data_held_r;  // constellation apply made in data mode
  logic       applied;  // some apply held
  logic       drain_apply;  // the drain alone taken in phase 4
  logic       drain_taken_r;  // the last tick took a constellation apply in phase 4
  logic       retrain_taken_r;  // the last tick took any other apply
  logic       drained_r;
  logic       drained_past_r;  // i_tx_drained at the i_rx_valid of the last tick
  logic       drain_wait_r;  // constellation apply in phase 4 taken, no retrain since
  logic [6:0] drain_ticks_r;  // ticks after the one that took it
  logic       drain_due;  // the last tick had to retrain on the drain

  assign applied = apply_held_r || const_held_r || const_data_held_r;
  assign drain_apply = const_data_held_r && (mode.phase == PHASE_4) && !apply_held_r && !const_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_held_r      <= 1'b0;
      const_held_r      <= 1'b0;
      const_data_held_r <= 1'b0;
      drain_taken_r     <= 1'b0;
      retrain_taken_r   <= 1'b0;
      drained_r         <= 1'b0;
      drained_past_r    <= 1'b0;
      drain_wait_r      <= 1'b0;
      drain_ticks_r     <= '0;
    end else begin
      apply_held_r      <= (apply_held_r && !tick_r) || (i_apply && !i_const_apply);
      const_held_r      <= (const_held_r && !tick_r) || (i_const_apply && !data_mode);
      const_data_held_r <= (const_data_held_r && !tick_r) || (i_const_apply && data_mode);
      drain_taken_r     <= tick_r && drain_apply;
      retrain_taken_r   <= tick_r && applied && !drain_apply;
      drained_r         <= i_tx_drained;
      drained_past_r    <= drained_r;

      if (tick_past_r) begin
        if (retrain_evt) begin
          drain_wait_r  <= 1'b0;
          drain_ticks_r <= '0;
        end else if (drain_wait_r) begin
          drain_ticks_r <= (drain_ticks_r == '1) ? drain_ticks_r : drain_ticks_r + 1'b1;
        end else if (drain_taken_r) begin
          drain_wait_r  <= 1'b1;
          drain_ticks_r <= '0;
        end
      end
    end
  end

  assign drain_due = tick_past_r && drain_wait_r &&
      (drained_past_r || (drain_ticks_r >= 7'(SEQ_DRAIN_LIMIT)));

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (i_rst_n && live_r) begin
      // Data mode only with both flags at the deciding tick
      assert (!(data_mode && !data_mode_past_r) || (tick_past_r && flags_past_r));
      assert (data_mode == (mode.phase == PHASE_4));

      // Mode vector written at receive ticks only
      assert ((mode == mode_past_r) || tick_past_r);
      assert (!retrain_evt || tick_past_r);
      assert (!data_up_evt || tick_past_r);

      // Retrain always through the quiet state
      assert (!phase_changed || (mode.phase == PHASE_QUIET) || (mode.phase == phase_next));
      assert (!retrain_evt || (mode.phase == PHASE_QUIET));
      assert (!retrain_evt || (cause != CAUSE_NONE));
      assert (mode.phase <= PHASE_4);
      assert (!(phase_changed && (mode_past_r.phase == PHASE_QUIET) && cfg_held) ||
              (count_r >= i_cfg.seq.quiet_time));
      assert (!(phase_changed && (mode_past_r.phase == PHASE_QUIET) && mode_past_r.master && cfg_held) ||
              los_past_r || (count_r == '1) || ((TIMER_W + 1)'(count_r) >= quiet_hold));
      assert (!(phase_changed && (mode_past_r.phase == PHASE_QUIET) && !mode_past_r.master && cfg_held) ||
              (count_r >= i_cfg.seq.quiet_time));
      assert (!(retrain_evt && (cause == CAUSE_LOS) && (mode_past_r.phase == PHASE_2)) ||
              (mode_past_r.master && los_past_r));

      // Phase count bounded by the phase timer
      assert (count == u_seq.u_timers.cnt_r);
      assert (!(cfg_held && timed) || ((TIMER_W + 1)'(count) <= limit));
      assert (!(cfg_held && u_seq.dither_r) || (u_seq.u_timers.ra_cnt_r <= i_cfg.seq.p3b_limit));
      assert (!(cfg_held && u_seq.dither_r) || (count == '1) ||
              ((TIMER_W + 1)'(count) == dither_phase_count));
      assert (!mode.tloop_dither || (mode.master && (mode.phase == PHASE_3A)));
      assert (!mode.tloop_dither || u_seq.dither_r);
      assert (!u_seq.dither_r || (mode.master && (mode.phase == PHASE_3A) && mode.ec_step_en));
      assert ((mode.phase != PHASE_3A) || (2'(u_seq.u_stages.ra_r) == 2'd0));
      assert (mode.master == u_seq.role_r);
      assert (!mode.ec_step_en || mode.master);

      // Master's equalizer in 3A adapts exactly in the dither stage, with the loop off
      assert (!(mode.master && (mode.phase == PHASE_3A)) ||
              ((mode.ffe_adapt == mode.ec_step_en) && (mode.fbf_adapt == mode.ec_step_en) &&
               (mode.g_adapt == mode.ec_step_en) && !mode.tloop_enable));

      // Constellation apply in data mode taken in phase 4 drains first and retrains at the first
      // drained tick or the 65th, and any other apply retrains at once. The last five tie the
      // model to the sequencer's own state, which the induction needs.
      assert (!(retrain_evt && (cause == CAUSE_APPLY) && !retrain_taken_r &&
                (drain_wait_r || drain_taken_r)) || drain_due);
      assert (!(tick_past_r && (retrain_taken_r || drain_due)) || retrain_evt);
      assert (!drain_wait_r || (mode.phase == PHASE_4) || retrain_evt);
      assert (apply_held_r == u_seq.apply_pend_r);
      assert (const_held_r == u_seq.const_pend_r);
      assert (const_data_held_r == u_seq.const_data_pend_r);
      assert (tick_past_r || (drain_wait_r == u_seq.drain_r));
      assert (tick_past_r || (drain_ticks_r == u_seq.u_timers.drain_cnt_r));

      // Handover on a steady estimate or at its limit, integrator held from then on
      assert (!(u_seq.u_stages.handed_r && !handed_past_r) || (tick_past_r && steady_past_r));
      assert (!receive_alone_handed || mode.tloop_int_freeze);
    end
  end

  // REACHABILITY
  always_ff @(posedge i_clk) begin
    if (i_rst_n && live_r) begin
      cover (phase_changed && (mode.phase == PHASE_1) && (count_r == 20'd3) && cfg_held);
      cover (phase_changed && (mode.phase == PHASE_2) && mode.master);
      cover (retrain_evt && (mode_past_r.phase == PHASE_2) && (count_r == 20'd2) && cfg_held);
    end
  end

endmodule
