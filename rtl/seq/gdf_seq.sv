// Activation sequencer: phases, timers, in-band switch to data, retrain and the mode vector.
module gdf_seq
  import gdf_pkg::*;
#(
    parameter int OPEN_LIMIT = SEQ_OPEN_LIMIT,
    parameter int READY_HOLD = SEQ_READY_HOLD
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
    input logic i_const_apply,

    output mode_t  o_mode,
    output logic   o_slice_switch,
    output idx_t   o_slice_switch_idx,
    output logic   o_data_mode,
    output cause_e o_cause,
    output logic   o_retrain_evt,
    output logic   o_data_up_evt
);

  localparam logic [GEAR_W-1:0] GEAR_TRACK = '1;

  // INPUT STAGE
  // Every input is registered, so the tick is decided one cycle after i_rx_valid from the
  // levels of the i_rx_valid cycle.
  logic tick;
  logic los_r;
  logic echo_conv_r;
  logic margin_ok_r;
  logic margin_entry_r;
  logic tx_active_r;
  logic tx_drained_r;
  logic beta_settled_r;
  logic dither_done_r;
  logic signed [FREQ_W-1:0] freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick           <= 1'b0;
      los_r          <= 1'b0;
      echo_conv_r    <= 1'b0;
      margin_ok_r    <= 1'b0;
      margin_entry_r <= 1'b0;
      tx_active_r    <= 1'b0;
      tx_drained_r   <= 1'b0;
      beta_settled_r <= 1'b0;
      dither_done_r  <= 1'b0;
      freq_r         <= '0;
    end else begin
      tick           <= i_rx_valid;
      los_r          <= i_los;
      echo_conv_r    <= i_echo_conv;
      margin_ok_r    <= i_margin_ok;
      margin_entry_r <= i_margin_entry;
      tx_active_r    <= i_tx_data_active;
      tx_drained_r   <= i_tx_drained;
      beta_settled_r <= i_beta_settled;
      dither_done_r  <= i_dither_done;
      freq_r         <= i_freq;
    end
  end

  // STATE
  phase_e phase_r;
  logic   role_r;  // 1: master
  logic   dither_r;  // master 3A, dither stage
  logic   ec_done_r;  // slave phase 2, own canceller converged, return detection armed
  cause_e cause_r;
  logic   data_mode_r;
  logic   retrain_evt_r;
  logic   data_up_evt_r;
  mode_t  mode_r;

  // PENDING PULSES
  logic   sw_pend_r;
  logic   apply_pend_r;  // apply that keeps the constellation
  logic   const_pend_r;  // constellation apply made outside data mode
  logic   const_data_pend_r;  // constellation apply made in data mode
  logic   realign_pend_r;
  logic   burst_pend_r;

  logic   sw_now;
  logic   apply_now;
  logic   const_now;
  logic   const_data_now;
  logic   realign_now;
  logic   burst_now;

  assign sw_now         = sw_pend_r;
  assign apply_now      = apply_pend_r;
  assign const_now      = const_pend_r;
  assign const_data_now = const_data_pend_r;
  assign realign_now    = realign_pend_r;
  assign burst_now      = burst_pend_r;

  // A pulse in the cycle of i_rx_valid is taken at that tick, and one in the tick cycle at the next.
  // The register file pulses i_apply with every constellation apply, so the applies are held
  // apart by kind. A constellation apply drains only if o_data_mode was high in its own cycle,
  // the sample gdf_stream takes, because an apply in the cycle of the tick that enters phase 4 is
  // flushed there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_pend_r         <= 1'b0;
      apply_pend_r      <= 1'b0;
      const_pend_r      <= 1'b0;
      const_data_pend_r <= 1'b0;
      realign_pend_r    <= 1'b0;
      burst_pend_r      <= 1'b0;
    end else begin
      sw_pend_r         <= (sw_pend_r && !tick) || i_retrain_cmd;
      apply_pend_r      <= (apply_pend_r && !tick) || (i_apply && !i_const_apply);
      const_pend_r      <= (const_pend_r && !tick) || (i_const_apply && !data_mode_r);
      const_data_pend_r <= (const_data_pend_r && !tick) || (i_const_apply && data_mode_r);
      realign_pend_r    <= (realign_pend_r && !tick) || i_realign_overrun;
      burst_pend_r      <= (burst_pend_r && !tick) || i_burst_limit;
    end
  end

  // TIMERS
  logic phase_entry;
  logic ra_entry;
  logic retrain;
  logic margin_low;
  logic drain_start;
  logic quiet_done_r;
  logic quiet_hold_limit_r;
  logic wait_limit_r;
  logic count_clear;
  logic p1_done_r;
  logic p1_limit_r;
  logic p2_limit_r;
  logic p3a_done_r;
  logic p3b_limit_r;
  logic handover_r;
  logic handover_limit_r;
  logic dither_limit_r;
  logic dither_lead_r;
  logic agc_done_r;
  logic ra_agc_done_r;
  logic [GEAR_W-1:0] gear_phase;
  logic [GEAR_W-1:0] gear_ra;
  logic margin_done_r;
  logic drain_r;
  logic drain_done_r;

  gdf_seq_timers u_timers (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_tick            (tick),
      .i_retrain         (retrain),
      .i_phase_entry     (phase_entry),
      .i_count_clear     (count_clear),
      .i_stage_entry     (ra_entry),
      .i_margin_low      (margin_low),
      .i_drain_start     (drain_start),
      .o_quiet_done      (quiet_done_r),
      .o_quiet_hold_limit(quiet_hold_limit_r),
      .o_wait_limit      (wait_limit_r),
      .o_p1_done         (p1_done_r),
      .o_p1_limit        (p1_limit_r),
      .o_p2_limit        (p2_limit_r),
      .o_p3a_done        (p3a_done_r),
      .o_p3b_limit       (p3b_limit_r),
      .o_handover        (handover_r),
      .o_handover_limit  (handover_limit_r),
      .o_dither_limit    (dither_limit_r),
      .o_dither_lead     (dither_lead_r),
      .o_agc_done        (agc_done_r),
      .o_stage_agc_done  (ra_agc_done_r),
      .o_gear_phase      (gear_phase),
      .o_gear_stage      (gear_ra),
      .o_margin_done     (margin_done_r),
      .o_drain           (drain_r),
      .o_drain_done      (drain_done_r)
  );

  // PATTERNS AND READY EXCHANGE
  logic   det_clear;
  logic   own_ready;
  logic   own_ready_entry;
  logic   ecc_seen_r;
  logic   ret_seen_r;
  logic   ready_word;
  logic   marker_decide;
  logic   marker_sent_r;
  logic   tx_data_nxt;
  logic   rx_switched_r;
  logic   rx_invert_nxt;
  logic   marker_seen_r;
  logic   marker_missed;
  phase_e phase_nxt;

  gdf_seq_ready #(
      .OPEN_LIMIT(OPEN_LIMIT),
      .READY_HOLD(READY_HOLD)
  ) u_ready (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_tick         (tick),
      .i_clear        (det_clear),
      .i_phase        (phase_r),
      .i_phase_nxt    (phase_nxt),
      .i_role         (role_r),
      .i_ec_done      (ec_done_r),
      .i_retrain      (retrain),
      .i_phase_entry  (phase_entry),
      .i_own_ready    (own_ready_entry),
      .i_tx_active    (tx_active_r),
      .i_bit_valid    (i_rx_bits_valid),
      .i_bit          (i_rx_bits[0]),
      .i_bit_idx      (i_rx_bits_idx),
      .o_ecc_seen     (ecc_seen_r),
      .o_ret_seen     (ret_seen_r),
      .o_ready_word   (ready_word),
      .o_marker_decide(marker_decide),
      .o_marker_sent  (marker_sent_r),
      .o_tx_data_nxt  (tx_data_nxt),
      .o_rx_switched  (rx_switched_r),
      .o_rx_invert_nxt(rx_invert_nxt),
      .o_marker_seen  (marker_seen_r),
      .o_marker_missed(marker_missed),
      .o_slice_switch (o_slice_switch),
      .o_switch_idx   (o_slice_switch_idx)
  );

  // RETRAIN CAUSE
  logic   timeout;
  logic   los_applies;
  logic   master_unheard;
  logic   ra_wait;
  logic   ra_wait_nxt;
  logic   const_drain;
  cause_e cause_sel;

  // The ready word and the marker read the entry flag, and phase 4 reads the margin flag.
  assign own_ready = echo_conv_r && margin_ok_r;
  assign own_ready_entry = echo_conv_r && margin_entry_r;
  assign timeout = ((phase_r == PHASE_1) && !role_r && p1_limit_r) ||
      ((phase_r == PHASE_2) && p2_limit_r) || ((phase_r == PHASE_3A) && dither_r && dither_limit_r) ||
      ((phase_r == PHASE_3B) && p3b_limit_r);
  assign los_applies = (phase_r == PHASE_3A) || (phase_r == PHASE_3B) || (phase_r == PHASE_4);
  // The slave sends from the master's silence on, so a master that hears nothing in phase 2 for
  // a quiet time has lost it and starts again instead of waiting out p2_limit.
  assign master_unheard = role_r && (phase_r == PHASE_2) && ra_wait && wait_limit_r;
  assign const_drain = const_data_now && (phase_r == PHASE_4);

  always_comb begin
    cause_sel = CAUSE_NONE;
    if (sw_now) begin
      cause_sel = CAUSE_SOFTWARE;
    end else if (apply_now || const_now || (const_data_now && !const_drain)) begin
      cause_sel = CAUSE_APPLY;
    end else if (drain_r && (tx_drained_r || drain_done_r)) begin
      cause_sel = CAUSE_APPLY;
    end else if (realign_now && (phase_r != PHASE_QUIET)) begin
      cause_sel = CAUSE_REALIGN;
    end else if (burst_now && mode_r.burst_arm) begin
      cause_sel = CAUSE_BURST;
    end else if (los_r && (los_applies || master_unheard)) begin
      cause_sel = CAUSE_LOS;
    end else if ((phase_r == PHASE_4) && !margin_ok_r && margin_done_r) begin
      cause_sel = CAUSE_MARGIN;
    end else if (marker_missed) begin
      cause_sel = CAUSE_MISSED_MARKER;
    end else if (timeout) begin
      cause_sel = CAUSE_TIMEOUT;
    end
  end

  assign retrain = (cause_sel != CAUSE_NONE);

  // RECEIVE-ALONE STAGES
  logic role_nxt;
  logic dither_nxt;
  logic ra_adapt;
  logic ra_acquire_nxt;
  logic ra_latch_nxt;
  logic ra_adapt_nxt;
  logic handover_due;
  logic settled;
  logic slave_p1_exit;

  gdf_seq_stages u_stages (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_tick          (tick),
      .i_phase         (phase_r),
      .i_phase_nxt     (phase_nxt),
      .i_role          (role_r),
      .i_role_nxt      (role_nxt),
      .i_retrain       (retrain),
      .i_phase_entry   (phase_entry),
      .i_dither_start  (dither_nxt && !dither_r),
      .i_los           (los_r),
      .i_margin_ok     (margin_ok_r),
      .i_beta_settled  (beta_settled_r),
      .i_freq          (freq_r),
      .i_handover      (handover_r),
      .i_handover_limit(handover_limit_r),
      .i_agc_done      (ra_agc_done_r),
      .o_entry         (ra_entry),
      .o_wait          (ra_wait),
      .o_wait_nxt      (ra_wait_nxt),
      .o_adapt         (ra_adapt),
      .o_acquire_nxt   (ra_acquire_nxt),
      .o_latch_nxt     (ra_latch_nxt),
      .o_adapt_nxt     (ra_adapt_nxt),
      .o_handover_due  (handover_due),
      .o_settled       (settled),
      .o_p1_exit       (slave_p1_exit)
  );

  // PHASE TRANSITIONS
  logic arm;  // slave phase 2 sees its canceller converged
  logic data_enter;

  assign arm = !retrain && !role_r && (phase_r == PHASE_2) && !ec_done_r && echo_conv_r;
  assign data_enter = (phase_r == PHASE_3B) && rx_switched_r && tx_active_r && own_ready;

  always_comb begin
    phase_nxt = phase_r;
    if (retrain) begin
      phase_nxt = PHASE_QUIET;
    end else begin
      unique case (phase_r)
        PHASE_QUIET: begin
          // A master waits until the slave has stopped sending, so that its phase 1 finds the
          // slave listening.
          if (quiet_done_r && (!role_r || los_r || quiet_hold_limit_r)) begin
            phase_nxt = PHASE_1;
          end
        end
        PHASE_1: begin
          if (role_r ? p1_done_r : slave_p1_exit) begin
            phase_nxt = PHASE_2;
          end
        end
        PHASE_2: begin
          if (role_r ? (ra_adapt && settled && margin_ok_r && ecc_seen_r) : (ec_done_r && ret_seen_r)) begin
            phase_nxt = PHASE_3A;
          end
        end
        PHASE_3A: begin
          if (role_r ? (dither_r && dither_done_r) : p3a_done_r) begin
            phase_nxt = PHASE_3B;
          end
        end
        PHASE_3B: begin
          if (data_enter) begin
            phase_nxt = PHASE_4;
          end
        end
        default: ;
      endcase
    end
  end

  assign phase_entry = retrain || (phase_nxt != phase_r);
  // A slave's phase 1 counts from the master's signal, so p1_limit never cuts short a master's
  // phase 1 that started late.
  assign count_clear = !retrain && !role_r && (phase_nxt == PHASE_1) && ra_wait_nxt;
  assign role_nxt = (phase_nxt == PHASE_QUIET) ? i_cfg.common.master : role_r;
  assign dither_nxt = !phase_entry && role_r && (phase_r == PHASE_3A) && (dither_r || p3a_done_r);
  assign det_clear = tick && (phase_entry || arm);
  assign margin_low = (phase_nxt == PHASE_4) && !phase_entry && !margin_ok_r;
  assign drain_start = const_drain;

  // MODE VECTOR
  logic [GEAR_W-1:0] master_gear;
  ted_sel_e track_sel;
  mode_t mode_nxt;

  assign track_sel = i_cfg.seq.track_mm_z ? TED_MM_Z : TED_EQ;

  // A master loop held to gear 3 would start after the handover, so 3 acts as 2.
  assign master_gear = (i_cfg.seq.master_loop_gear > GEAR_W'(2)) ? GEAR_W'(2) : i_cfg.seq.master_loop_gear;

  always_comb begin
    mode_nxt            = '0;
    mode_nxt.phase      = phase_nxt;
    mode_nxt.master     = role_nxt;
    mode_nxt.loop_timed = !role_nxt;
    mode_nxt.rx_invert  = rx_invert_nxt;
    mode_nxt.tx_src     = TXSRC_SILENT;
    mode_nxt.tx_pattern = PAT_NOT_READY;
    mode_nxt.ted_sel    = TED_MM_X;

    // Receive-alone stages
    if (role_nxt ? (phase_nxt == PHASE_2) : ((phase_nxt == PHASE_QUIET) || (phase_nxt == PHASE_1))) begin
      mode_nxt.agc_acquire = ra_acquire_nxt;
      mode_nxt.norm_latch  = ra_latch_nxt;
      if (ra_adapt_nxt) begin
        mode_nxt.atten_from_g = (gear_ra >= GEAR_W'(2));
        // The travel to the tracking point is a phase ramp, and the equalizer still moves the
        // detector's zero after it, which the integrator would learn as a frequency. It is
        // held for the rest of the stage.
        if (!ra_entry && handover_due) begin
          mode_nxt.ted_sel          = track_sel;
          mode_nxt.tloop_int_freeze = 1'b1;
        end
        mode_nxt.agc_track    = 1'b1;
        mode_nxt.ffe_adapt    = 1'b1;
        mode_nxt.fbf_adapt    = 1'b1;
        mode_nxt.g_adapt      = 1'b1;
        mode_nxt.dfe_gear     = gear_ra;
        // A master has no frequency to acquire, because the slave transmits on the clock it
        // recovered, so its loop waits for its programmed gear.
        mode_nxt.tloop_enable = !role_nxt || (gear_ra >= master_gear);
        mode_nxt.tloop_gear   = gear_ra;
      end
    end

    unique case (phase_nxt)
      PHASE_1: begin
        if (role_nxt) begin
          mode_nxt.tx_src      = TXSRC_IDLE;
          mode_nxt.ec_enable   = 1'b1;
          mode_nxt.ec_adapt    = 1'b1;
          mode_nxt.ec_gear     = gear_phase;
          mode_nxt.agc_acquire = phase_entry || !agc_done_r;
          mode_nxt.agc_track   = !mode_nxt.agc_acquire;
        end
      end
      PHASE_2: begin
        mode_nxt.ec_enable = 1'b1;
        if (!role_nxt) begin
          mode_nxt.tx_src         = TXSRC_PATTERN;
          mode_nxt.tx_pattern     = (ec_done_r || arm) ? PAT_ECHO_CONV : PAT_NOT_READY;
          mode_nxt.atten_from_g   = 1'b1;
          mode_nxt.ted_sel        = track_sel;
          mode_nxt.ec_adapt       = 1'b1;
          mode_nxt.ec_gear        = gear_phase;
          mode_nxt.agc_track      = 1'b1;
          mode_nxt.dfe_gear       = GEAR_TRACK;
          mode_nxt.tloop_enable   = 1'b1;
          mode_nxt.tloop_flywheel = 1'b1;
          mode_nxt.tloop_gear     = GEAR_TRACK;
        end
      end
      PHASE_3A: begin
        mode_nxt.tx_src       = TXSRC_PATTERN;
        mode_nxt.ec_enable    = 1'b1;
        mode_nxt.ec_adapt     = 1'b1;
        mode_nxt.agc_track    = 1'b1;
        mode_nxt.atten_from_g = 1'b1;
        mode_nxt.ted_sel      = track_sel;
        mode_nxt.dfe_gear     = GEAR_TRACK;
        mode_nxt.tloop_enable = !role_nxt;
        mode_nxt.tloop_gear   = GEAR_TRACK;
        if (role_nxt) begin
          // The step taps learn from the canceller's increments, and its own residual carries
          // the slave's signal above the echo, so the dither stage adapts on the equalizer's
          // error. The equalizer adapts with it to follow the slave's timing, which still
          // settles over the stage, while the loop stays off so that only the dither steps move
          // the phase. The steps wait out the canceller's learning hold, and dither_r keeps them
          // off on the tick that starts the stage, where the lead compare still shows the old
          // stage count.
          mode_nxt.ec_err_dfe       = dither_nxt;
          mode_nxt.ffe_adapt        = dither_nxt;
          mode_nxt.fbf_adapt        = dither_nxt;
          mode_nxt.g_adapt          = dither_nxt;
          mode_nxt.ec_gear          = dither_nxt ? GEAR_TRACK : gear_phase;
          mode_nxt.tloop_int_freeze = 1'b1;
          mode_nxt.tloop_dither     = dither_nxt && dither_r && dither_lead_r;
          mode_nxt.ec_step_en       = dither_nxt;
        end else begin
          mode_nxt.ec_err_dfe = 1'b1;
          mode_nxt.ec_gear    = GEAR_TRACK;
          mode_nxt.ffe_adapt  = 1'b1;
          mode_nxt.fbf_adapt  = 1'b1;
          mode_nxt.g_adapt    = 1'b1;
          mode_nxt.burst_arm  = 1'b1;
        end
      end
      PHASE_3B, PHASE_4: begin
        mode_nxt.ec_enable    = 1'b1;
        mode_nxt.ec_adapt     = 1'b1;
        mode_nxt.ec_err_dfe   = 1'b1;
        mode_nxt.ec_gear      = GEAR_TRACK;
        mode_nxt.ffe_adapt    = 1'b1;
        mode_nxt.fbf_adapt    = 1'b1;
        mode_nxt.g_adapt      = 1'b1;
        mode_nxt.dfe_gear     = GEAR_TRACK;
        mode_nxt.burst_arm    = 1'b1;
        mode_nxt.agc_track    = 1'b1;
        mode_nxt.atten_from_g = 1'b1;
        mode_nxt.ted_sel      = track_sel;
        mode_nxt.ec_step_en   = role_nxt;
        mode_nxt.tloop_enable = 1'b1;
        mode_nxt.tloop_gear   = GEAR_TRACK;
        if (phase_nxt == PHASE_4) begin
          mode_nxt.tx_src = TXSRC_DATA;
        end else begin
          if (tx_data_nxt) begin
            mode_nxt.tx_src = TXSRC_DATA;
          end else begin
            mode_nxt.tx_src = TXSRC_PATTERN;
            if (marker_sent_r || marker_decide) begin
              mode_nxt.tx_pattern = PAT_MARKER;
            end else if (ready_word) begin
              mode_nxt.tx_pattern = PAT_READY;
            end
          end
        end
      end
      default: ;
    endcase

    // The slave sends on the clock it recovers, so a master has no frequency to learn.
    if (role_nxt) begin
      mode_nxt.tloop_int_freeze = 1'b1;
    end
  end

  // TICK UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= PHASE_QUIET;
      role_r        <= 1'b0;
      dither_r      <= 1'b0;
      ec_done_r     <= 1'b0;
      cause_r       <= CAUSE_RESET;
      data_mode_r   <= 1'b0;
      retrain_evt_r <= 1'b0;
      data_up_evt_r <= 1'b0;
      mode_r        <= '0;
    end else begin
      retrain_evt_r <= tick && retrain;
      data_up_evt_r <= tick && !retrain && data_enter;
      if (tick) begin
        phase_r   <= phase_nxt;
        role_r    <= role_nxt;
        dither_r  <= dither_nxt;
        ec_done_r <= !phase_entry && (ec_done_r || arm);
        if (retrain) begin
          cause_r <= cause_sel;
        end
        data_mode_r <= (phase_nxt == PHASE_4);
        mode_r      <= mode_nxt;
      end
    end
  end

  // OUTPUTS
  assign o_mode        = mode_r;
  assign o_data_mode   = data_mode_r;
  assign o_cause       = cause_r;
  assign o_retrain_evt = retrain_evt_r;
  assign o_data_up_evt = data_up_evt_r;

  // The switch follows the decoded bits, so the receive index is unused.
  logic unused_rx_idx;
  assign unused_rx_idx = ^i_rx_idx;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Formal helpers
  logic  flags_past_r;
  logic  tick_past_r;
  logic  data_mode_past_r;
  mode_t mode_past_r;
  logic  switched_once_r;
  logic  missed_ok_past_r;  // 3B without the far marker in the previous cycle
  logic  drain_hold;  // an apply retrain at this tick must wait for the drain
  logic  drain_over;  // drain count at its limit

  // Any other apply held beside the drain still retrains at once.
  assign drain_hold = (const_drain || drain_r) && !apply_now && !const_now;
  assign drain_over = (u_timers.drain_cnt_r >= 7'(SEQ_DRAIN_LIMIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_past_r     <= 1'b0;
      tick_past_r      <= 1'b0;
      data_mode_past_r <= 1'b0;
      mode_past_r      <= '0;
      switched_once_r  <= 1'b0;
      missed_ok_past_r <= 1'b0;
    end else begin
      flags_past_r     <= echo_conv_r && margin_ok_r;
      tick_past_r      <= tick;
      data_mode_past_r <= o_data_mode;
      mode_past_r      <= o_mode;
      missed_ok_past_r <= (phase_r == PHASE_3B) && !marker_seen_r;
      if (o_retrain_evt) begin
        switched_once_r <= 1'b0;
      end else if (o_slice_switch) begin
        switched_once_r <= 1'b1;
      end
    end
  end

  // Yosys proves only the one-expression forms below, so the concurrent forms are left out there.
`ifndef FORMAL
  // Data mode only with both flags at the deciding tick
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_data_mode
  ) |-> $past(
      tick && echo_conv_r && margin_ok_r
  ))
  else $error("gdf_seq: data mode entered without the echo-converged and margin flags");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_data_mode == (o_mode.phase == PHASE_4))
  else $error("gdf_seq: data mode outside phase 4");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(
      o_mode
  ) && $past(
      i_rst_n
  ) |-> $past(
      tick
  ))
  else $error("gdf_seq: mode changed without a receive tick");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slice_switch |->
      ((o_mode.phase == PHASE_3B) && !switched_once_r))
  else $error("gdf_seq: second or misplaced receiver switch");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retrain_evt |-> (o_mode.phase == PHASE_QUIET))
  else $error("gdf_seq: retrain that does not go quiet");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mode.tx_src == TXSRC_DATA) |->
      (marker_sent_r || (o_mode.phase == PHASE_4)))
  else $error("gdf_seq: transmitter sent to data before the marker");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mode.phase == PHASE_4) |->
      (o_mode.tx_src == TXSRC_DATA))
  else $error("gdf_seq: phase 4 without data on the transmitter");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_retrain_evt || o_data_up_evt) |-> $past(
      tick
  ))
  else $error("gdf_seq: event without a receive tick");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mode.phase != $past(
      o_mode.phase
  )) && $past(
      i_rst_n
  ) |-> ((o_mode.phase == PHASE_QUIET) || (3'(o_mode.phase) == 3'($past(
      o_mode.phase
  )) + 3'd1)))
  else $error("gdf_seq: phase skipped or reversed without a retrain");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retrain_evt |-> (o_cause != CAUSE_NONE))
  else $error("gdf_seq: retrain without a cause");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retrain_evt && (o_cause == CAUSE_MISSED_MARKER) |->
      $past(
      (phase_r == PHASE_3B) && !marker_seen_r
  ))
  else $error("gdf_seq: missed-marker retrain outside 3B or after the far marker");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (($past(
      phase_r
  ) == PHASE_QUIET) && (phase_r == PHASE_1) && $past(
      i_rst_n
  )) |-> ($past(
      u_timers.cnt_r
  ) >= $past(
      i_cfg.seq.quiet_time
  )))
  else $error("gdf_seq: quiet state left before its time");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mode.tloop_dither |->
      (o_mode.master && (o_mode.phase == PHASE_3A)))
  else $error("gdf_seq: dither outside a master's phase 3A");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mode.ec_step_en |-> o_mode.master)
  else $error("gdf_seq: step taps enabled at a slave");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((o_mode.phase == PHASE_3A) ||
      (o_mode.phase == PHASE_3B) || (o_mode.phase == PHASE_4)) |-> (o_mode.ted_sel != TED_MM_X))
  else $error("gdf_seq: full duplex on the acquisition detector");

  // Drained constellation apply retrains only once the stream is empty or at the limit
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tick && (cause_sel == CAUSE_APPLY) &&
      drain_hold |-> (drain_r && (tx_drained_r || drain_over)))
  else $error("gdf_seq: drained constellation apply retrained before the drain ended");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_r |-> (phase_r == PHASE_4))
  else $error("gdf_seq: drain outside phase 4");
`endif

  // One-expression forms for the formal proof
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!(o_data_mode && !data_mode_past_r) || (flags_past_r && tick_past_r));
      assert (o_data_mode == (o_mode.phase == PHASE_4));
      assert (o_mode.phase == phase_r);
      assert ((o_mode == mode_past_r) || tick_past_r);
      assert (!o_slice_switch || ((o_mode.phase == PHASE_3B) && !switched_once_r));
      assert (!o_slice_switch || marker_seen_r);
      assert (!switched_once_r || marker_seen_r || o_retrain_evt);
      assert (!o_retrain_evt || (o_mode.phase == PHASE_QUIET));
      assert ((o_mode.phase != PHASE_4) || (o_mode.tx_src == TXSRC_DATA));
      assert (!(o_retrain_evt && (o_cause == CAUSE_MISSED_MARKER)) || missed_ok_past_r);
      assert (!(tick && (cause_sel == CAUSE_APPLY) && drain_hold) || (drain_r && (tx_drained_r || drain_over)));
      assert (!drain_r || (phase_r == PHASE_4));
    end
  end
`endif

endmodule
