// Two sequencers, a master and a slave, joined by an in-band channel in each direction.
module gdf_seq_pair
  import gdf_pkg::*;
#(
    parameter int PATTERN_DELAY = 1,  // symbols of one word before the far end's detector shows it
    parameter int MARKER_DELAY  = 1,  // symbols from the first marker symbol to its detection
    parameter int DATA_DELAY    = 2,  // symbols from the first marker symbol to i_tx_data_active
    parameter int READY_MAX     = 2,  // largest ready_count the bounds cover
    parameter int SENT_SLACK    = 3,
    parameter int SWITCH_SLACK  = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,  // common.master is set per end
    input logic i_rx_valid,  // receive tick of both ends

    input logic [1:0] i_echo_conv,  // bit 0 is the master, bit 1 the slave
    input logic [1:0] i_margin_ok,
    input logic [1:0] i_los,
    input logic [1:0] i_beta_settled,
    input logic [1:0] i_dither_done,
    input logic [1:0] i_noise,  // line bit while the far end sends no pattern
    input logic [1:0] i_free_valid,  // proof only, detector reports outside phase 3B
    input idx_t [1:0] i_free_idx,

    output mode_t [ 1:0] o_mode,
    output logic  [ 1:0] o_data_mode,
    output logic  [ 1:0] o_ready,
    output logic  [ 1:0] o_sent,
    output logic  [ 1:0] o_switched,
    output logic  [15:0] o_ready_ticks
);

  // Counted from the tick at which the later end is ready, both ends have sent their marker
  // after SENT_BOUND ticks and taken the far marker after SWITCH_BOUND ticks. An end whose
  // far end sent the ready word for less than PATTERN_DELAY symbols waits for the marker
  // instead of its ready count, hence the larger of the two.
  localparam int WAIT_MAX = (READY_MAX > MARKER_DELAY) ? READY_MAX : MARKER_DELAY;
  localparam int SENT_BOUND = PATTERN_DELAY + WAIT_MAX + SENT_SLACK;
  localparam int SWITCH_BOUND = SENT_BOUND + MARKER_DELAY + SWITCH_SLACK;
  localparam int CNT_W = 16;

  cfg_t                  cfg             [2];
  mode_t                 mode            [2];
  logic                  slice_switch    [2];
  idx_t                  slice_switch_idx[2];
  logic                  data_mode       [2];
  cause_e                cause           [2];
  logic                  retrain_evt     [2];
  logic                  data_up_evt     [2];
  logic                  tx_data_active  [2];
  logic                  bits_valid      [2];
  logic   [BITS_MAX-1:0] bits            [2];
  idx_t                  bits_idx        [2];
  logic                  det_clear       [2];

  always_comb begin
    cfg[0] = i_cfg;
    cfg[1] = i_cfg;
    cfg[0].common.master = 1'b1;
    cfg[1].common.master = 1'b0;
  end

  // ENDS
  gdf_seq u_master (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg[0]),
      .i_rx_valid        (i_rx_valid),
      .i_rx_idx          ('0),
      .i_rx_bits_valid   (bits_valid[0]),
      .i_rx_bits         (bits[0]),
      .i_rx_bits_idx     (bits_idx[0]),
      .i_echo_conv       (i_echo_conv[0]),
      .i_margin_ok       (i_margin_ok[0]),
      .i_margin_entry    (i_margin_ok[0]),
      .i_los             (i_los[0]),
      .i_burst_limit     (1'b0),
      .i_realign_overrun (1'b0),
      .i_tx_data_active  (tx_data_active[0]),
      .i_tx_drained      (1'b0),
      .i_beta_settled    (i_beta_settled[0]),
      .i_dither_done     (i_dither_done[0]),
      .i_freq            ('0),
      .i_retrain_cmd     (1'b0),
      .i_apply           (1'b0),
      .i_const_apply     (1'b0),
      .o_mode            (mode[0]),
      .o_slice_switch    (slice_switch[0]),
      .o_slice_switch_idx(slice_switch_idx[0]),
      .o_data_mode       (data_mode[0]),
      .o_cause           (cause[0]),
      .o_retrain_evt     (retrain_evt[0]),
      .o_data_up_evt     (data_up_evt[0])
  );

  gdf_seq u_slave (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg[1]),
      .i_rx_valid        (i_rx_valid),
      .i_rx_idx          ('0),
      .i_rx_bits_valid   (bits_valid[1]),
      .i_rx_bits         (bits[1]),
      .i_rx_bits_idx     (bits_idx[1]),
      .i_echo_conv       (i_echo_conv[1]),
      .i_margin_ok       (i_margin_ok[1]),
      .i_margin_entry    (i_margin_ok[1]),
      .i_los             (i_los[1]),
      .i_burst_limit     (1'b0),
      .i_realign_overrun (1'b0),
      .i_tx_data_active  (tx_data_active[1]),
      .i_tx_drained      (1'b0),
      .i_beta_settled    (i_beta_settled[1]),
      .i_dither_done     (i_dither_done[1]),
      .i_freq            ('0),
      .i_retrain_cmd     (1'b0),
      .i_apply           (1'b0),
      .i_const_apply     (1'b0),
      .o_mode            (mode[1]),
      .o_slice_switch    (slice_switch[1]),
      .o_slice_switch_idx(slice_switch_idx[1]),
      .o_data_mode       (data_mode[1]),
      .o_cause           (cause[1]),
      .o_retrain_evt     (retrain_evt[1]),
      .o_data_up_evt     (data_up_evt[1])
  );

  assign det_clear[0] = u_master.det_clear;
  assign det_clear[1] = u_slave.det_clear;

  // TRANSMITTERS
  // The sequencer's tick is the cycle after i_rx_valid. Its mode in that cycle is what the end
  // sends during the symbol, and every channel register moves at the end of it.
  logic tick_r;
  logic [1:0] word_on;  // a pattern word on the line
  logic [1:0] marker_on;  // the marker, then data
  logic [PAT_WORDS-1:0] word_sel[2];
  logic [7:0] marker_count_r[2];  // symbols since the marker started, saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= 1'b0;
    end else begin
      tick_r <= i_rx_valid;
    end
  end

  for (genvar x = 0; x < 2; x++) begin : g_tx
    assign word_on[x] = (mode[x].tx_src == TXSRC_PATTERN) && (mode[x].tx_pattern != PAT_MARKER);
    assign marker_on[x] = ((mode[x].tx_src == TXSRC_PATTERN) && (mode[x].tx_pattern == PAT_MARKER)) ||
        (mode[x].tx_src == TXSRC_DATA);
    assign word_sel[x] = PAT_WORDS'(1) << mode[x].tx_pattern;

    // The transmitter sends the marker and the idle gap, then switches to data.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        marker_count_r[x] <= '0;
        tx_data_active[x] <= 1'b0;
      end else if (!marker_on[x]) begin
        marker_count_r[x] <= '0;
        tx_data_active[x] <= 1'b0;
      end else if (tick_r) begin
        if (marker_count_r[x] != '1) begin
          marker_count_r[x] <= marker_count_r[x] + 1'b1;
        end
        tx_data_active[x] <= tx_data_active[x] || (32'(marker_count_r[x]) + 1 >= DATA_DELAY);
      end
    end
  end

  // CHANNELS
`ifdef FORMAL
  // Each detector is free except in its own phase 3B, where it shows exactly what the far
  // end sends: a word once it has run PATTERN_DELAY symbols since the last clear, and the
  // marker MARKER_DELAY symbols after it started unless a clear came in between.
  logic [7:0] run_r[2];  // symbols of the same word into this end since its last clear
  logic [PAT_WORDS-1:0] run_word_r[2];
  logic [1:0] marker_lost_r;
  logic [1:0] marker_fire_r;

  for (genvar y = 0; y < 2; y++) begin : g_rx
    localparam int X = 1 - y;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        run_r[y]         <= '0;
        run_word_r[y]    <= '0;
        marker_lost_r[y] <= 1'b0;
        marker_fire_r[y] <= 1'b0;
      end else begin
        marker_fire_r[y] <= 1'b0;
        if (tick_r) begin
          run_word_r[y] <= word_on[X] ? word_sel[X] : '0;
          if (det_clear[y] || !word_on[X]) begin
            run_r[y] <= '0;
          end else if (word_sel[X] != run_word_r[y]) begin
            run_r[y] <= 8'd1;
          end else if (run_r[y] != '1) begin
            run_r[y] <= run_r[y] + 1'b1;
          end
          marker_lost_r[y] <= marker_on[X] && (marker_lost_r[y] || det_clear[y]);
          marker_fire_r[y] <= marker_on[X] && !marker_lost_r[y] && !det_clear[y] &&
              (32'(marker_count_r[X]) + 1 == MARKER_DELAY);
        end
      end
    end
  end

  // The stand-in detector reports what the bit index says: words in bits 2:0 and the
  // marker in bit 6. Before 3B it may miss anything and report the other words at will, but
  // it reports the ready word and the marker only when the far end sends them.
  logic [PAT_WORDS-1:0] expect_present[2];

  for (genvar y = 0; y < 2; y++) begin : g_bits
    assign expect_present[y] = (32'(run_r[y]) >= PATTERN_DELAY) ? run_word_r[y] : '0;
    assign bits[y] = '0;
    assign bits_valid[y] = (mode[y].phase == PHASE_3B) || i_free_valid[y];
    assign bits_idx[y] = (mode[y].phase == PHASE_3B) ?
        {1'b0, marker_fire_r[y], 3'b000, expect_present[y]} : i_free_idx[y];
  end

  always_comb begin
    for (int y = 0; y < 2; y++) begin
      if (i_free_valid[y]) begin
        assume (!i_free_idx[y][PAT_READY] || expect_present[y][PAT_READY]);
        assume (!i_free_idx[y][6] || marker_fire_r[y]);
        assume (i_free_idx[y][7:3] == '0);
      end
    end
  end
`else
  // Bit channel into the real detector: one descrambled bit a symbol, the word most
  // significant bit first, the marker followed by idle ones, and noise otherwise.
  localparam logic [PAT_W-1:0] WORDS[PAT_WORDS] = '{
      PAT_WORD_NOT_READY,
      PAT_WORD_READY,
      PAT_WORD_ECHO_CONV
  };

  logic [3:0] word_pos_r[2];
  logic [PAT_WORDS-1:0] word_last_r[2];
  logic line_bit[2];

  for (genvar x = 0; x < 2; x++) begin : g_line
    localparam int Y = 1 - x;

    always_comb begin
      line_bit[x] = i_noise[x];
      if (word_on[x]) begin
        line_bit[x] = WORDS[mode[x].tx_pattern][4'd15-((word_sel[x] == word_last_r[x]) ? word_pos_r[x] : 4'd0)];
      end else if (marker_on[x] && (marker_count_r[x] < 8'(MARKER_W))) begin
        line_bit[x] = MARKER_WORD[5'(MARKER_W-1-32'(marker_count_r[x]))];
      end else if (marker_on[x] && (marker_count_r[x] < 8'(MARKER_W + DATA_SWITCH_GAP))) begin
        line_bit[x] = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        word_pos_r[x]  <= '0;
        word_last_r[x] <= '0;
        bits_valid[Y]  <= 1'b0;
        bits[Y]        <= '0;
        bits_idx[Y]    <= '0;
      end else begin
        bits_valid[Y] <= tick_r;
        if (tick_r) begin
          word_last_r[x] <= word_on[x] ? word_sel[x] : '0;
          word_pos_r[x]  <= (word_on[x] && (word_sel[x] == word_last_r[x])) ? word_pos_r[x] + 1'b1 : 4'd1;
          bits[Y] <= BITS_MAX'(line_bit[x]);
          bits_idx[Y] <= bits_idx[Y] + 1'b1;
        end
      end
    end
  end
`endif

  // READY EXCHANGE
  logic [1:0] ready_r;  // in 3B with both flags at a tick, and since then
  logic [1:0] sent_r;
  logic [1:0] switched_r;
  logic [1:0] session;  // in 3B or 4
  logic [CNT_W-1:0] ready_ticks_r;  // ticks since both ends are ready

  for (genvar x = 0; x < 2; x++) begin : g_exchange
    assign session[x] = (mode[x].phase == PHASE_3B) || (mode[x].phase == PHASE_4);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ready_r[x]    <= 1'b0;
        sent_r[x]     <= 1'b0;
        switched_r[x] <= 1'b0;
      end else begin
        ready_r[x] <= session[x] && (ready_r[x] ||
            (i_rx_valid && (mode[x].phase == PHASE_3B) && i_echo_conv[x] && i_margin_ok[x]));
        sent_r[x] <= session[x] && (sent_r[x] || marker_on[x]);
        switched_r[x] <= session[x] && (switched_r[x] || slice_switch[x]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(&ready_r)) begin
      ready_ticks_r <= '0;
    end else if (tick_r && (ready_ticks_r != '1)) begin
      ready_ticks_r <= ready_ticks_r + 1'b1;
    end
  end

  assign o_mode[0]     = mode[0];
  assign o_mode[1]     = mode[1];
  assign o_data_mode   = {data_mode[1], data_mode[0]};
  assign o_ready       = ready_r;
  assign o_sent        = sent_r;
  assign o_switched    = switched_r;
  assign o_ready_ticks = ready_ticks_r;

  logic unused_ports;
  assign unused_ports = ^{slice_switch_idx[0], slice_switch_idx[1], cause[0], cause[1], retrain_evt[0],
                          retrain_evt[1], data_up_evt[0], data_up_evt[1], i_noise, i_free_valid, i_free_idx};

  // ASSERTIONS
`ifdef FORMAL
  // ENVIRONMENT
  // Ticks at least two cycles apart, a fixed configuration with no 3B timeout and a small
  // ready count, no loss of signal from full duplex on, and flags that stay up once ready.
  logic started_r = 1'b0;
  logic rx_past_r;
  cfg_t cfg_past_r;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    rx_past_r  <= i_rx_valid;
    cfg_past_r <= i_cfg;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_cfg == cfg_past_r);
    end
    assume (!(i_rx_valid && rx_past_r));
    assume (i_cfg.seq.p3b_limit == '1);
    assume (32'(i_cfg.seq.ready_count) <= READY_MAX);
    for (int x = 0; x < 2; x++) begin
      if (mode[x].phase >= PHASE_3A) begin
        assume (!i_los[x]);
      end
      if (ready_r[x]) begin
        assume (i_echo_conv[x] && i_margin_ok[x]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!(&ready_r) || (32'(ready_ticks_r) <= SENT_BOUND) || (&sent_r));
      assert (!(&ready_r) || (32'(ready_ticks_r) <= SWITCH_BOUND) || (&switched_r));
    end
  end

  // REACHABILITY
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (data_mode[0] && data_mode[1]);
      // The end that became ready last sends its marker without ever sending the ready pattern.
      cover ((&switched_r) && !u_master.u_ready.ready_seen_r && u_master.u_ready.marker_seen_r);
      cover ((&switched_r) && !u_slave.u_ready.ready_seen_r && u_slave.u_ready.marker_seen_r);
    end
  end
`else
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((&ready_r) && (32'(ready_ticks_r) > SENT_BOUND)) |->
      (&sent_r))
  else $error("gdf_seq_pair: a ready end has not sent its marker within %0d symbols", SENT_BOUND);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((&ready_r) && (32'(ready_ticks_r) > SWITCH_BOUND)) |->
      (&switched_r))
  else
    $error(
        "gdf_seq_pair: a ready end has not switched its receiver within %0d symbols", SWITCH_BOUND
    );
`endif

endmodule
