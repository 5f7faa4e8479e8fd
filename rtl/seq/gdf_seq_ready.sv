// Far-end patterns, the ready exchange, the marker and the receiver switch of the sequencer.
module gdf_seq_ready
  import gdf_pkg::*;
#(
    parameter int OPEN_LIMIT = SEQ_OPEN_LIMIT,
    parameter int READY_HOLD = SEQ_READY_HOLD
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,

    input logic   i_tick,
    input logic   i_clear,
    input phase_e i_phase,
    input phase_e i_phase_nxt,
    input logic   i_role,
    input logic   i_ec_done,
    input logic   i_retrain,
    input logic   i_phase_entry,
    input logic   i_own_ready,
    input logic   i_tx_active,

    input logic i_bit_valid,
    input logic i_bit,
    input idx_t i_bit_idx,

    output logic o_ecc_seen,
    output logic o_ret_seen,
    output logic o_ready_word,
    output logic o_marker_decide,
    output logic o_marker_sent,
    output logic o_tx_data_nxt,
    output logic o_rx_switched,
    output logic o_rx_invert_nxt,
    output logic o_marker_seen,
    output logic o_marker_missed,
    output logic o_slice_switch,
    output idx_t o_switch_idx
);

  localparam int READY_CNT_W = 16;
  localparam int HALF_INDEX = 1 << (IDX_W - 1);
  localparam int ABSENT_CNT_W = 10;
  localparam int HOLD_CNT_W = $clog2(READY_HOLD + 1);

  // PATTERN DETECTION
  logic [PAT_WORDS-1:0] present;
  logic [PAT_WORDS-1:0] present_inv;
  logic marker_evt;
  logic marker_inv_evt;
  idx_t marker_idx;

  gdf_seq_pattern u_pattern (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_bit_valid  (i_bit_valid),
      .i_bit        (i_bit),
      .i_bit_idx    (i_bit_idx),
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
  logic word_seen_r;  // any word since the last tick, that tick's cycle included

  logic inv_allowed;
  logic [PAT_WORDS-1:0] word_any;

  assign word_any = present | present_inv;
  assign inv_allowed = ((i_phase == PHASE_2) && (i_role || i_ec_done)) || (i_phase == PHASE_3B);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ecc_seen_r   <= 1'b0;
      ret_seen_r   <= 1'b0;
      ready_seen_r <= 1'b0;
      inv_seen_r   <= 1'b0;
      word_seen_r  <= 1'b0;
    end else begin
      ecc_seen_r   <= ecc_seen_r || word_any[PAT_ECHO_CONV];
      ret_seen_r   <= ret_seen_r || word_any[PAT_NOT_READY] || word_any[PAT_READY];
      ready_seen_r <= ready_seen_r || word_any[PAT_READY];
      inv_seen_r   <= inv_seen_r || (inv_allowed && ((|present_inv) || marker_inv_evt));
      word_seen_r  <= (word_seen_r && !i_tick) || (|word_any);
    end
  end

  // READY EXCHANGE
  idx_t bits_idx_r;  // index of the newest decoded bits
  logic far_ready_r;
  logic [READY_CNT_W-1:0] ready_cnt_r;
  logic ready_done_r;
  logic marker_seen_r;  // far end's marker found, receiver switch pending or done
  idx_t switch_idx_r;
  logic rx_switched_r;
  logic marker_sent_r;
  logic tx_data_r;
  logic rx_invert_r;

  logic [HOLD_CNT_W-1:0] ready_run_r;  // ticks in a row with the ready word sent
  logic ready_word;
  logic ready_sent;
  logic marker_decide;
  logic tx_data_nxt;
  logic rx_switched_nxt;
  logic far_ready_nxt;
  logic rx_invert_nxt;
  logic [IDX_W-1:0] switch_dist;

  // Decisions trail the front end by 23 symbols and the equalizer latency, so the switch is
  // judged on the index of the decoded bits, not on the receive index of the tick.
  assign switch_dist = bits_idx_r - switch_idx_r;
  assign marker_decide = (i_phase == PHASE_3B) && !marker_sent_r && i_own_ready &&
      (marker_seen_r || (far_ready_r && ready_done_r));

  // A ready word is held for READY_HOLD ticks, so a flag that flickers cannot cut the far end's
  // words into pieces shorter than its detector needs.
  assign ready_word = i_own_ready || ((ready_run_r != '0) && (ready_run_r < HOLD_CNT_W'(READY_HOLD)));
  assign ready_sent = !i_retrain && (i_phase_nxt == PHASE_3B) && !tx_data_nxt && !marker_sent_r &&
      !marker_decide && ready_word;

  assign tx_data_nxt = !i_retrain && (tx_data_r || (marker_sent_r && i_tx_active));
  assign rx_switched_nxt = !i_retrain &&
      (rx_switched_r || (marker_seen_r && (switch_dist < IDX_W'(HALF_INDEX))));
  // The seen flag is cleared only at the end of the entry tick, so at that tick it still holds the
  // previous phase's words and must not start the ready count.
  assign far_ready_nxt = !i_retrain && (i_phase_nxt == PHASE_3B) &&
      (far_ready_r || (ready_seen_r && !i_phase_entry) || marker_seen_r);
  assign rx_invert_nxt = !i_retrain && (rx_invert_r || inv_seen_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bits_idx_r    <= '0;
      far_ready_r   <= 1'b0;
      ready_cnt_r   <= '0;
      ready_done_r  <= 1'b0;
      rx_switched_r <= 1'b0;
      marker_sent_r <= 1'b0;
      tx_data_r     <= 1'b0;
      rx_invert_r   <= 1'b0;
      ready_run_r   <= '0;
    end else begin
      if (i_bit_valid) begin
        bits_idx_r <= i_bit_idx;
      end
      ready_done_r <= (ready_cnt_r >= i_cfg.seq.ready_count);
      if (i_tick) begin
        far_ready_r <= far_ready_nxt;
        if (!far_ready_nxt) begin
          ready_cnt_r <= '0;
        end else if (far_ready_r && (ready_cnt_r != '1)) begin
          ready_cnt_r <= ready_cnt_r + 1'b1;
        end
        rx_switched_r <= rx_switched_nxt;
        marker_sent_r <= !i_retrain && (marker_sent_r || marker_decide);
        tx_data_r     <= tx_data_nxt;
        rx_invert_r   <= rx_invert_nxt;
        if (!ready_sent) begin
          ready_run_r <= '0;
        end else if (ready_run_r != '1) begin
          ready_run_r <= ready_run_r + 1'b1;
        end
      end
    end
  end

  // MISSED MARKER
  // Words stop without a marker in 3B only when the far end has switched unseen or gone quiet.
  logic [ABSENT_CNT_W-1:0] absent_cnt_r;  // ticks in 3B without a far-end word
  logic absent_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      absent_cnt_r  <= '0;
      absent_done_r <= 1'b0;
    end else begin
      absent_done_r <= (absent_cnt_r >= ABSENT_CNT_W'(OPEN_LIMIT));
      if (i_tick) begin
        if ((i_phase_nxt != PHASE_3B) || i_phase_entry || word_seen_r || marker_seen_r) begin
          absent_cnt_r <= '0;
        end else if (absent_cnt_r != '1) begin
          absent_cnt_r <= absent_cnt_r + 1'b1;
        end
      end
    end
  end

  // RECEIVER SWITCH
  logic marker_take;
  logic slice_switch_r;

  assign marker_take = (marker_evt || marker_inv_evt) && (i_phase == PHASE_3B) && !marker_seen_r &&
      !(i_tick && i_phase_entry);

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
      end else if (i_tick && i_retrain) begin
        marker_seen_r <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign o_ecc_seen      = ecc_seen_r;
  assign o_ret_seen      = ret_seen_r;
  assign o_ready_word    = ready_word;
  assign o_marker_decide = marker_decide;
  assign o_marker_sent   = marker_sent_r;
  assign o_tx_data_nxt   = tx_data_nxt;
  assign o_rx_switched   = rx_switched_r;
  assign o_rx_invert_nxt = rx_invert_nxt;
  assign o_marker_seen   = marker_seen_r;
  assign o_marker_missed = (i_phase == PHASE_3B) && !marker_seen_r && absent_done_r;
  assign o_slice_switch  = slice_switch_r;
  assign o_switch_idx    = switch_idx_r;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_data_r |-> marker_sent_r)
  else $error("gdf_seq_ready: transmitter at data without the marker");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slice_switch |-> marker_seen_r)
  else $error("gdf_seq_ready: receiver switch without the far end's marker");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (absent_cnt_r != '0) |-> (i_phase == PHASE_3B))
  else $error("gdf_seq_ready: word absence counted outside phase 3B");
`endif

  // One-expression forms for the formal proof
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!tx_data_r || marker_sent_r);
      assert (!o_slice_switch || marker_seen_r);
      assert ((absent_cnt_r == '0) || (i_phase == PHASE_3B));
    end
  end
`endif

endmodule
