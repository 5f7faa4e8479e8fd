// Proof harness of the timing loop's phase-step handshake, with a free clock synthesizer.
module gdf_tloop_harness
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t  i_cfg,
    input mode_t i_mode,

    input logic i_rx_valid,
    input logic i_te_valid,
    input te_t  i_te,
    input logic i_freeze,

    input logic i_phase_ack
);

  logic               phase_req;
  logic               phase_dir;
  logic               step_done;
  logic               realign;
  logic               unused_realign_dir;
  logic        [23:0] unused_freq;
  logic signed [15:0] phase_count;
  logic               unused_sat_int;
  logic               unused_sat_out;
  logic               dither_done;

  gdf_tloop u_tloop (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_mode       (i_mode),
      .i_rx_valid   (i_rx_valid),
      .i_te_valid   (i_te_valid),
      .i_te         (i_te),
      .i_freeze     (i_freeze),
      .o_phase_req  (phase_req),
      .o_phase_dir  (phase_dir),
      .i_phase_ack  (i_phase_ack),
      .o_step_done  (step_done),
      .o_dither_done(dither_done),
      .o_realign    (realign),
      .o_realign_dir(unused_realign_dir),
      .o_freq       (unused_freq),
      .o_phase_count(phase_count),
      .o_sat_int    (unused_sat_int),
      .o_sat_out    (unused_sat_out)
  );

  // ENVIRONMENT
  // The solver starts from any state, so the first cycle is held in reset.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // PORT HISTORY
  logic live_r;  // out of reset in the previous cycle
  logic req_r;
  logic dir_r;
  logic take_r;  // request and ack in the previous cycle
  logic signed [15:0] count_r;
  logic master_r;
  logic tick_seen_r;  // receive tick since the last request was raised
  logic [1:0] outstanding_r;

  logic issue;
  logic take;
  logic [1:0] outstanding;

  assign take  = phase_req && i_phase_ack;
  assign issue = live_r && phase_req && (!req_r || take_r);

  always_comb begin
    outstanding = outstanding_r;
    if (issue) begin
      outstanding = outstanding + 1'b1;
    end
    if (take) begin
      outstanding = outstanding - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r        <= 1'b0;
      req_r         <= 1'b0;
      dir_r         <= 1'b0;
      take_r        <= 1'b0;
      count_r       <= '0;
      master_r      <= 1'b0;
      tick_seen_r   <= 1'b0;
      outstanding_r <= '0;
    end else begin
      live_r        <= 1'b1;
      req_r         <= phase_req;
      dir_r         <= phase_dir;
      take_r        <= take;
      count_r       <= phase_count;
      master_r      <= i_mode.master;
      tick_seen_r   <= (tick_seen_r && !issue) || i_rx_valid;
      outstanding_r <= outstanding;
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    // No request in reset, checked from the arbitrary first cycle on
    assert (i_rst_n || !phase_req);

    if (i_rst_n && live_r) begin
      // Request held until its ack, with the direction stable
      assert (!(req_r && !take_r) || phase_req);
      assert (!(req_r && !take_r) || (phase_dir == dir_r));
      assert (!take_r || !phase_req);

      // At most one outstanding
      assert (outstanding <= 2'd1);
      assert (outstanding == 2'(phase_req && !take));

      // At most one new request per receive symbol
      assert (!issue || tick_seen_r);
      assert (issue || (tick_seen_r == u_tloop.tick_seen_r));

      // One acknowledged step of 1/128 UI per ack, in the requested direction
      assert (step_done == take_r);
      assert (!take_r || (phase_count == (dir_r ? count_r + 16'sd1 : count_r - 16'sd1)));
      assert (take_r || (phase_count == count_r));
      assert (!realign || (step_done && master_r));
    end
  end

  // REACHABILITY
  logic [1:0] steps_r;  // steps taken since reset, saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
    end else if (take && (steps_r != 2'd3)) begin
      steps_r <= steps_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && live_r) begin
      cover (take_r && dir_r);
      cover (take_r && !dir_r);
      cover (issue && (steps_r == 2'd2));
      cover (req_r && !take_r && phase_req && !i_phase_ack && i_rx_valid);
    end
  end

endmodule
