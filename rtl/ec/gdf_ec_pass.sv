// Echo canceller pass control: pairing, realign, gears, settling, leakage and the learning hold.
module gdf_ec_pass
  import gdf_pkg::*;
#(
    parameter int RECORDS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t  i_cfg,
    input mode_t i_mode,

    // Pass start
    input logic                                    i_rx_valid,
    input idx_t                                    i_rx_idx,
    input logic                                    i_freeze,
    input logic                                    i_snap_hold,
    input logic                                    i_realign,
    input logic                                    i_realign_dir,
    input logic                                    i_step_done,
    input logic                                    i_tx_seen,
    input logic        [$clog2(EC_HIST_DEPTH)-1:0] i_last_addr,
    input logic signed [           EC_STEPS_W-1:0] i_comp,
    input logic                                    i_learns,

    // Controls of the pass, valid with i_rx_valid
    output logic                                    o_clear,
    output logic                                    o_set,
    output logic                                    o_paired,
    output logic signed [                      3:0] o_pos,
    output logic        [$clog2(EC_HIST_DEPTH)-1:0] o_addr,
    output logic                                    o_ahead,
    output logic                                    o_realign,
    output logic                                    o_realign_up,
    output logic                                    o_adapt,
    output logic                                    o_leak,
    output logic                                    o_step_leak,
    output logic        [              SHIFT_W-1:0] o_mu_shift,
    output logic        [                      4:0] o_delay,
    output logic                                    o_count_ok,
    output logic                                    o_learn_ok,

    // Records of earlier passes
    input  logic        [$clog2(RECORDS)-1:0] i_lookup_slot,
    output logic signed [                3:0] o_record_pos,
    output logic                              o_record_en,
    output logic                              o_record_ahead,

    output logic signed [3:0] o_realign_count,
    output logic              o_realign_overrun
);

  localparam int DEPTH = EC_HIST_DEPTH;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = 5;  // passes since pairing, saturating
  localparam int REC_W = $clog2(RECORDS);
  localparam int RANGE = EC_REALIGN_RANGE;
  localparam int SPACE_W = 5;
  localparam int SETTLE_W = EC_SETTLE_W;
  localparam int SETTLE_TIME_LSB = EC_SETTLE_UNIT;
  localparam int SETTLE_COUNT_W = 8 + EC_SETTLE_UNIT + (1 << EC_SETTLE_W) - 1;
  localparam int LEARN_HOLD_W = 8 + EC_LEARN_HOLD_UNIT;

  typedef logic signed [3:0] pos_t;
  typedef logic signed [EC_STEPS_W-1:0] steps_t;

  // PASS START
  logic                      quiet;

  logic                      paired_r;
  logic [        ADDR_W-1:0] pair_addr_r;
  pos_t                      realign_pos_r;
  logic [       COUNT_W-1:0] pass_count_r;
  logic                      pend_r;
  logic                      pend_up_r;
  logic [               7:0] boost_r;
  logic [               7:0] leak_count_r;
  logic [               7:0] step_leak_count_r;
  logic [      SETTLE_W-1:0] settle_r;
  logic [SETTLE_COUNT_W-1:0] settle_count_r;
  logic [  LEARN_HOLD_W-1:0] hold_r;
  logic [        GEAR_W-1:0] hold_gear_r;
  logic                      hold_dfe_r;
  logic                      learned_r;
  pos_t                      record_r          [RECORDS];
  logic                      record_en_r       [RECORDS];  // the pass subtracted its estimate
  logic                      record_ahead_r    [RECORDS];  // tap 0 of the pass was not sent yet

  logic                      pend;
  logic                      pend_up;
  logic                      pass_clear;
  logic                      pass_set;
  logic                      pass_paired;
  logic                      realign_try;
  pos_t                      realign_next;
  logic                      realign_ok;
  logic                      overrun;
  pos_t                      pos_new;
  logic [        ADDR_W-1:0] addr_new;
  logic [          ADDR_W:0] addr_sum;
  logic [       COUNT_W-1:0] count_new;
  logic [        ADDR_W-1:0] next_addr;
  logic                      ahead;
  logic                      boost_load;
  logic [               7:0] boost_eff;
  logic                      boosted;
  logic [        GEAR_W-1:0] gear;
  logic [       SHIFT_W-1:0] mu_gear;
  logic [         SHIFT_W:0] mu_sum;
  logic [       SHIFT_W-1:0] mu_shift;
  logic                      comp_restart;
  logic                      learn_ok;
  logic                      settle_pass;
  logic                      settle_restart;
  logic                      settle_counting;
  logic [SETTLE_COUNT_W-1:0] settle_count;
  logic [SETTLE_COUNT_W-1:0] settle_limit;
  logic                      settle_up;
  logic                      adapt;
  logic                      leak_on;
  logic                      leak_pass;
  logic                      step_leak_on;
  logic                      step_leak_pass;
  logic [               4:0] delay;

  assign quiet   = i_mode.phase == PHASE_QUIET;
  assign pend    = pend_r || i_realign;
  assign pend_up = i_realign ? i_realign_dir : pend_up_r;

  always_comb begin
    pass_clear   = quiet || (!paired_r && !i_tx_seen);
    pass_set     = !quiet && !paired_r && i_tx_seen;
    pass_paired  = !quiet && paired_r;

    // realign
    realign_try  = pend && pass_paired;
    realign_next = pend_up ? realign_pos_r + 4'sd1 : realign_pos_r - 4'sd1;
    realign_ok   = realign_try && realign_next >= -4'(RANGE) && realign_next <= 4'(RANGE);
    overrun      = realign_try && !realign_ok;

    // pairing
    pos_new      = '0;
    addr_new     = pair_addr_r;
    addr_sum     = '0;
    count_new    = '0;
    if (pass_set) begin
      addr_sum  = (ADDR_W + 1)'(i_last_addr) + (ADDR_W + 1)'(DEPTH - EC_PAIR_MARGIN);
      count_new = COUNT_W'(1);
    end else if (pass_paired) begin
      pos_new  = realign_ok ? realign_next : realign_pos_r;
      addr_sum = (ADDR_W + 1)'(pair_addr_r) + (ADDR_W + 1)'(1);
      if (realign_ok) begin
        addr_sum = pend_up ? addr_sum + 1'b1 : addr_sum - 1'b1;
      end
      count_new = (pass_count_r == '1) ? pass_count_r : pass_count_r + 1'b1;
    end
    if (pass_set || pass_paired) begin
      addr_new = (addr_sum >= (ADDR_W + 1)'(DEPTH)) ? ADDR_W'(addr_sum - (ADDR_W + 1)'(DEPTH))
                                                    : ADDR_W'(addr_sum);
    end

    // Tap 0 may pair with the symbol after the newest one written, which was not sent when
    // the sample was taken. That tap then multiplies zero.
    next_addr  = (i_last_addr == ADDR_W'(DEPTH - 1)) ? '0 : i_last_addr + 1'b1;
    ahead      = pass_paired && addr_new == next_addr;

    // boost and gear
    boost_load = i_step_done && i_mode.master;
    boost_eff  = boost_load ? i_cfg.ec.step_boost_count : boost_r;
    boosted    = boost_eff != '0;
    gear       = i_mode.ec_gear;
    if (boosted && i_cfg.ec.step_boost_gear < i_mode.ec_gear) begin
      gear = i_cfg.ec.step_boost_gear;
    end
    unique case (gear)
      2'd0: mu_gear = i_cfg.ec.mu_shift_0;
      2'd1: mu_gear = i_cfg.ec.mu_shift_1;
      2'd2: mu_gear = i_cfg.ec.mu_shift_2;
      2'd3: mu_gear = i_cfg.ec.mu_shift_3;
    endcase

    // adaptation, settling and leakage
    adapt = !pass_clear && i_mode.ec_enable && i_mode.ec_adapt && !i_freeze && !i_snap_hold;

    // Until the step taps have learned, a master step restarts the settling, because the
    // canceller has to follow the step alone.
    comp_restart = i_comp != '0 && !learned_r;
    learn_ok = hold_r >= {i_cfg.ec.step_learn_hold, EC_LEARN_HOLD_UNIT'(0)};
    settle_pass = adapt && !boosted && !comp_restart && i_mode.ec_err_dfe &&
        i_mode.ec_gear == GEAR_W'(3) && i_mode.phase == PHASE_4;
    settle_restart = comp_restart || (adapt && !boosted && !settle_pass);
    settle_count = settle_count_r + 1'b1;
    settle_limit = SETTLE_COUNT_W'(i_cfg.ec.settle_time) << (SETTLE_TIME_LSB + 32'(settle_r));
    settle_counting = settle_pass && settle_r < i_cfg.ec.settle_max;
    settle_up = settle_counting && settle_count >= settle_limit;
    mu_sum = (SHIFT_W + 1)'(mu_gear);
    if (settle_pass) begin
      mu_sum = mu_sum + (SHIFT_W + 1)'(settle_r);
    end
    mu_shift = mu_sum[SHIFT_W] ? '1 : mu_sum[SHIFT_W-1:0];

    leak_on = adapt && i_cfg.ec.leak_interval != '0;
    leak_pass = leak_on && (leak_count_r >= i_cfg.ec.leak_interval - 8'd1);
    step_leak_on = adapt && i_cfg.ec.step_leak_interval != '0;
    step_leak_pass = step_leak_on && (step_leak_count_r >= i_cfg.ec.step_leak_interval - 8'd1);

    delay = i_mode.ec_err_dfe ? 5'(EC_DFE_ERR_DELAY) : 5'(EC_OWN_ERR_DELAY);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paired_r          <= 1'b0;
      pair_addr_r       <= '0;
      realign_pos_r     <= '0;
      pass_count_r      <= '0;
      pend_r            <= 1'b0;
      pend_up_r         <= 1'b0;
      boost_r           <= '0;
      leak_count_r      <= '0;
      step_leak_count_r <= '0;
      settle_r          <= '0;
      settle_count_r    <= '0;
      hold_r            <= '0;
      hold_gear_r       <= '0;
      hold_dfe_r        <= 1'b0;
    end else if (i_rx_valid) begin
      hold_gear_r <= i_mode.ec_gear;
      hold_dfe_r <= i_mode.ec_err_dfe;
      pend_r <= 1'b0;
      boost_r <= boosted ? boost_eff - 8'd1 : boost_eff;
      if (pass_clear) begin
        paired_r          <= 1'b0;
        realign_pos_r     <= '0;
        pass_count_r      <= '0;
        leak_count_r      <= '0;
        step_leak_count_r <= '0;
        settle_r          <= '0;
        settle_count_r    <= '0;
        hold_r            <= '0;
      end else begin
        paired_r      <= 1'b1;
        pair_addr_r   <= addr_new;
        realign_pos_r <= pos_new;
        pass_count_r  <= count_new;
        if (leak_on) begin
          leak_count_r <= leak_pass ? '0 : leak_count_r + 8'd1;
        end
        if (step_leak_on) begin
          step_leak_count_r <= step_leak_pass ? '0 : step_leak_count_r + 8'd1;
        end
        if (settle_up || settle_restart) begin
          settle_count_r <= '0;
        end else if (settle_counting) begin
          settle_count_r <= settle_count;
        end
        if (settle_restart) begin
          settle_r <= '0;
        end else if (settle_up) begin
          settle_r <= settle_r + 1'b1;
        end
        if (i_mode.ec_gear != hold_gear_r || i_mode.ec_err_dfe != hold_dfe_r) begin
          hold_r <= '0;
        end else if (adapt && hold_r != '1) begin
          hold_r <= hold_r + 1'b1;
        end
      end
    end else begin
      if (i_realign) begin
        pend_r    <= 1'b1;
        pend_up_r <= i_realign_dir;
      end
      if (boost_load) begin
        boost_r <= i_cfg.ec.step_boost_count;
      end
    end
  end

  // PASS RECORDS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RECORDS; r++) begin
        record_r[r]       <= '0;
        record_en_r[r]    <= 1'b0;
        record_ahead_r[r] <= 1'b0;
      end
    end else if (i_rx_valid) begin
      record_r[i_rx_idx[REC_W-1:0]]       <= pos_new;
      record_en_r[i_rx_idx[REC_W-1:0]]    <= i_mode.ec_enable;
      record_ahead_r[i_rx_idx[REC_W-1:0]] <= ahead;
    end
  end

  assign o_record_pos   = record_r[i_lookup_slot];
  assign o_record_en    = record_en_r[i_lookup_slot];
  assign o_record_ahead = record_ahead_r[i_lookup_slot];

  // REALIGN AND LEARNED FLAG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_realign_overrun <= 1'b0;
    end else begin
      o_realign_overrun <= i_rx_valid && overrun;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      learned_r <= 1'b0;
    end else if (i_rx_valid && pass_clear) begin
      learned_r <= 1'b0;
    end else if (i_learns) begin
      learned_r <= 1'b1;
    end
  end

  // OUTPUTS
  assign o_clear         = pass_clear;
  assign o_set           = pass_set;
  assign o_paired        = paired_r;
  assign o_pos           = pos_new;
  assign o_addr          = addr_new;
  assign o_ahead         = ahead;
  assign o_realign       = realign_ok;
  assign o_realign_up    = pend_up;
  assign o_adapt         = adapt;
  assign o_leak          = leak_pass;
  assign o_step_leak     = step_leak_pass;
  assign o_mu_shift      = mu_shift;
  assign o_delay         = delay;
  assign o_count_ok      = count_new > COUNT_W'(delay);
  assign o_learn_ok      = learn_ok;
  assign o_realign_count = realign_pos_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // spacing of receive symbols
  logic [SPACE_W-1:0] space_r;
  logic               rx_seen_r;
  idx_t               rx_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      space_r   <= '1;
      rx_seen_r <= 1'b0;
      rx_last_r <= '0;
    end else if (i_rx_valid) begin
      space_r   <= SPACE_W'(1);
      rx_seen_r <= 1'b1;
      rx_last_r <= i_rx_idx;
    end else if (space_r != '1) begin
      space_r <= space_r + 1'b1;
    end
  end

  // tap 0 is at most one symbol ahead of the newest one written
  logic [ADDR_W:0] ahead_sum;
  logic [ADDR_W:0] ahead_dist;
  assign ahead_sum = (ADDR_W + 1)'(addr_new) + (ADDR_W + 1)'(DEPTH) - (ADDR_W + 1)'(i_last_addr);
  assign ahead_dist = (ahead_sum >= (ADDR_W + 1)'(DEPTH)) ? ahead_sum - (ADDR_W + 1)'(DEPTH)
                                                          : ahead_sum;

  a_tap0_at_most_one_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rx_valid && pass_paired |->
                   ahead_dist <= (ADDR_W + 1)'(1) || ahead_dist >= (ADDR_W + 1)'(DEPTH / 2));
  a_rx_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rx_valid && rx_seen_r |-> space_r >= SPACE_W'(EC_MIN_SPACING));
  a_realign_between_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) realign_pos_r != $past(
      realign_pos_r
  ) |-> $past(
      i_rx_valid
  ) || $past(
      !i_rst_n
  ));
  a_rx_index_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rx_valid && paired_r |-> i_rx_idx == rx_last_r + 1'b1);
  a_one_realign_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_realign && !i_rx_valid |-> !pend_r);
`endif

endmodule
