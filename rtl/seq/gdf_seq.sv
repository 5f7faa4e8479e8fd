// Activation sequencer: phases, timers, in-band switch to data, retrain and the mode vector.
module gdf_seq
  import gdf_pkg::*;
(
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

  localparam int CNT_W = TIMER_W;
  localparam int READY_CNT_W = 16;
  localparam int DRAIN_CNT_W = 7;
  localparam logic [GEAR_W-1:0] GEAR_TRACK = '1;
  localparam int HALF_INDEX = 1 << (IDX_W - 1);

  // Receive-alone stages
  typedef enum logic [1:0] {
    RA_WAIT    = 2'd0,
    RA_ACQUIRE = 2'd1,
    RA_LATCH   = 2'd2,
    RA_ADAPT   = 2'd3
  } ra_e;

  // INPUT STAGE
  // Every input is registered, so the tick is decided one cycle after i_rx_valid from the
  // levels of the i_rx_valid cycle.
  logic tick;
  idx_t bits_idx_r;  // index of the newest decoded bits
  logic los_r;
  logic echo_conv_r;
  logic margin_ok_r;
  logic tx_active_r;
  logic tx_drained_r;
  logic beta_settled_r;
  logic dither_done_r;
  logic signed [FREQ_W-1:0] freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick           <= 1'b0;
      bits_idx_r     <= '0;
      los_r          <= 1'b0;
      echo_conv_r    <= 1'b0;
      margin_ok_r    <= 1'b0;
      tx_active_r    <= 1'b0;
      tx_drained_r   <= 1'b0;
      beta_settled_r <= 1'b0;
      dither_done_r  <= 1'b0;
      freq_r         <= '0;
    end else begin
      tick <= i_rx_valid;
      if (i_rx_bits_valid) begin
        bits_idx_r <= i_rx_bits_idx;
      end
      los_r          <= i_los;
      echo_conv_r    <= i_echo_conv;
      margin_ok_r    <= i_margin_ok;
      tx_active_r    <= i_tx_data_active;
      tx_drained_r   <= i_tx_drained;
      beta_settled_r <= i_beta_settled;
      dither_done_r  <= i_dither_done;
      freq_r         <= i_freq;
    end
  end

  // STATE
  phase_e phase_r;
  logic role_r;  // 1: master
  ra_e ra_r;
  logic [CNT_W-1:0] cnt_r;  // symbols in the phase
  logic [CNT_W-1:0] ra_cnt_r;  // symbols in the receive-alone stage
  logic margin_seen_r;
  logic [15:0] margin_age_r;  // ADAPT ticks since margin was first seen
  logic [CNT_W-1:0] settle_cnt_r;  // ADAPT ticks on the settled final beta
  logic settle_seen_r;
  logic handed_r;  // handover taken in this ADAPT stage
  logic signed [FREQ_W-1:0] freq_low_r;  // band of the frequency estimate in ADAPT
  logic signed [FREQ_W-1:0] freq_high_r;
  logic [15:0] steady_cnt_r;  // ticks the estimate has stayed in its band
  logic dither_r;  // master 3A, dither stage
  logic ec_done_r;  // slave phase 2, own canceller converged, return detection armed
  logic far_ready_r;
  logic [READY_CNT_W-1:0] ready_cnt_r;
  logic marker_seen_r;  // far end's marker found, receiver switch pending or done
  idx_t switch_idx_r;
  logic rx_switched_r;
  logic marker_sent_r;
  logic tx_data_r;
  logic drain_r;
  logic [DRAIN_CNT_W-1:0] drain_cnt_r;
  logic [CNT_W-1:0] margin_cnt_r;
  logic rx_invert_r;
  cause_e cause_r;
  logic data_mode_r;
  logic retrain_evt_r;
  logic data_up_evt_r;
  logic slice_switch_r;
  mode_t mode_r;

  // PENDING PULSES
  logic sw_pend_r;
  logic apply_pend_r;
  logic const_pend_r;
  logic realign_pend_r;
  logic burst_pend_r;

  logic sw_now;
  logic apply_now;
  logic const_now;
  logic realign_now;
  logic burst_now;

  assign sw_now      = sw_pend_r;
  assign apply_now   = apply_pend_r;
  assign const_now   = const_pend_r;
  assign realign_now = realign_pend_r;
  assign burst_now   = burst_pend_r;

  // A pulse in the cycle of i_rx_valid is taken at that tick, and one in the tick cycle at the next.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_pend_r      <= 1'b0;
      apply_pend_r   <= 1'b0;
      const_pend_r   <= 1'b0;
      realign_pend_r <= 1'b0;
      burst_pend_r   <= 1'b0;
    end else begin
      sw_pend_r      <= (sw_pend_r && !tick) || i_retrain_cmd;
      apply_pend_r   <= (apply_pend_r && !tick) || i_apply;
      const_pend_r   <= (const_pend_r && !tick) || i_const_apply;
      realign_pend_r <= (realign_pend_r && !tick) || i_realign_overrun;
      burst_pend_r   <= (burst_pend_r && !tick) || i_burst_limit;
    end
  end

  // TIMER COMPARES
  // Counters move only at ticks, which are at least 22 cycles apart, so every compare is
  // registered and read at the next tick.
  logic quiet_done_r;
  logic p1_done_r;
  logic p1_limit_r;
  logic p2_limit_r;
  logic p3a_done_r;
  logic p3b_limit_r;
  logic handover_r;  // stage count past handover_time
  logic handover_limit_r;
  logic steady_r;  // frequency estimate in its band for freq_window ticks
  logic settle_done_r;
  logic dither_limit_r;
  logic agc_done_r;  // phase count, master phase 1
  logic [2:0] gear_phase_r;  // phase count past gear_time_1..3
  logic ra_agc_done_r;
  logic [2:0] gear_ra_r;  // stage count past gear_time_1..3
  logic ready_done_r;
  logic margin_done_r;
  logic margin_aged_r;  // margin seen for a loss-of-signal time
  logic drain_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_done_r     <= 1'b0;
      p1_done_r        <= 1'b0;
      p1_limit_r       <= 1'b0;
      p2_limit_r       <= 1'b0;
      p3a_done_r       <= 1'b0;
      p3b_limit_r      <= 1'b0;
      handover_r       <= 1'b0;
      handover_limit_r <= 1'b0;
      steady_r         <= 1'b0;
      settle_done_r    <= 1'b0;
      dither_limit_r   <= 1'b0;
      agc_done_r       <= 1'b0;
      gear_phase_r     <= '0;
      ra_agc_done_r    <= 1'b0;
      gear_ra_r        <= '0;
      ready_done_r     <= 1'b0;
      margin_done_r    <= 1'b0;
      margin_aged_r    <= 1'b0;
      drain_done_r     <= 1'b0;
    end else begin
      quiet_done_r <= (cnt_r >= i_cfg.seq.quiet_time);
      p1_done_r <= (cnt_r >= i_cfg.seq.p1_time);
      p1_limit_r <= (cnt_r >= i_cfg.seq.p1_limit);
      p2_limit_r <= (cnt_r >= i_cfg.seq.p2_limit);
      p3a_done_r <= (cnt_r >= i_cfg.seq.p3a_time);
      p3b_limit_r <= (cnt_r >= i_cfg.seq.p3b_limit);
      handover_r <= (ra_cnt_r >= i_cfg.seq.handover_time);
      handover_limit_r <= (ra_cnt_r >= i_cfg.seq.handover_limit);
      steady_r <= (steady_cnt_r >= i_cfg.seq.freq_window);
      settle_done_r <= (settle_cnt_r >= i_cfg.seq.settle_time);
      dither_limit_r <= (ra_cnt_r >= i_cfg.seq.p3a_time);
      agc_done_r <= (cnt_r >= i_cfg.seq.agc_time);
      gear_phase_r <= {
        cnt_r >= i_cfg.seq.gear_time_3,
        cnt_r >= i_cfg.seq.gear_time_2,
        cnt_r >= i_cfg.seq.gear_time_1
      };
      ra_agc_done_r <= (ra_cnt_r >= i_cfg.seq.agc_time);
      gear_ra_r <= {
        ra_cnt_r >= i_cfg.seq.gear_time_3,
        ra_cnt_r >= i_cfg.seq.gear_time_2,
        ra_cnt_r >= i_cfg.seq.gear_time_1
      };
      ready_done_r <= (ready_cnt_r >= i_cfg.seq.ready_count);
      margin_done_r <= (margin_cnt_r >= i_cfg.seq.margin_time);
      margin_aged_r <= (margin_age_r >= i_cfg.mon.los_time);
      drain_done_r <= (drain_cnt_r >= DRAIN_CNT_W'(SEQ_DRAIN_LIMIT));
    end
  end

  function automatic logic [GEAR_W-1:0] schedule(input logic [2:0] past);
    if (past[2]) begin
      return 2'd3;
    end else if (past[1]) begin
      return 2'd2;
    end else if (past[0]) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  // PATTERN DETECTION
  logic det_clear;
  logic [PAT_WORDS-1:0] present;
  logic [PAT_WORDS-1:0] present_inv;
  logic marker_evt;
  logic marker_inv_evt;
  idx_t marker_idx;

  gdf_seq_pattern u_pattern (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (det_clear),
      .i_bit_valid  (i_rx_bits_valid),
      .i_bit        (i_rx_bits[0]),
      .i_bit_idx    (i_rx_bits_idx),
      .o_present    (present),
      .o_present_inv(present_inv),
      .o_marker     (marker_evt),
      .o_marker_inv (marker_inv_evt),
      .o_marker_idx (marker_idx)
  );

  // Seen flags hold a detection until the next tick reads it, for the current phase only.
  logic ecc_seen_r;  // echo-converged pattern
  logic ret_seen_r;  // not-ready or ready pattern
  logic ready_seen_r;
  logic inv_seen_r;

  logic inv_allowed;
  logic [PAT_WORDS-1:0] word_any;

  assign word_any = present | present_inv;
  assign inv_allowed = ((phase_r == PHASE_2) && (role_r || ec_done_r)) || (phase_r == PHASE_3B);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || det_clear) begin
      ecc_seen_r   <= 1'b0;
      ret_seen_r   <= 1'b0;
      ready_seen_r <= 1'b0;
      inv_seen_r   <= 1'b0;
    end else begin
      ecc_seen_r   <= ecc_seen_r || word_any[PAT_ECHO_CONV];
      ret_seen_r   <= ret_seen_r || word_any[PAT_NOT_READY] || word_any[PAT_READY];
      ready_seen_r <= ready_seen_r || word_any[PAT_READY];
      inv_seen_r   <= inv_seen_r || (inv_allowed && ((|present_inv) || marker_inv_evt));
    end
  end

  // RETRAIN CAUSE
  logic   own_ready;
  logic   timeout;
  logic   los_applies;
  cause_e cause_sel;
  logic   retrain;

  assign own_ready = echo_conv_r && margin_ok_r;
  assign timeout = ((phase_r == PHASE_1) && !role_r && p1_limit_r) ||
      ((phase_r == PHASE_2) && p2_limit_r) || ((phase_r == PHASE_3A) && dither_r && dither_limit_r) ||
      ((phase_r == PHASE_3B) && p3b_limit_r);
  assign los_applies = (phase_r == PHASE_3A) || (phase_r == PHASE_3B) || (phase_r == PHASE_4);

  always_comb begin
    cause_sel = CAUSE_NONE;
    if (sw_now) begin
      cause_sel = CAUSE_SOFTWARE;
    end else if (apply_now || (const_now && (phase_r != PHASE_4))) begin
      cause_sel = CAUSE_APPLY;
    end else if (drain_r && (tx_drained_r || drain_done_r)) begin
      cause_sel = CAUSE_APPLY;
    end else if (realign_now && (phase_r != PHASE_QUIET)) begin
      cause_sel = CAUSE_REALIGN;
    end else if (burst_now && mode_r.burst_arm) begin
      cause_sel = CAUSE_BURST;
    end else if (los_r && los_applies) begin
      cause_sel = CAUSE_LOS;
    end else if ((phase_r == PHASE_4) && !margin_ok_r && margin_done_r) begin
      cause_sel = CAUSE_MARGIN;
    end else if (timeout) begin
      cause_sel = CAUSE_TIMEOUT;
    end
  end

  assign retrain = (cause_sel != CAUSE_NONE);

  // RECEIVE-ALONE STAGES
  logic ra_active;
  ra_e  ra_step;
  logic slave_p1_exit;
  logic handover_due;
  logic settled_in;
  logic settle_now;
  logic settled;

  // The handover waits for a steady frequency estimate, because the integrator is held
  // from then on and a slave's flywheel in phase 2 runs on that estimate.
  assign handover_due = handed_r || (handover_r && (steady_r || handover_limit_r));

  // Without the ramp (tracking on M&M on z) the detector never reports beta settled.
  assign settled_in = beta_settled_r || i_cfg.seq.track_mm_z;
  assign settle_now = (ra_r == RA_ADAPT) && handover_due && settled_in && settle_done_r;
  assign settled = settle_seen_r || settle_now;

  assign ra_active = role_r ? (phase_r == PHASE_2) : ((phase_r == PHASE_QUIET) || (phase_r == PHASE_1));
  // A margin flag counts once it has been up for a loss-of-signal time, so a flag that rose on the
  // silent line before loss of signal cannot end phase 1.
  assign slave_p1_exit = !role_r && (phase_r == PHASE_1) && (ra_r == RA_ADAPT) && margin_seen_r &&
      margin_aged_r && settled && los_r;

  always_comb begin
    ra_step = ra_r;
    unique case (ra_r)
      RA_WAIT: begin
        if (!los_r) begin
          ra_step = RA_ACQUIRE;
        end
      end
      RA_ACQUIRE: begin
        if (los_r) begin
          ra_step = RA_WAIT;
        end else if (ra_agc_done_r && (phase_r != PHASE_QUIET)) begin
          ra_step = RA_LATCH;
        end
      end
      RA_LATCH: begin
        ra_step = los_r ? RA_WAIT : RA_ADAPT;
      end
      default: begin
        if (los_r && !slave_p1_exit) begin
          ra_step = RA_WAIT;
        end
      end
    endcase
  end

  // PHASE TRANSITIONS
  phase_e phase_nxt;
  logic role_nxt;
  ra_e ra_nxt;
  logic phase_entry;
  logic ra_entry;
  logic arm;  // slave phase 2 sees its canceller converged
  logic marker_decide;
  logic tx_data_nxt;
  logic rx_switched_nxt;
  logic far_ready_nxt;
  logic rx_invert_nxt;
  logic data_enter;
  logic dither_nxt;
  logic [IDX_W-1:0] switch_dist;

  // Decisions trail the front end by 23 symbols and the equalizer latency, so the switch is
  // judged on the index of the decoded bits, not on the receive index of the tick.
  assign switch_dist = bits_idx_r - switch_idx_r;
  assign arm = !retrain && !role_r && (phase_r == PHASE_2) && !ec_done_r && echo_conv_r;
  assign data_enter = (phase_r == PHASE_3B) && rx_switched_r && tx_active_r && own_ready;
  assign marker_decide = (phase_r == PHASE_3B) && !marker_sent_r && own_ready &&
      (marker_seen_r || (far_ready_r && ready_done_r));

  always_comb begin
    phase_nxt = phase_r;
    if (retrain) begin
      phase_nxt = PHASE_QUIET;
    end else begin
      unique case (phase_r)
        PHASE_QUIET: begin
          if (quiet_done_r) begin
            phase_nxt = PHASE_1;
          end
        end
        PHASE_1: begin
          if (role_r ? p1_done_r : slave_p1_exit) begin
            phase_nxt = PHASE_2;
          end
        end
        PHASE_2: begin
          if (role_r ? ((ra_r == RA_ADAPT) && settled && margin_ok_r && ecc_seen_r) :
              (ec_done_r && ret_seen_r)) begin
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
  assign role_nxt = (phase_nxt == PHASE_QUIET) ? i_cfg.common.master : role_r;
  assign dither_nxt = !phase_entry && role_r && (phase_r == PHASE_3A) && (dither_r || p3a_done_r);

  // The slave's stages run on from the quiet state into phase 1, and a master starts them at phase 2.
  // A quiet slave holds in ACQUIRE, because the quiet state resets the normalization and stops the
  // equalizer.
  always_comb begin
    ra_nxt = RA_WAIT;
    if (retrain || (role_nxt != role_r)) begin
      ra_nxt = RA_WAIT;
    end else if (role_r ? (phase_nxt == PHASE_2) : ((phase_nxt == PHASE_QUIET) || (phase_nxt == PHASE_1))) begin
      ra_nxt = (ra_active && !(role_r && phase_entry)) ? ra_step : RA_WAIT;
    end
  end

  // The slave restarts its acquisition count in phase 1, so the normalization is latched on the
  // master's signal and not on what the AGC heard while both ends were quiet.
  // The dither stage of a master's 3A reuses the stage count.
  assign ra_entry = (ra_nxt != ra_r) || (role_r && phase_entry) ||
      (!role_r && (phase_r == PHASE_QUIET) && (phase_nxt == PHASE_1)) || (dither_nxt && !dither_r);
  assign det_clear = tick && (phase_entry || arm);

  assign tx_data_nxt = !retrain && (tx_data_r || (marker_sent_r && tx_active_r));
  assign rx_switched_nxt = !retrain &&
      (rx_switched_r || (marker_seen_r && (switch_dist < IDX_W'(HALF_INDEX))));
  assign far_ready_nxt = !retrain && (phase_nxt == PHASE_3B) &&
      (far_ready_r || ready_seen_r || marker_seen_r);
  assign rx_invert_nxt = !retrain && (rx_invert_r || inv_seen_r);

  // MODE VECTOR
  logic [GEAR_W-1:0] gear_phase;
  logic [GEAR_W-1:0] gear_ra;
  logic [GEAR_W-1:0] master_gear;
  ted_sel_e track_sel;
  mode_t mode_nxt;

  assign gear_phase = phase_entry ? '0 : schedule(gear_phase_r);
  assign gear_ra = ra_entry ? '0 : schedule(gear_ra_r);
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
      mode_nxt.agc_acquire = (ra_nxt == RA_ACQUIRE);
      mode_nxt.norm_latch  = (ra_nxt == RA_LATCH);
      if (ra_nxt == RA_ADAPT) begin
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
          // error. The equalizer converged in phase 2 and still decides, frozen.
          mode_nxt.ec_err_dfe       = dither_nxt;
          mode_nxt.ec_gear          = dither_nxt ? GEAR_TRACK : gear_phase;
          mode_nxt.tloop_int_freeze = 1'b1;
          mode_nxt.tloop_dither     = dither_nxt;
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
            end else if (own_ready) begin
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

  // FREQUENCY BAND
  logic signed [FREQ_W-1:0] freq_low_nxt;
  logic signed [FREQ_W-1:0] freq_high_nxt;
  logic        [  FREQ_W:0] freq_spread;
  logic signed [  FREQ_W:0] freq_bound;
  logic                     freq_pinned;
  logic                     freq_restart;

  assign freq_low_nxt = (freq_r < freq_low_r) ? freq_r : freq_low_r;
  assign freq_high_nxt = (freq_r > freq_high_r) ? freq_r : freq_high_r;
  assign freq_spread = (FREQ_W + 1)'(freq_high_nxt) - (FREQ_W + 1)'(freq_low_nxt);
  assign freq_bound = (FREQ_W + 1)'({i_cfg.tloop.freq_limit, 8'd0});
  // An estimate held at its bound is never steady, because a biased detector pins it there.
  assign freq_pinned   = ((FREQ_W + 1)'(freq_r) >= freq_bound) || ((FREQ_W + 1)'(freq_r) <= -freq_bound);
  assign freq_restart = (freq_spread > (FREQ_W + 1)'(i_cfg.seq.freq_band)) || freq_pinned;

  // TICK UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= PHASE_QUIET;
      role_r        <= 1'b0;
      ra_r          <= RA_WAIT;
      cnt_r         <= '0;
      ra_cnt_r      <= '0;
      margin_seen_r <= 1'b0;
      margin_age_r  <= '0;
      settle_cnt_r  <= '0;
      settle_seen_r <= 1'b0;
      handed_r      <= 1'b0;
      freq_low_r    <= '0;
      freq_high_r   <= '0;
      steady_cnt_r  <= '0;
      dither_r      <= 1'b0;
      ec_done_r     <= 1'b0;
      far_ready_r   <= 1'b0;
      ready_cnt_r   <= '0;
      rx_switched_r <= 1'b0;
      marker_sent_r <= 1'b0;
      tx_data_r     <= 1'b0;
      drain_r       <= 1'b0;
      drain_cnt_r   <= '0;
      margin_cnt_r  <= '0;
      rx_invert_r   <= 1'b0;
      cause_r       <= CAUSE_RESET;
      data_mode_r   <= 1'b0;
      retrain_evt_r <= 1'b0;
      data_up_evt_r <= 1'b0;
      mode_r        <= '0;
    end else begin
      retrain_evt_r <= tick && retrain;
      data_up_evt_r <= tick && !retrain && data_enter;
      if (tick) begin
        phase_r       <= phase_nxt;
        role_r        <= role_nxt;
        ra_r          <= ra_nxt;
        cnt_r         <= phase_entry ? '0 : ((cnt_r == '1) ? cnt_r : cnt_r + 1'b1);
        ra_cnt_r      <= ra_entry ? '0 : ((ra_cnt_r == '1) ? ra_cnt_r : ra_cnt_r + 1'b1);
        margin_seen_r <= (ra_nxt == RA_ADAPT) && !ra_entry && (margin_seen_r || margin_ok_r);
        if ((ra_nxt == RA_ADAPT) && !ra_entry && margin_seen_r) begin
          margin_age_r <= (margin_age_r == '1) ? margin_age_r : margin_age_r + 1'b1;
        end else begin
          margin_age_r <= '0;
        end
        if ((ra_nxt == RA_ADAPT) && !ra_entry && handover_due && settled_in) begin
          settle_cnt_r <= (settle_cnt_r == '1) ? settle_cnt_r : settle_cnt_r + 1'b1;
        end else begin
          settle_cnt_r <= '0;
        end
        settle_seen_r <= (ra_nxt == RA_ADAPT) && !ra_entry && settled;
        handed_r      <= (ra_nxt == RA_ADAPT) && !ra_entry && handover_due;
        if ((ra_nxt == RA_ADAPT) && !ra_entry && !freq_restart) begin
          freq_low_r   <= freq_low_nxt;
          freq_high_r  <= freq_high_nxt;
          steady_cnt_r <= (steady_cnt_r == '1) ? steady_cnt_r : steady_cnt_r + 1'b1;
        end else begin
          freq_low_r   <= freq_r;
          freq_high_r  <= freq_r;
          steady_cnt_r <= '0;
        end
        dither_r    <= dither_nxt;
        ec_done_r   <= !phase_entry && (ec_done_r || arm);
        far_ready_r <= far_ready_nxt;
        if (!far_ready_nxt) begin
          ready_cnt_r <= '0;
        end else if (far_ready_r && (ready_cnt_r != '1)) begin
          ready_cnt_r <= ready_cnt_r + 1'b1;
        end
        rx_switched_r <= rx_switched_nxt;
        marker_sent_r <= !retrain && (marker_sent_r || marker_decide);
        tx_data_r     <= tx_data_nxt;
        if (retrain) begin
          drain_r     <= 1'b0;
          drain_cnt_r <= '0;
        end else if (drain_r) begin
          drain_cnt_r <= (drain_cnt_r == '1) ? drain_cnt_r : drain_cnt_r + 1'b1;
        end else if (const_now && (phase_r == PHASE_4)) begin
          drain_r     <= 1'b1;
          drain_cnt_r <= '0;
        end
        if ((phase_nxt != PHASE_4) || phase_entry || margin_ok_r) begin
          margin_cnt_r <= '0;
        end else if (margin_cnt_r != '1) begin
          margin_cnt_r <= margin_cnt_r + 1'b1;
        end
        rx_invert_r <= rx_invert_nxt;
        if (retrain) begin
          cause_r <= cause_sel;
        end
        data_mode_r <= (phase_nxt == PHASE_4);
        mode_r      <= mode_nxt;
      end
    end
  end

  // RECEIVER SWITCH
  logic marker_take;

  assign marker_take = (marker_evt || marker_inv_evt) && (phase_r == PHASE_3B) && !marker_seen_r &&
      !(tick && phase_entry);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_seen_r  <= 1'b0;
      switch_idx_r   <= '0;
      slice_switch_r <= 1'b0;
    end else begin
      slice_switch_r <= marker_take;
      if (marker_take) begin
        marker_seen_r <= 1'b1;
        switch_idx_r  <= marker_idx + IDX_W'(1 + DATA_SWITCH_GAP);
      end else if (tick && retrain) begin
        marker_seen_r <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign o_mode             = mode_r;
  assign o_slice_switch     = slice_switch_r;
  assign o_slice_switch_idx = switch_idx_r;
  assign o_data_mode        = data_mode_r;
  assign o_cause            = cause_r;
  assign o_retrain_evt      = retrain_evt_r;
  assign o_data_up_evt      = data_up_evt_r;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_past_r     <= 1'b0;
      tick_past_r      <= 1'b0;
      data_mode_past_r <= 1'b0;
      mode_past_r      <= '0;
      switched_once_r  <= 1'b0;
    end else begin
      flags_past_r     <= echo_conv_r && margin_ok_r;
      tick_past_r      <= tick;
      data_mode_past_r <= o_data_mode;
      mode_past_r      <= o_mode;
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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (($past(
      phase_r
  ) == PHASE_QUIET) && (phase_r == PHASE_1) && $past(
      i_rst_n
  )) |-> ($past(
      cnt_r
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
    end
  end
`endif

endmodule
