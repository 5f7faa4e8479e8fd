// Reachability harness of the sequencer: short timers, a tick every other cycle and free bits.
module gdf_seq_cover_harness
  import gdf_pkg::*;
#(
    parameter bit MASTER = 1'b1,
    parameter int OPEN_LIMIT = SEQ_OPEN_LIMIT,
    parameter bit MISSED = 1'b0  // cover the missed-marker retrain instead of data mode
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_rx_bit,
    input logic i_los,
    input logic i_tx_data_active,
    input logic i_beta_settled,
    input logic i_dither_done
);

  localparam logic [TIMER_W-1:0] SHORT = TIMER_W'(1);
  localparam logic [TIMER_W-1:0] NEVER = '1;

  // CONFIGURATION
  // Every stage timer is one tick and every limit is out of reach, so the depth is spent on
  // the pattern runs and the marker, which no setting shortens.
  cfg_t cfg;

  always_comb begin
    cfg                   = '0;
    cfg.common.master     = MASTER;
    cfg.common.data_const = CONST_PAM4;
    cfg.seq.quiet_time    = SHORT;
    cfg.seq.p1_time       = SHORT;
    cfg.seq.p1_limit      = NEVER;
    cfg.seq.p2_limit      = NEVER;
    cfg.seq.p3a_time      = SHORT;
    cfg.seq.p3b_limit     = NEVER;
    cfg.seq.agc_time      = SHORT;
    cfg.seq.gear_time_1   = SHORT;
    cfg.seq.gear_time_2   = SHORT;
    cfg.seq.gear_time_3   = SHORT;
    cfg.seq.handover_time = SHORT;
    cfg.seq.ready_count   = 16'd1;
    cfg.seq.margin_time   = NEVER;
    cfg.seq.settle_time   = SHORT;
  end

  // ENVIRONMENT
  // Reset in the first cycle only. Ticks come every other cycle and a decoded bit every
  // cycle, far denser than any rate, so that the pattern runs fit the depth.
  logic started_r = 1'b0;
  logic tick_r;
  idx_t rx_idx_r;
  idx_t bits_idx_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      tick_r     <= 1'b0;
      rx_idx_r   <= '0;
      bits_idx_r <= '0;
    end else begin
      tick_r     <= !tick_r;
      rx_idx_r   <= rx_idx_r + idx_t'(tick_r);
      bits_idx_r <= bits_idx_r + 1'b1;
    end
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  mode_t  mode;
  logic   unused_slice_switch;
  idx_t   unused_slice_switch_idx;
  logic   data_mode;
  cause_e cause;
  logic   retrain_evt;
  logic   data_up_evt;

  gdf_seq #(
      .OPEN_LIMIT(OPEN_LIMIT)
  ) u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_rx_valid        (tick_r),
      .i_rx_idx          (rx_idx_r),
      .i_rx_bits_valid   (started_r),
      .i_rx_bits         (BITS_MAX'(i_rx_bit)),
      .i_rx_bits_idx     (bits_idx_r),
      .i_echo_conv       (1'b1),
      .i_margin_ok       (1'b1),
      .i_margin_entry    (1'b1),
      .i_los             (i_los),
      .i_burst_limit     (1'b0),
      .i_realign_overrun (1'b0),
      .i_tx_data_active  (i_tx_data_active),
      .i_tx_drained      (1'b0),
      .i_beta_settled    (i_beta_settled),
      .i_dither_done     (i_dither_done),
      .i_freq            ('0),
      .i_retrain_cmd     (1'b0),
      .i_apply           (1'b0),
      .i_const_apply     (1'b0),
      .o_mode            (mode),
      .o_slice_switch    (unused_slice_switch),
      .o_slice_switch_idx(unused_slice_switch_idx),
      .o_data_mode       (data_mode),
      .o_cause           (cause),
      .o_retrain_evt     (retrain_evt),
      .o_data_up_evt     (data_up_evt)
  );

  // REACHABILITY
  logic retrained_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retrained_r <= 1'b0;
    end else if (retrain_evt) begin
      retrained_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !retrained_r && !MISSED) begin
      cover (data_up_evt && data_mode && (mode.phase == PHASE_4) && (mode.master == MASTER));
    end
    if (i_rst_n && !retrained_r && MISSED) begin
      cover (retrain_evt && (cause == CAUSE_MISSED_MARKER) && (mode.master == MASTER));
    end
  end

endmodule
