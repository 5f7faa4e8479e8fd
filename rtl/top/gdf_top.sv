// One end of the Gostyn-DFE link: transmit and receive signal processing on one clock.
module gdf_top
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 registers
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [12:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // AXI4-Stream transmit data in
    input  logic       i_tx_tvalid,
    output logic       o_tx_tready,
    input  logic [7:0] i_tx_tdata,

    // AXI4-Stream receive data out
    output logic       o_rx_tvalid,
    input  logic       i_rx_tready,
    output logic [7:0] o_rx_tdata,
    output logic [1:0] o_rx_tuser,

    // Analog front end
    input  logic              i_adc_valid,
    input  logic [ ADC_W-1:0] i_adc_data,
    input  logic              i_dac_strobe,
    output logic [ DAC_W-1:0] o_dac_data,
    output logic              o_tx_loop_timed,
    output logic [RATE_W-1:0] o_afe_rate,
    output logic [ PGA_W-1:0] o_pga_code,
    output logic              o_phase_req,
    output logic              o_phase_dir,
    input  logic              i_phase_ack,

    output logic o_link_up
);

  // RESETS
  logic soft_reset;
  logic dp_rst_n;

  // Soft reset comes from a register flop, so the combined reset is glitch free.
  assign dp_rst_n = i_rst_n & ~soft_reset;

  // SHARED STATE
  cfg_t                           cfg;
  mode_t                          mode;
  status_t                        status;
  events_t                        events;

  // REGISTER COMMANDS
  logic                           retrain_cmd;
  logic                           apply;
  logic                           const_apply;
  logic                           snap_req;
  logic        [ SNAP_ADDR_W-1:0] snap_raddr;
  logic        [      SNAP_W-1:0] snap_rdata;

  // TRANSMIT PATH
  logic                           txd_valid;
  logic        [    BITS_MAX-1:0] txd_data;
  logic                           txd_pop;
  logic                           tx_sym_valid;
  level_t                         tx_sym_level;
  idx_t                           tx_sym_idx;
  logic                           tx_data_active;
  logic                           tx_open;
  logic                           tx_drained;

  // RECEIVE FRONT END
  logic                           rx_valid;
  line_t                          rx_sample;
  idx_t                           rx_idx;
  logic                           rx_sym_strobe;
  logic        [            15:0] adc_power;
  logic        [NORM_SHIFT_W-1:0] norm_shift;
  logic        [  BETA_IDX_W-1:0] beta_index;
  logic        [             7:0] atten;

  // ECHO CANCELLER
  logic                           res_valid;
  line_t                          residual;
  idx_t                           res_idx;
  logic                           realign_overrun;
  logic signed [             3:0] realign_count;
  logic        [      SNAP_W-1:0] ec_snap_data;

  // EQUALIZER
  logic                           dec_valid;
  level_t                         dec_level;
  idx_t                           dec_idx;
  logic                           dec_data_const;
  const_e                         dec_const;
  z_t                             dec_z;
  z_t                             dec_err;
  logic                           dec_err_large;
  x_t                             dec_x_cursor;
  coef_t                          cm1;
  gain_t                          g;
  logic        [     G_EXP_W-1:0] g_exp;
  logic        [      SNAP_W-1:0] dfe_snap_data;
  logic                           slice_switch;
  idx_t                           slice_switch_idx;

  // TIMING
  logic                           te_valid;
  te_t                            te;
  coef_t                          beta_eff;
  logic                           step_done;
  logic                           beta_settled;
  logic                           dither_done;
  logic                           realign;
  logic                           realign_dir;
  logic        [            23:0] freq;
  logic signed [            15:0] phase_count;

  // ACTIVATION AND MONITOR
  logic                           rx_bits_valid;
  logic        [    BITS_MAX-1:0] rx_bits;
  idx_t                           rx_bits_idx;
  logic                           data_mode;
  cause_e                         cause;
  logic                           echo_conv;
  logic                           margin_ok;
  logic                           margin_entry;
  logic                           los;
  logic                           burst_active;
  logic                           burst_limit;
  logic                           g_release;
  logic                           g_steer;
  logic                           g_steer_up;
  logic                           suspect;
  logic                           snap_hold;
  logic                           snap_rd;
  logic        [ SNAP_ADDR_W-1:0] snap_addr;
  logic        [            15:0] mse;
  logic        [             7:0] snr;
  logic        [            15:0] resid_power;
  logic        [            15:0] input_power;
  logic                           snap_busy;
  idx_t                           snap_idx;

  // UNITS
  gdf_regs u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq),
      .o_cfg        (cfg),
      .o_soft_reset (soft_reset),
      .o_retrain_cmd(retrain_cmd),
      .o_apply      (apply),
      .o_const_apply(const_apply),
      .o_snap_req   (snap_req),
      .o_snap_raddr (snap_raddr),
      .i_snap_rdata (snap_rdata),
      .i_status     (status),
      .i_events     (events)
  );

  gdf_seq u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (dp_rst_n),
      .i_cfg             (cfg),
      .i_rx_valid        (rx_valid),
      .i_rx_idx          (rx_idx),
      .i_rx_bits_valid   (rx_bits_valid),
      .i_rx_bits         (rx_bits),
      .i_rx_bits_idx     (rx_bits_idx),
      .i_echo_conv       (echo_conv),
      .i_margin_ok       (margin_ok),
      .i_margin_entry    (margin_entry),
      .i_los             (los),
      .i_burst_limit     (burst_limit),
      .i_realign_overrun (realign_overrun),
      .i_tx_data_active  (tx_data_active),
      .i_tx_drained      (tx_drained),
      .i_beta_settled    (beta_settled),
      .i_dither_done     (dither_done),
      .i_freq            (freq),
      .i_retrain_cmd     (retrain_cmd),
      .i_apply           (apply),
      .i_const_apply     (const_apply),
      .o_mode            (mode),
      .o_slice_switch    (slice_switch),
      .o_slice_switch_idx(slice_switch_idx),
      .o_data_mode       (data_mode),
      .o_cause           (cause),
      .o_retrain_evt     (events.retrain),
      .o_data_up_evt     (events.data_up)
  );

  gdf_stream u_stream (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dp_rst_n         (dp_rst_n),
      .i_mode             (mode),
      .i_data_mode        (data_mode),
      .i_const_apply      (const_apply),
      .i_tx_tvalid        (i_tx_tvalid),
      .o_tx_tready        (o_tx_tready),
      .i_tx_tdata         (i_tx_tdata),
      .o_rx_tvalid        (o_rx_tvalid),
      .i_rx_tready        (i_rx_tready),
      .o_rx_tdata         (o_rx_tdata),
      .o_rx_tuser         (o_rx_tuser),
      .o_txd_valid        (txd_valid),
      .o_txd_data         (txd_data),
      .i_txd_pop          (txd_pop),
      .i_tx_open          (tx_open),
      .o_tx_drained       (tx_drained),
      .i_dec_valid        (dec_valid),
      .i_dec_level        (dec_level),
      .i_dec_idx          (dec_idx),
      .i_dec_data_const   (dec_data_const),
      .i_data_const       (dec_const),
      .i_suspect          (suspect),
      .o_rx_bits_valid    (rx_bits_valid),
      .o_rx_bits          (rx_bits),
      .o_rx_bits_idx      (rx_bits_idx),
      .o_tx_underrun_evt  (events.tx_underrun),
      .o_rx_overflow_evt  (events.rx_overflow),
      .o_tx_flush_drop_evt(events.tx_flush_drop)
  );

  gdf_tx u_tx (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_cfg        (cfg),
      .i_mode       (mode),
      .i_dac_strobe (i_dac_strobe),
      .o_dac_data   (o_dac_data),
      .i_txd_valid  (txd_valid),
      .i_txd_data   (txd_data),
      .o_txd_pop    (txd_pop),
      .o_sym_valid  (tx_sym_valid),
      .o_sym_level  (tx_sym_level),
      .o_sym_idx    (tx_sym_idx),
      .o_data_active(tx_data_active),
      .o_tx_open    (tx_open),
      .o_sat_dac    (events.sat[SAT_TX_DAC])
  );

  gdf_rxfe u_rxfe (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_cfg       (cfg),
      .i_mode      (mode),
      .i_adc_valid (i_adc_valid),
      .i_adc_data  (i_adc_data),
      .i_pga_code  (o_pga_code),
      .o_rx_valid  (rx_valid),
      .o_rx_sample (rx_sample),
      .o_rx_idx    (rx_idx),
      .o_sym_strobe(rx_sym_strobe),
      .o_adc_power (adc_power),
      .o_sat_undo  (events.sat[SAT_RX_UNDO]),
      .o_sat_dc    (events.sat[SAT_RX_DC]),
      .o_sat_mf    (events.sat[SAT_RX_MF])
  );

  gdf_agc u_agc (
      .i_clk         (i_clk),
      .i_rst_n       (dp_rst_n),
      .i_cfg         (cfg),
      .i_mode        (mode),
      .i_rx_valid    (rx_valid),
      .i_sym_strobe  (rx_sym_strobe),
      .i_adc_power   (adc_power),
      .i_res_valid   (res_valid),
      .i_residual    (residual),
      .i_g           (g),
      .i_burst_active(burst_active),
      .o_pga_code    (o_pga_code),
      .o_norm_shift  (norm_shift),
      .o_beta_index  (beta_index),
      .o_atten       (atten),
      .o_g_steer     (g_steer),
      .o_g_steer_up  (g_steer_up)
  );

  gdf_ec u_ec (
      .i_clk            (i_clk),
      .i_rst_n          (dp_rst_n),
      .i_cfg            (cfg),
      .i_mode           (mode),
      .i_tx_valid       (tx_sym_valid),
      .i_tx_level       (tx_sym_level),
      .i_tx_idx         (tx_sym_idx),
      .i_rx_valid       (rx_valid),
      .i_rx_sample      (rx_sample),
      .i_rx_idx         (rx_idx),
      .i_dfe_err_valid  (dec_valid),
      .i_dfe_err        (dec_err),
      .i_dfe_err_idx    (dec_idx),
      .i_dfe_err_large  (dec_err_large),
      .i_g_exp          (g_exp),
      .i_norm_shift     (norm_shift),
      .i_freeze         (burst_active),
      .i_snap_hold      (snap_hold),
      .i_realign        (realign),
      .i_realign_dir    (realign_dir),
      .i_step_done      (step_done),
      .i_step_dir       (o_phase_dir),
      .o_res_valid      (res_valid),
      .o_residual       (residual),
      .o_res_idx        (res_idx),
      .o_realign_overrun(realign_overrun),
      .o_realign_count  (realign_count),
      .i_snap_rd        (snap_rd),
      .i_snap_addr      (snap_addr),
      .o_snap_data      (ec_snap_data),
      .o_sat_coef       (events.sat[SAT_EC_COEF]),
      .o_sat_step       (events.sat[SAT_EC_STEP]),
      .o_sat_resid      (events.sat[SAT_EC_RESID]),
      .o_sat_err_clip   (events.sat[SAT_EC_ERR_CLIP])
  );

  gdf_dfe u_dfe (
      .i_clk             (i_clk),
      .i_rst_n           (dp_rst_n),
      .i_cfg             (cfg),
      .i_mode            (mode),
      .i_res_valid       (res_valid),
      .i_residual        (residual),
      .i_res_idx         (res_idx),
      .i_norm_shift      (norm_shift),
      .i_freeze          (burst_active),
      .i_g_release       (g_release),
      .i_g_steer         (g_steer),
      .i_g_steer_up      (g_steer_up),
      .i_snap_hold       (snap_hold),
      .i_slice_switch    (slice_switch),
      .i_slice_switch_idx(slice_switch_idx),
      .o_dec_valid       (dec_valid),
      .o_dec_level       (dec_level),
      .o_dec_idx         (dec_idx),
      .o_dec_data_const  (dec_data_const),
      .o_dec_const       (dec_const),
      .o_z               (dec_z),
      .o_err             (dec_err),
      .o_err_large       (dec_err_large),
      .o_x_cursor        (dec_x_cursor),
      .o_cm1             (cm1),
      .o_g               (g),
      .o_g_exp           (g_exp),
      .i_snap_rd         (snap_rd),
      .i_snap_addr       (snap_addr),
      .o_snap_data       (dfe_snap_data),
      .o_sat_x           (events.sat[SAT_DFE_X]),
      .o_sat_u           (events.sat[SAT_DFE_U]),
      .o_sat_z           (events.sat[SAT_DFE_Z]),
      .o_sat_err         (events.sat[SAT_DFE_ERR]),
      .o_sat_ffe         (events.sat[SAT_FFE_COEF]),
      .o_sat_fbf         (events.sat[SAT_FBF_COEF]),
      .o_sat_g           (events.sat[SAT_DFE_G])
  );

  gdf_ted u_ted (
      .i_clk         (i_clk),
      .i_rst_n       (dp_rst_n),
      .i_cfg         (cfg),
      .i_mode        (mode),
      .i_dec_valid   (dec_valid),
      .i_dec_level   (dec_level),
      .i_z           (dec_z),
      .i_x_cursor    (dec_x_cursor),
      .i_cm1         (cm1),
      .i_beta_index  (beta_index),
      .o_te_valid    (te_valid),
      .o_te          (te),
      .o_beta_eff    (beta_eff),
      .o_beta_settled(beta_settled),
      .o_sat_ted     (events.sat[SAT_TED])
  );

  gdf_tloop u_tloop (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_cfg        (cfg),
      .i_mode       (mode),
      .i_rx_valid   (rx_valid),
      .i_te_valid   (te_valid),
      .i_te         (te),
      .i_freeze     (burst_active),
      .o_phase_req  (o_phase_req),
      .o_phase_dir  (o_phase_dir),
      .i_phase_ack  (i_phase_ack),
      .o_step_done  (step_done),
      .o_dither_done(dither_done),
      .o_realign    (realign),
      .o_realign_dir(realign_dir),
      .o_freq       (freq),
      .o_phase_count(phase_count),
      .o_sat_int    (events.sat[SAT_TLOOP_INT]),
      .o_sat_out    (events.sat[SAT_TLOOP_OUT])
  );

  gdf_mon u_mon (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_cfg           (cfg),
      .i_mode          (mode),
      .i_adc_valid     (i_adc_valid),
      .i_adc_data      (i_adc_data),
      .i_rx_valid      (rx_valid),
      .i_rx_sample     (rx_sample),
      .i_res_valid     (res_valid),
      .i_residual      (residual),
      .i_dec_valid     (dec_valid),
      .i_dec_data_const(dec_data_const),
      .i_dec_idx       (dec_idx),
      .i_err           (dec_err),
      .i_err_large     (dec_err_large),
      .i_x_cursor      (dec_x_cursor),
      .i_g_exp         (g_exp),
      .i_norm_shift    (norm_shift),
      .o_echo_conv     (echo_conv),
      .o_margin_ok     (margin_ok),
      .o_margin_entry  (margin_entry),
      .o_los           (los),
      .o_burst_active  (burst_active),
      .o_burst_limit   (burst_limit),
      .o_burst_start   (events.burst_start),
      .o_g_release     (g_release),
      .o_suspect       (suspect),
      .o_mse           (mse),
      .o_snr           (snr),
      .o_resid_power   (resid_power),
      .o_input_power   (input_power),
      .i_snap_req      (snap_req),
      .o_snap_hold     (snap_hold),
      .o_snap_rd       (snap_rd),
      .o_snap_addr     (snap_addr),
      .i_ec_snap_data  (ec_snap_data),
      .i_dfe_snap_data (dfe_snap_data),
      .i_snap_raddr    (snap_raddr),
      .o_snap_rdata    (snap_rdata),
      .o_snap_busy     (snap_busy),
      .o_snap_idx      (snap_idx),
      .o_snap_done     (events.snap_done),
      .o_sat_mon       (events.sat[SAT_MON])
  );

  // STATUS
  always_comb begin
    status                = '0;
    status.phase          = mode.phase;
    status.cause          = cause;
    status.data_mode      = data_mode;
    status.tx_data_active = tx_data_active;
    status.rx_data_active = dec_data_const;
    status.rx_invert      = mode.rx_invert;
    status.echo_conv      = echo_conv;
    status.margin_ok      = margin_ok;
    status.los            = los;
    status.burst_active   = burst_active;
    status.pga_code       = o_pga_code;
    status.norm_shift     = norm_shift;
    status.beta_index     = beta_index;
    status.atten          = atten;
    status.g              = g;
    status.cm1            = cm1;
    status.beta_eff       = beta_eff;
    status.mse            = mse;
    status.snr            = snr;
    status.resid_power    = resid_power;
    status.input_power    = input_power;
    status.freq           = freq;
    status.phase_count    = phase_count;
    status.realign_count  = realign_count;
    status.snap_busy      = snap_busy;
    status.snap_idx       = snap_idx;
  end

  // FRONT END CONTROLS
  // The front end takes a new rate only while the block sends nothing. The
  // shaping filter still rings for a few symbols after the quiet state starts,
  // so the rate follows only after QUIET_SETTLE receive symbols of it.
  localparam int QUIET_SETTLE = 8;
  localparam int QUIET_COUNT_W = $clog2(QUIET_SETTLE + 1);

  logic [RATE_W-1:0] afe_rate_r;
  logic [QUIET_COUNT_W-1:0] quiet_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_count_r <= '0;
    end else if (mode.phase != PHASE_QUIET) begin
      quiet_count_r <= '0;
    end else if (rx_valid && (quiet_count_r != QUIET_COUNT_W'(QUIET_SETTLE))) begin
      quiet_count_r <= quiet_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      afe_rate_r <= '0;
    end else if (quiet_count_r == QUIET_COUNT_W'(QUIET_SETTLE)) begin
      afe_rate_r <= cfg.common.rate;
    end
  end

  assign o_afe_rate      = afe_rate_r;
  assign o_tx_loop_timed = mode.loop_timed;
  assign o_link_up       = data_mode;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ports_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_rx_tvalid)
  else $error("bus ready or receive beat offered in a hard reset");

  a_datapath_quiet_in_reset :
  assert property (@(posedge i_clk) !dp_rst_n |-> !o_tx_tready && !o_phase_req)
  else $error("transmit ready or phase request in a hard or soft reset");
`endif

endmodule
