// Phase and stage counts of the sequencer, the margin and drain counts, and their compares.
module gdf_seq_timers
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,

    input logic i_tick,
    input logic i_retrain,
    input logic i_phase_entry,
    input logic i_count_clear,
    input logic i_stage_entry,
    input logic i_margin_low,
    input logic i_drain_start,

    output logic              o_quiet_done,
    output logic              o_quiet_hold_limit,
    output logic              o_wait_limit,
    output logic              o_p1_done,
    output logic              o_p1_limit,
    output logic              o_p2_limit,
    output logic              o_p3a_done,
    output logic              o_p3b_limit,
    output logic              o_handover,
    output logic              o_handover_limit,
    output logic              o_dither_limit,
    output logic              o_dither_lead,
    output logic              o_agc_done,
    output logic              o_stage_agc_done,
    output logic [GEAR_W-1:0] o_gear_phase,
    output logic [GEAR_W-1:0] o_gear_stage,
    output logic              o_margin_done,
    output logic              o_drain,
    output logic              o_drain_done
);

  localparam int CNT_W = TIMER_W;
  localparam int DRAIN_CNT_W = 7;

  // COUNTS
  logic [CNT_W-1:0] cnt_r;  // symbols in the phase
  logic [CNT_W-1:0] ra_cnt_r;  // symbols in the receive-alone stage
  logic [CNT_W-1:0] margin_cnt_r;
  logic drain_r;
  logic [DRAIN_CNT_W-1:0] drain_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r        <= '0;
      ra_cnt_r     <= '0;
      margin_cnt_r <= '0;
      drain_r      <= 1'b0;
      drain_cnt_r  <= '0;
    end else if (i_tick) begin
      cnt_r    <= (i_phase_entry || i_count_clear) ? '0 : ((cnt_r == '1) ? cnt_r : cnt_r + 1'b1);
      ra_cnt_r <= i_stage_entry ? '0 : ((ra_cnt_r == '1) ? ra_cnt_r : ra_cnt_r + 1'b1);

      if (!i_margin_low) begin
        margin_cnt_r <= '0;
      end else if (margin_cnt_r != '1) begin
        margin_cnt_r <= margin_cnt_r + 1'b1;
      end

      if (i_retrain) begin
        drain_r     <= 1'b0;
        drain_cnt_r <= '0;
      end else if (drain_r) begin
        drain_cnt_r <= (drain_cnt_r == '1) ? drain_cnt_r : drain_cnt_r + 1'b1;
      end else if (i_drain_start) begin
        drain_r     <= 1'b1;
        drain_cnt_r <= '0;
      end
    end
  end

  // COMPARES
  // Counters move only at ticks, which are at least 22 cycles apart, so every compare is
  // registered and read at the next tick.
  logic quiet_done_r;
  logic quiet_hold_limit_r;  // phase count past quiet_time + p2_limit
  logic wait_limit_r;  // stage count past quiet_time
  logic p1_done_r;
  logic p1_limit_r;
  logic p2_limit_r;
  logic p3a_done_r;
  logic p3b_limit_r;
  logic handover_r;  // stage count past handover_time
  logic handover_limit_r;
  logic dither_limit_r;
  logic dither_lead_r;  // stage count past the canceller's learning hold
  logic agc_done_r;  // phase count, master phase 1
  logic [2:0] gear_phase_r;  // phase count past gear_time_1..3
  logic ra_agc_done_r;
  logic [2:0] gear_ra_r;  // stage count past gear_time_1..3
  logic margin_done_r;
  logic drain_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_done_r       <= 1'b0;
      quiet_hold_limit_r <= 1'b0;
      wait_limit_r       <= 1'b0;
      p1_done_r          <= 1'b0;
      p1_limit_r         <= 1'b0;
      p2_limit_r         <= 1'b0;
      p3a_done_r         <= 1'b0;
      p3b_limit_r        <= 1'b0;
      handover_r         <= 1'b0;
      handover_limit_r   <= 1'b0;
      dither_limit_r     <= 1'b0;
      dither_lead_r      <= 1'b0;
      agc_done_r         <= 1'b0;
      gear_phase_r       <= '0;
      ra_agc_done_r      <= 1'b0;
      gear_ra_r          <= '0;
      margin_done_r      <= 1'b0;
      drain_done_r       <= 1'b0;
    end else begin
      quiet_done_r <= (cnt_r >= i_cfg.seq.quiet_time);
      // A saturated count also ends the hold, so a sum past the counter never holds for good.
      quiet_hold_limit_r <= (cnt_r == '1) ||
          ((CNT_W + 1)'(cnt_r) >= (CNT_W + 1)'(i_cfg.seq.quiet_time) + (CNT_W + 1)'(i_cfg.seq.p2_limit));
      wait_limit_r <= (ra_cnt_r >= i_cfg.seq.quiet_time);
      p1_done_r <= (cnt_r >= i_cfg.seq.p1_time);
      p1_limit_r <= (cnt_r >= i_cfg.seq.p1_limit);
      p2_limit_r <= (cnt_r >= i_cfg.seq.p2_limit);
      p3a_done_r <= (cnt_r >= i_cfg.seq.p3a_time);
      p3b_limit_r <= (cnt_r >= i_cfg.seq.p3b_limit);
      handover_r <= (ra_cnt_r >= i_cfg.seq.handover_time);
      handover_limit_r <= (ra_cnt_r >= i_cfg.seq.handover_limit);
      dither_limit_r <= (ra_cnt_r >= i_cfg.seq.p3b_limit);
      dither_lead_r <= (ra_cnt_r >= CNT_W'({i_cfg.ec.step_learn_hold, EC_LEARN_HOLD_UNIT'(0)}));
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
      margin_done_r <= (margin_cnt_r >= i_cfg.seq.margin_time);
      drain_done_r <= (drain_cnt_r >= DRAIN_CNT_W'(SEQ_DRAIN_LIMIT));
    end
  end

  // GEAR SCHEDULES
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

  assign o_gear_phase       = i_phase_entry ? '0 : schedule(gear_phase_r);
  assign o_gear_stage       = i_stage_entry ? '0 : schedule(gear_ra_r);

  // OUTPUTS
  assign o_quiet_done       = quiet_done_r;
  assign o_quiet_hold_limit = quiet_hold_limit_r;
  assign o_wait_limit       = wait_limit_r;
  assign o_p1_done          = p1_done_r;
  assign o_p1_limit         = p1_limit_r;
  assign o_p2_limit         = p2_limit_r;
  assign o_p3a_done         = p3a_done_r;
  assign o_p3b_limit        = p3b_limit_r;
  assign o_handover         = handover_r;
  assign o_handover_limit   = handover_limit_r;
  assign o_dither_limit     = dither_limit_r;
  assign o_dither_lead       = dither_lead_r;
  assign o_agc_done         = agc_done_r;
  assign o_stage_agc_done   = ra_agc_done_r;
  assign o_margin_done      = margin_done_r;
  assign o_drain            = drain_r;
  assign o_drain_done       = drain_done_r;

endmodule
