// Receive stream: demapper, descrambler, suspect delay line, FIFO and output register.
module gdf_stream_rx
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    input logic   i_rx_invert,
    input logic   i_dec_valid,
    input level_t i_dec_level,
    input idx_t   i_dec_idx,
    input logic   i_dec_data_const,
    input const_e i_data_const,
    input logic   i_suspect,

    output logic                o_rx_bits_valid,
    output logic [BITS_MAX-1:0] o_rx_bits,
    output idx_t                o_rx_bits_idx,

    output logic       o_rx_tvalid,
    input  logic       i_rx_tready,
    output logic [7:0] o_rx_tdata,
    output logic [1:0] o_rx_tuser,

    output logic o_rx_overflow_evt
);

  localparam int DELAY = BURST_WINDOW_MAX;  // decisions, covers every burst window
  localparam int DELAY_W = $clog2(DELAY);
  localparam int RX_FIFO_DEPTH = 32;
  localparam int RUN_W = $clog2(SCR_GUARD_RUN + 1);
  localparam int SLOT_W = BITS_MAX + 1;  // first mark and bits
  localparam int ENTRY_W = BITS_MAX + 2;  // tuser and bits

  // INVERT AND DEMAP
  logic signed [LEVEL_W:0] level_signed;
  logic [BITS_W-1:0] width;
  logic [LEVEL_W-1:0] grid_offset;
  logic [BITS_MAX-1:0] grid_index;
  logic [BITS_MAX-1:0] width_mask;
  logic [BITS_MAX-1:0] gray_bits;

  logic demap_valid_r;
  logic demap_open_r;  // decision of an open receive direction
  logic [BITS_MAX-1:0] demap_bits_r;
  logic [BITS_MAX-1:0] demap_mask_r;  // bits in use, one a position
  idx_t demap_idx_r;

  always_comb begin
    level_signed = i_rx_invert ? -(LEVEL_W + 1)'(i_dec_level) : (LEVEL_W + 1)'(i_dec_level);

    if (!i_dec_data_const) begin
      width = BITS_W'(1);
    end else if (i_data_const > CONST_PAM32) begin
      width = BITS_W'(BITS_MAX);
    end else begin
      width = BITS_W'(i_data_const) + BITS_W'(1);
    end

    // Index is (L + 32 - 2^(5 - b)) >> (6 - b), exact for every level on the grid.
    grid_offset = LEVEL_W'(level_signed + (LEVEL_W + 1)'(32) - ((LEVEL_W + 1)'(1) << (BITS_MAX - int'(width))));
    grid_index = BITS_MAX'(grid_offset >> (LEVEL_W - int'(width)));
    width_mask = ~(BITS_MAX'('1) << width);
    gray_bits = (grid_index ^ (grid_index >> 1)) & width_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      demap_valid_r <= 1'b0;
      demap_open_r  <= 1'b0;
      demap_bits_r  <= '0;
      demap_mask_r  <= '0;
      demap_idx_r   <= '0;
    end else begin
      demap_valid_r <= i_dec_valid;
      if (i_dec_valid) begin
        demap_open_r <= i_dec_data_const;
        demap_bits_r <= gray_bits;
        demap_mask_r <= width_mask;
        demap_idx_r  <= i_dec_idx;
      end
    end
  end

  // DESCRAMBLER
  logic [SCR_W-1:0] history_r;
  logic [RUN_W-1:0] run_r;
  logic last_bit_r;
  logic [SCR_W-1:0] history_nxt;
  logic [RUN_W-1:0] run_nxt;
  logic last_bit_nxt;
  logic [BITS_MAX-1:0] plain_bits;
  logic bits_open_r;
  logic line_bit;
  logic guard;

  always_comb begin
    line_bit     = 1'b0;
    guard        = 1'b0;
    history_nxt  = history_r;
    run_nxt      = run_r;
    last_bit_nxt = last_bit_r;
    plain_bits   = '0;
    for (int bit_pos = 0; bit_pos < BITS_MAX; bit_pos++) begin
      if (demap_mask_r[bit_pos]) begin
        line_bit = demap_bits_r[bit_pos];
        guard = (run_nxt == RUN_W'(SCR_GUARD_RUN));
        plain_bits[bit_pos] = line_bit ^ (^(history_nxt & SCR_TAPS)) ^ guard;
        if (guard || (line_bit != last_bit_nxt)) begin
          run_nxt = RUN_W'(1);
        end else begin
          run_nxt = run_nxt + 1'b1;
        end
        last_bit_nxt = line_bit;
        history_nxt  = {history_nxt[SCR_W-2:0], line_bit};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      history_r       <= '0;
      run_r           <= '0;
      last_bit_r      <= 1'b0;
      o_rx_bits_valid <= 1'b0;
      o_rx_bits       <= '0;
      o_rx_bits_idx   <= '0;
      bits_open_r     <= 1'b0;
    end else begin
      o_rx_bits_valid <= demap_valid_r;
      if (demap_valid_r) begin
        bits_open_r   <= demap_open_r;
        history_r     <= history_nxt;
        run_r         <= run_nxt;
        last_bit_r    <= last_bit_nxt;
        o_rx_bits     <= plain_bits;
        o_rx_bits_idx <= demap_idx_r;
      end
    end
  end

  // DELAY LINE
  // The slot is read in the o_rx_bits_valid cycle and rewritten one cycle later,
  // so the read never meets the write of the same word.
  logic [DELAY_W-1:0] slot_r;
  logic [DELAY-1:0] slot_beat_r;
  logic [DELAY-1:0] slot_suspect_r;
  logic write_r;
  logic write_open_r;
  logic [BITS_MAX-1:0] write_bits_r;
  logic first_pending_r;
  logic first_carry_r;
  logic [SLOT_W-1:0] slot_word;
  logic new_beat;
  logic new_first;
  logic old_beat;
  logic old_suspect;
  logic old_first;
  logic mark;

  gdf_ram_2p #(
      .DEPTH(DELAY),
      .WIDTH(SLOT_W)
  ) u_delay_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_dp_rst_n),
      .i_wr_en  (write_r),
      .i_wr_addr(slot_r),
      .i_wr_data({new_first, write_bits_r}),
      .i_rd_en  (o_rx_bits_valid),
      .i_rd_addr(slot_r),
      .o_rd_data(slot_word)
  );

  assign new_beat    = write_r && write_open_r;
  assign new_first   = new_beat && first_pending_r;
  assign old_beat    = write_r && slot_beat_r[slot_r];
  // A closed decision marks every beat still in the line.
  assign mark        = i_suspect || !write_open_r;
  assign old_suspect = slot_suspect_r[slot_r] || mark;
  assign old_first   = slot_word[BITS_MAX] || first_carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      write_r         <= 1'b0;
      write_open_r    <= 1'b0;
      write_bits_r    <= '0;
      slot_r          <= '0;
      slot_beat_r     <= '0;
      slot_suspect_r  <= '0;
      first_pending_r <= 1'b1;
    end else begin
      write_r <= o_rx_bits_valid;
      if (o_rx_bits_valid) begin
        write_open_r <= bits_open_r;
        write_bits_r <= o_rx_bits;
      end
      if (write_r) begin
        slot_r                 <= slot_r + 1'b1;
        slot_suspect_r         <= slot_suspect_r | {DELAY{mark}};
        slot_beat_r[slot_r]    <= new_beat;
        slot_suspect_r[slot_r] <= mark;
        first_pending_r        <= !write_open_r;
      end
    end
  end

  // RECEIVE FIFO
  logic rx_push;
  logic rx_pop;
  logic rx_full;
  logic rx_empty;
  logic [ENTRY_W-1:0] rx_head;
  logic [$clog2(RX_FIFO_DEPTH):0] unused_rx_count;

  assign rx_push = old_beat && !rx_full;

  assign o_rx_overflow_evt = old_beat && rx_full;

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      first_carry_r <= 1'b0;
    end else begin
      if (old_beat) begin
        first_carry_r <= rx_full && old_first;
      end
    end
  end

  gdf_stream_fifo #(
      .DEPTH(RX_FIFO_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_rx_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_dp_rst_n),
      .i_push     (rx_push),
      .i_push_data({old_first, old_suspect, slot_word[BITS_MAX-1:0]}),
      .i_pop      (rx_pop),
      .o_head     (rx_head),
      .o_empty    (rx_empty),
      .o_full     (rx_full),
      .o_count    (unused_rx_count)
  );

  // OUTPUT REGISTER
  // Only the hard reset clears it, so a soft reset never withdraws an offered beat.
  logic out_valid_r;
  logic [ENTRY_W-1:0] out_entry_r;

  assign rx_pop = i_dp_rst_n && !rx_empty && (!out_valid_r || i_rx_tready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_entry_r <= '0;
    end else if (rx_pop) begin
      out_valid_r <= 1'b1;
      out_entry_r <= rx_head;
    end else if (i_rx_tready) begin
      out_valid_r <= 1'b0;
    end
  end

  // Gate valid with the hard reset, because the flop clears only at the end of the first reset cycle.
  assign o_rx_tvalid = out_valid_r && i_rst_n;
  assign o_rx_tdata  = 8'(out_entry_r[BITS_MAX-1:0]);
  assign o_rx_tuser  = out_entry_r[ENTRY_W-1-:2];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rx_tvalid && !i_rx_tready |=> o_rx_tvalid && $stable(
      o_rx_tdata
  ) && $stable(
      o_rx_tuser
  ))
  else $error("receive beat withdrawn or changed before it was taken");

  a_rx_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rx_tvalid ##1 !o_rx_tvalid)
  else $error("receive beat offered in a hard reset or in the cycle after it");

  a_rx_soft_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dp_rst_n |=> !$rose(
      o_rx_tvalid
  ) && $stable(
      o_rx_tdata
  ) && $stable(
      o_rx_tuser
  ))
  else $error("receive beat loaded during a soft reset");

  a_dec_spacing :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) i_dec_valid |=> !i_dec_valid)
  else $error("decisions in consecutive cycles");

  a_unused_bits_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_tvalid |-> o_rx_tdata[7:BITS_MAX] == '0)
  else $error("receive beat with bits above the symbol");

  // Beats leaving the delay line are pushed or counted as dropped, one for one.
  logic [31:0] left_count_r;
  logic [31:0] pushed_count_r;
  logic [31:0] dropped_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      left_count_r    <= '0;
      pushed_count_r  <= '0;
      dropped_count_r <= '0;
    end else begin
      left_count_r    <= left_count_r + 32'(old_beat);
      pushed_count_r  <= pushed_count_r + 32'(rx_push);
      dropped_count_r <= dropped_count_r + 32'(o_rx_overflow_evt);
    end
  end

  a_rx_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    left_count_r == pushed_count_r + dropped_count_r)
  else $error("receive beat neither queued nor counted");

  f_rx_push_room :
  assert property (@(posedge i_clk) !i_dp_rst_n || !rx_push || !rx_full);
`endif

endmodule
