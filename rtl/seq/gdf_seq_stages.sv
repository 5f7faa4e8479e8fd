// Receive-alone stages of the sequencer, with the handover, the settling and the frequency band.
module gdf_seq_stages
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,

    input logic   i_tick,
    input phase_e i_phase,
    input phase_e i_phase_nxt,
    input logic   i_role,
    input logic   i_role_nxt,
    input logic   i_retrain,
    input logic   i_phase_entry,
    input logic   i_dither_start,

    input logic                     i_los,
    input logic                     i_margin_ok,
    input logic                     i_beta_settled,
    input logic signed [FREQ_W-1:0] i_freq,
    input logic                     i_handover,
    input logic                     i_handover_limit,
    input logic                     i_agc_done,

    output logic o_entry,
    output logic o_wait,
    output logic o_wait_nxt,
    output logic o_adapt,
    output logic o_acquire_nxt,
    output logic o_latch_nxt,
    output logic o_adapt_nxt,
    output logic o_handover_due,
    output logic o_settled,
    output logic o_p1_exit
);

  typedef enum logic [1:0] {
    RA_WAIT    = 2'd0,
    RA_ACQUIRE = 2'd1,
    RA_LATCH   = 2'd2,
    RA_ADAPT   = 2'd3
  } ra_e;

  // STATE
  ra_e ra_r;
  logic margin_seen_r;
  logic [15:0] margin_age_r;  // ADAPT ticks since margin was first seen
  logic [TIMER_W-1:0] settle_cnt_r;  // ADAPT ticks on the settled final beta
  logic settle_seen_r;
  logic handed_r;  // handover taken in this ADAPT stage
  logic signed [FREQ_W-1:0] freq_low_r;  // band of the frequency estimate in ADAPT
  logic signed [FREQ_W-1:0] freq_high_r;
  logic [15:0] steady_cnt_r;  // ticks the estimate has stayed in its band

  // COMPARES
  logic steady_r;  // frequency estimate in its band for freq_window ticks
  logic settle_done_r;
  logic margin_aged_r;  // margin seen for a loss-of-signal time

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steady_r      <= 1'b0;
      settle_done_r <= 1'b0;
      margin_aged_r <= 1'b0;
    end else begin
      steady_r      <= (steady_cnt_r >= i_cfg.seq.freq_window);
      settle_done_r <= (settle_cnt_r >= i_cfg.seq.settle_time);
      margin_aged_r <= (margin_age_r >= i_cfg.mon.los_time);
    end
  end

  // HANDOVER AND SETTLING
  logic ra_active;
  ra_e  ra_step;
  ra_e  ra_nxt;
  logic ra_entry;
  logic slave_p1_exit;
  logic handover_due;
  logic settled_in;
  logic settle_now;
  logic settled;

  // The handover waits for a steady frequency estimate, because the integrator is held
  // from then on and a slave's flywheel in phase 2 runs on that estimate.
  assign handover_due = handed_r || (i_handover && (steady_r || i_handover_limit));

  // Without the ramp (tracking on M&M on z) the detector never reports beta settled.
  assign settled_in = i_beta_settled || i_cfg.seq.track_mm_z;
  assign settle_now = (ra_r == RA_ADAPT) && handover_due && settled_in && settle_done_r;
  assign settled = settle_seen_r || settle_now;

  assign ra_active = i_role ? (i_phase == PHASE_2) : ((i_phase == PHASE_QUIET) || (i_phase == PHASE_1));
  // A margin flag counts once it has been up for a loss-of-signal time, so a flag that rose on the
  // silent line before loss of signal cannot end phase 1.
  assign slave_p1_exit = !i_role && (i_phase == PHASE_1) && (ra_r == RA_ADAPT) && margin_seen_r &&
      margin_aged_r && settled && i_los;

  // STAGE STEPS
  always_comb begin
    ra_step = ra_r;
    unique case (ra_r)
      RA_WAIT: begin
        if (!i_los) begin
          ra_step = RA_ACQUIRE;
        end
      end
      RA_ACQUIRE: begin
        if (i_los) begin
          ra_step = RA_WAIT;
        end else if (i_agc_done && (i_phase != PHASE_QUIET)) begin
          ra_step = RA_LATCH;
        end
      end
      RA_LATCH: begin
        ra_step = i_los ? RA_WAIT : RA_ADAPT;
      end
      default: begin
        if (i_los && !slave_p1_exit) begin
          ra_step = RA_WAIT;
        end
      end
    endcase
  end

  // The slave's stages run on from the quiet state into phase 1, and a master starts them at phase 2.
  // A quiet slave holds in ACQUIRE, because the quiet state resets the normalization and stops the
  // equalizer.
  always_comb begin
    ra_nxt = RA_WAIT;
    if (i_retrain || (i_role_nxt != i_role)) begin
      ra_nxt = RA_WAIT;
    end else if (i_role ? (i_phase_nxt == PHASE_2) : ((i_phase_nxt == PHASE_QUIET) || (i_phase_nxt == PHASE_1))) begin
      ra_nxt = (ra_active && !(i_role && i_phase_entry)) ? ra_step : RA_WAIT;
    end
  end

  // The slave restarts its acquisition count in phase 1, so the normalization is latched on the
  // master's signal and not on what the AGC heard while both ends were quiet.
  // The dither stage of a master's 3A reuses the stage count.
  assign ra_entry = (ra_nxt != ra_r) || (i_role && i_phase_entry) ||
      (!i_role && (i_phase == PHASE_QUIET) && (i_phase_nxt == PHASE_1)) || i_dither_start;

  // FREQUENCY BAND
  logic signed [FREQ_W-1:0] freq_low_nxt;
  logic signed [FREQ_W-1:0] freq_high_nxt;
  logic        [  FREQ_W:0] freq_spread;
  logic signed [  FREQ_W:0] freq_bound;
  logic                     freq_pinned;
  logic                     freq_restart;

  assign freq_low_nxt = (i_freq < freq_low_r) ? i_freq : freq_low_r;
  assign freq_high_nxt = (i_freq > freq_high_r) ? i_freq : freq_high_r;
  assign freq_spread = (FREQ_W + 1)'(freq_high_nxt) - (FREQ_W + 1)'(freq_low_nxt);
  assign freq_bound = (FREQ_W + 1)'({i_cfg.tloop.freq_limit, 8'd0});
  // An estimate held at its bound is never steady, because a biased detector pins it there.
  assign freq_pinned   = ((FREQ_W + 1)'(i_freq) >= freq_bound) || ((FREQ_W + 1)'(i_freq) <= -freq_bound);
  assign freq_restart = (freq_spread > (FREQ_W + 1)'(i_cfg.seq.freq_band)) || freq_pinned;

  // TICK UPDATE
  logic in_adapt;

  assign in_adapt = (ra_nxt == RA_ADAPT) && !ra_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ra_r          <= RA_WAIT;
      margin_seen_r <= 1'b0;
      margin_age_r  <= '0;
      settle_cnt_r  <= '0;
      settle_seen_r <= 1'b0;
      handed_r      <= 1'b0;
      freq_low_r    <= '0;
      freq_high_r   <= '0;
      steady_cnt_r  <= '0;
    end else if (i_tick) begin
      ra_r          <= ra_nxt;
      margin_seen_r <= in_adapt && (margin_seen_r || i_margin_ok);

      if (in_adapt && margin_seen_r) begin
        margin_age_r <= (margin_age_r == '1) ? margin_age_r : margin_age_r + 1'b1;
      end else begin
        margin_age_r <= '0;
      end

      if (in_adapt && handover_due && settled_in) begin
        settle_cnt_r <= (settle_cnt_r == '1) ? settle_cnt_r : settle_cnt_r + 1'b1;
      end else begin
        settle_cnt_r <= '0;
      end
      settle_seen_r <= in_adapt && settled;
      handed_r      <= in_adapt && handover_due;

      if (in_adapt && !freq_restart) begin
        freq_low_r   <= freq_low_nxt;
        freq_high_r  <= freq_high_nxt;
        steady_cnt_r <= (steady_cnt_r == '1) ? steady_cnt_r : steady_cnt_r + 1'b1;
      end else begin
        freq_low_r   <= i_freq;
        freq_high_r  <= i_freq;
        steady_cnt_r <= '0;
      end
    end
  end

  // OUTPUTS
  assign o_entry        = ra_entry;
  assign o_wait         = (ra_r == RA_WAIT);
  assign o_wait_nxt     = (ra_nxt == RA_WAIT);
  assign o_adapt        = (ra_r == RA_ADAPT);
  assign o_acquire_nxt  = (ra_nxt == RA_ACQUIRE);
  assign o_latch_nxt    = (ra_nxt == RA_LATCH);
  assign o_adapt_nxt    = (ra_nxt == RA_ADAPT);
  assign o_handover_due = handover_due;
  assign o_settled      = settled;
  assign o_p1_exit      = slave_p1_exit;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handed_r |-> (ra_r == RA_ADAPT))
  else $error("gdf_seq_stages: handover outside ADAPT");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) settle_seen_r |-> handed_r)
  else $error("gdf_seq_stages: settled before the handover");
`endif

  // One-expression forms for the formal proof
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!handed_r || (ra_r == RA_ADAPT));
      assert (!settle_seen_r || handed_r);
    end
  end
`endif

endmodule
