// Two sequencers activating over a bit channel, ready far apart in both orders.
module gdf_seq_pair_tb
  import gdf_pkg::*;
;

  localparam int SPACING = 4;  // cycles a symbol
  localparam int READY_COUNT = 10;
  localparam int SESSIONS = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic rx_valid;
  logic [1:0] echo_conv;
  logic [1:0] margin_ok;
  logic [1:0] los;
  logic [1:0] beta_settled;
  logic [1:0] dither_done;
  logic [1:0] noise;
  mode_t [1:0] mode;
  logic [1:0] data_mode;
  logic [1:0] ready;
  logic [1:0] sent;
  logic [1:0] switched;
  logic [15:0] ready_ticks;

  // The real detector needs 16 + 31 bits of a word and the 32 marker bits, and the
  // transmitter adds the idle gap before data.
  gdf_seq_pair #(
      .PATTERN_DELAY(48),
      .MARKER_DELAY (33),
      .DATA_DELAY   (MARKER_W + DATA_SWITCH_GAP),
      .READY_MAX    (READY_COUNT)
  ) u_pair (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_rx_valid    (rx_valid),
      .i_echo_conv   (echo_conv),
      .i_margin_ok   (margin_ok),
      .i_los         (los),
      .i_beta_settled(beta_settled),
      .i_dither_done (dither_done),
      .i_noise       (noise),
      .i_free_valid  (2'b00),
      .i_free_idx    ('0),
      .o_mode        (mode),
      .o_data_mode   (data_mode),
      .o_ready       (ready),
      .o_sent        (sent),
      .o_switched    (switched),
      .o_ready_ticks (ready_ticks)
  );

  gdf_tb_watchdog #(.CYCLES(4_000_000)) u_watchdog (.i_clk(clk));

  always #5 clk = !clk;

  // CONFIGURATION
  initial begin
    cfg                   = '0;
    cfg.seq.quiet_time    = 20;
    cfg.seq.p1_time       = 150;
    cfg.seq.p1_limit      = 600;
    cfg.seq.p2_limit      = 600;
    cfg.seq.p3a_time      = 40;
    cfg.seq.p3b_limit     = 2000;
    cfg.seq.agc_time      = 10;
    cfg.seq.gear_time_1   = 5;
    cfg.seq.gear_time_2   = 15;
    cfg.seq.gear_time_3   = 40;
    cfg.seq.handover_time = 20;
    cfg.seq.settle_time   = 8;
    cfg.seq.ready_count   = READY_COUNT;
    cfg.seq.margin_time   = 30;
  end

  // FLAGS
  // Each end hears loss of signal while the far end is silent. Beta settles and the dither
  // ends a few symbols after they start, and in 3B each end becomes ready after its own delay.
  int cycle;
  int ready_at[2];  // cycle from which the end's flags are up in 3B
  int eq_ticks[2];
  int dither_ticks[2];
  int sessions;
  int first_ready_master;
  int first_ready_slave;
  int far_apart;
  phase_e phase_past[2];
  logic drop_line;  // the master hears no far end for a symbol

  always_ff @(posedge clk) begin
    noise <= 2'($urandom);
    if (!rst_n) begin
      cycle <= 0;
      rx_valid <= 1'b0;
    end else begin
      rx_valid <= (cycle % SPACING) == 0;
      cycle <= cycle + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_valid) begin
      for (int x = 0; x < 2; x++) begin
        eq_ticks[x] <= (mode[x].ted_sel != TED_MM_X) ? eq_ticks[x] + 1 : 0;
        dither_ticks[x] <= mode[x].tloop_dither ? dither_ticks[x] + 1 : 0;
        phase_past[x] <= mode[x].phase;
        if ((mode[x].phase == PHASE_3B) && (phase_past[x] != PHASE_3B)) begin
          ready_at[x] <= cycle +
              SPACING * (($urandom_range(0, 1) == 0) ? 2 : $urandom_range(60, 200));
        end
      end
    end
  end

  always_comb begin
    for (int x = 0; x < 2; x++) begin
      los[x] = (mode[1-x].tx_src == TXSRC_SILENT) || ((x == 0) && drop_line);
      beta_settled[x] = eq_ticks[x] > 6;
      dither_done[x] = dither_ticks[x] > 6;
      echo_conv[x] = 1'b1;
      margin_ok[x] = 1'b1;
      if ((mode[x].phase == PHASE_3B) && ((phase_past[x] != PHASE_3B) || (cycle < ready_at[x]))) begin
        echo_conv[x] = 1'b0;
      end
    end
  end

  // Worst case seen, in symbols after both ends were ready
  logic [1:0] sent_past;
  logic [1:0] switched_past;
  int sent_worst = 0;
  int switched_worst = 0;

  always_ff @(posedge clk) begin
    sent_past <= sent;
    switched_past <= switched;
    if ((&ready) && (&sent) && !(&sent_past) && (ready_ticks > sent_worst)) begin
      sent_worst <= ready_ticks;
    end
    if ((&ready) && (&switched) && !(&switched_past) && (ready_ticks > switched_worst)) begin
      switched_worst <= ready_ticks;
    end
  end

  // SESSIONS
  // Both ends in data mode ends a session: the master then drops the line for one symbol,
  // which retrains both.
  initial begin
    sessions = 0;
    far_apart = 0;
    first_ready_master = 0;
    first_ready_slave = 0;
    drop_line = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (sessions < SESSIONS) begin
      @(posedge clk);
      if (data_mode == 2'b11) begin
        int gap;
        gap = ready_at[0] - ready_at[1];
        if (gap < 0) gap = -gap;
        if (gap > SPACING * (48 + READY_COUNT)) begin
          far_apart++;
          if (ready_at[0] < ready_at[1]) first_ready_master++;
          else first_ready_slave++;
        end
        sessions++;
        repeat (20 * SPACING) @(posedge clk);
        drop_line <= 1'b1;
        repeat (SPACING) @(posedge clk);
        drop_line <= 1'b0;
        wait (data_mode == 2'b00);
      end
    end
    $display("result: %0d sessions, %0d ready far apart (%0d master first, %0d slave first)",
             sessions, far_apart, first_ready_master, first_ready_slave);
    $display(
        "result: both markers sent at most %0d and both receivers switched at most %0d symbols after both ends were ready",
        sent_worst, switched_worst);
    if ((first_ready_master == 0) || (first_ready_slave == 0)) begin
      $fatal(1, "FAIL: ready far apart not reached in both orders");
    end
    $display("PASS: %0d checks", sessions);
    $finish;
  end

endmodule
