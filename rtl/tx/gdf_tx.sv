// Transmitter: source select, scrambler with lock-up guard, Gray mapper and shaping to the DAC.
module gdf_tx
  import gdf_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  cfg_t                  i_cfg,
    input  mode_t                 i_mode,
    input  logic                  i_dac_strobe,
    output logic   [   DAC_W-1:0] o_dac_data,
    input  logic                  i_txd_valid,
    input  logic   [BITS_MAX-1:0] i_txd_data,
    output logic                  o_txd_pop,
    output logic                  o_sym_valid,
    output level_t                o_sym_level,
    output idx_t                  o_sym_idx,
    output logic                  o_data_active,
    output logic                  o_tx_open,
    output logic                  o_sat_dac
);

  // SWITCH SEQUENCE
  typedef enum logic [1:0] {
    SWITCH_NONE   = 2'd0,
    SWITCH_MARKER = 2'd1,
    SWITCH_GAP    = 2'd2,
    SWITCH_DATA   = 2'd3
  } switch_e;

  localparam int SWITCH_COUNT_W = $clog2(MARKER_W);
  localparam int PAT_POS_W = $clog2(PAT_W);
  localparam int RUN_W = $clog2(SCR_GUARD_RUN + 1);
  localparam int SELECT_W = $bits(txsrc_e) + $bits(pattern_e);
  localparam logic [BITS_W-1:0] BITS_2PAM = BITS_W'(1);

  // STROBE FRAMING
  logic [1:0] strobe_phase_r;  // phase of the next strobe
  logic       map_go_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strobe_phase_r <= '0;
      map_go_r       <= 1'b0;
    end else begin
      map_go_r <= i_dac_strobe && strobe_phase_r == 2'd2;
      if (i_dac_strobe) begin
        strobe_phase_r <= strobe_phase_r + 2'd1;
      end
    end
  end

  // SOURCE SELECT
  switch_e                      switch_r;
  logic    [SWITCH_COUNT_W-1:0] switch_count_r;
  logic    [     PAT_POS_W-1:0] pat_pos_r;
  logic    [      SELECT_W-1:0] last_select_r;
  logic                         last_select_known_r;
  const_e                       data_const_r;

  logic                         switch_phase;
  logic                         switch_source;
  logic                         switch_keep;
  switch_e                      switch_now;
  logic    [      SELECT_W-1:0] select;
  logic                         select_same;
  logic    [         PAT_W-1:0] pat_word;
  logic                         from_stream;
  logic                         silent;
  logic                         pattern_bit;
  logic    [      BITS_MAX-1:0] input_bits;
  logic    [        BITS_W-1:0] num_bits;
  switch_e                      switch_nxt;
  logic    [SWITCH_COUNT_W-1:0] switch_count_nxt;
  logic    [     PAT_POS_W-1:0] pat_pos_nxt;
  logic                         latch_const;

  // The switch lasts while the phase can lead to data mode and the source is the marker or data.
  assign switch_phase = i_mode.phase inside {PHASE_3A, PHASE_3B, PHASE_4};
  assign switch_source = i_mode.tx_src == TXSRC_DATA ||
      (i_mode.tx_src == TXSRC_PATTERN && i_mode.tx_pattern == PAT_MARKER);
  assign switch_keep = switch_phase && switch_source;
  assign switch_now = switch_keep ? switch_r : SWITCH_NONE;
  assign select = {i_mode.tx_src, i_mode.tx_pattern};
  assign select_same = last_select_known_r && select == last_select_r;

  always_comb begin
    case (i_mode.tx_pattern)
      PAT_NOT_READY: pat_word = PAT_WORD_NOT_READY;
      PAT_READY:     pat_word = PAT_WORD_READY;
      default:       pat_word = PAT_WORD_ECHO_CONV;
    endcase
  end

  always_comb begin
    from_stream      = 1'b0;
    silent           = 1'b0;
    pattern_bit      = 1'b1;
    num_bits         = BITS_2PAM;
    switch_nxt       = switch_now;
    switch_count_nxt = switch_count_r;
    pat_pos_nxt      = pat_pos_r;
    latch_const      = 1'b0;

    case (switch_now)
      SWITCH_DATA: begin
        from_stream = 1'b1;
        num_bits    = BITS_W'(data_const_r) + BITS_W'(1);
      end

      SWITCH_MARKER: begin
        pattern_bit      = MARKER_WORD[MARKER_W-1-int'(switch_count_r)];
        switch_count_nxt = switch_count_r + 1'b1;
        if (switch_count_r == SWITCH_COUNT_W'(MARKER_W - 1)) begin
          switch_nxt       = SWITCH_GAP;
          switch_count_nxt = '0;
        end
      end

      SWITCH_GAP: begin
        switch_count_nxt = switch_count_r + 1'b1;
        if (switch_count_r == SWITCH_COUNT_W'(DATA_SWITCH_GAP - 1)) begin
          switch_nxt  = SWITCH_DATA;
          latch_const = 1'b1;
        end
      end

      default: begin
        case (i_mode.tx_src)
          TXSRC_SILENT: silent = 1'b1;

          TXSRC_PATTERN: begin
            if (i_mode.tx_pattern == PAT_MARKER) begin
              if (switch_phase) begin
                pattern_bit      = MARKER_WORD[MARKER_W-1];
                switch_nxt       = SWITCH_MARKER;
                switch_count_nxt = SWITCH_COUNT_W'(1);
              end
            end else if (select_same) begin
              pattern_bit = pat_word[PAT_W-1-int'(pat_pos_r)];
              pat_pos_nxt = pat_pos_r + 1'b1;
            end else begin
              pattern_bit = pat_word[PAT_W-1];
              pat_pos_nxt = PAT_POS_W'(1);
            end
          end

          default: ;
        endcase
      end
    endcase

    // Underrun and idle both send all ones.
    if (from_stream && i_txd_valid) begin
      input_bits = i_txd_data;
    end else if (from_stream) begin
      input_bits = '1;
    end else begin
      input_bits = {{(BITS_MAX - 1) {1'b1}}, pattern_bit};
    end
  end

  // A data symbol always requests a beat, so an empty FIFO shows as an underrun.
  assign o_txd_pop = map_go_r && from_stream;
  assign o_tx_open = switch_now == SWITCH_DATA;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_r            <= SWITCH_NONE;
      switch_count_r      <= '0;
      pat_pos_r           <= '0;
      last_select_r       <= '0;
      last_select_known_r <= 1'b0;
      data_const_r        <= CONST_PAM2;
    end else if (map_go_r) begin
      switch_r            <= switch_nxt;
      switch_count_r      <= switch_count_nxt;
      pat_pos_r           <= pat_pos_nxt;
      last_select_r       <= select;
      last_select_known_r <= 1'b1;
      if (latch_const) begin
        data_const_r <= (i_cfg.common.data_const > CONST_PAM32) ? CONST_PAM32 : i_cfg.common.data_const;
      end
    end
  end

  // MAP STAGE INPUTS
  logic                map_valid_r;
  logic [BITS_MAX-1:0] map_bits_r;
  logic [  BITS_W-1:0] map_num_bits_r;
  logic                map_silent_r;
  logic                map_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_valid_r    <= 1'b0;
      map_bits_r     <= '0;
      map_num_bits_r <= BITS_2PAM;
      map_silent_r   <= 1'b0;
      map_data_r     <= 1'b0;
    end else begin
      map_valid_r <= map_go_r;
      if (map_go_r) begin
        map_bits_r     <= input_bits;
        map_num_bits_r <= num_bits;
        map_silent_r   <= silent;
        map_data_r     <= switch_now == SWITCH_DATA;
      end
    end
  end

  // SCRAMBLER AND GUARD
  logic   [   SCR_W-1:0] scr_r;  // scr_r[0] is the previous scrambled bit
  logic   [   RUN_W-1:0] run_r;
  logic                  last_bit_r;

  logic   [   SCR_W-1:0] scr_nxt;
  logic   [   RUN_W-1:0] run_nxt;
  logic                  last_bit_nxt;
  logic   [BITS_MAX-1:0] line_word;

  logic   [BITS_MAX-1:0] grid_index;
  level_t                level_grid;
  level_t                level;

  always_comb begin
    logic guard;
    logic line_bit;

    guard        = 1'b0;
    line_bit     = 1'b0;
    scr_nxt      = scr_r;
    run_nxt      = run_r;
    last_bit_nxt = last_bit_r;
    line_word    = '0;

    for (int n = 0; n < BITS_MAX; n++) begin
      if (n < int'(map_num_bits_r)) begin
        guard    = run_nxt == RUN_W'(SCR_GUARD_RUN);
        line_bit = map_bits_r[n] ^ guard ^ (^(scr_nxt & SCR_TAPS));
        if (guard || line_bit != last_bit_nxt) begin
          run_nxt = RUN_W'(1);
        end else begin
          run_nxt = run_nxt + 1'b1;
        end
        last_bit_nxt = line_bit;
        scr_nxt      = {scr_nxt[SCR_W-2:0], line_bit};
        line_word[n] = line_bit;
      end
    end
  end

  // GRAY MAP STAGE INPUTS
  logic                gray_valid_r;
  logic [BITS_MAX-1:0] gray_word_r;
  logic [  BITS_W-1:0] gray_num_bits_r;
  logic                gray_silent_r;
  logic                gray_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scr_r           <= '0;
      run_r           <= '0;
      last_bit_r      <= 1'b0;
      gray_valid_r    <= 1'b0;
      gray_word_r     <= '0;
      gray_num_bits_r <= BITS_2PAM;
      gray_silent_r   <= 1'b0;
      gray_data_r     <= 1'b0;
    end else begin
      gray_valid_r <= map_valid_r;
      if (map_valid_r) begin
        if (!map_silent_r) begin
          scr_r      <= scr_nxt;
          run_r      <= run_nxt;
          last_bit_r <= last_bit_nxt;
        end
        gray_word_r     <= line_word;
        gray_num_bits_r <= map_num_bits_r;
        gray_silent_r   <= map_silent_r;
        gray_data_r     <= map_data_r;
      end
    end
  end

  // GRAY MAP
  // Scrambled bits above the constellation are zero, so index bit n is the XOR of the word from
  // bit n up. A width code outside 1 to 5 maps as 2-PAM, so no code leaves the level unknown.
  logic [2:0] level_shift;

  always_comb begin
    for (int n = 0; n < BITS_MAX; n++) begin
      grid_index[n] = ^(gray_word_r >> n);
    end

    case (gray_num_bits_r)
      BITS_W'(2): level_shift = 3'd3;
      BITS_W'(3): level_shift = 3'd2;
      BITS_W'(4): level_shift = 3'd1;
      BITS_W'(5): level_shift = 3'd0;
      default:    level_shift = 3'd4;
    endcase

    // Level (2i + 1 - 2^b) * 2^(5 - b), computed as (2i + 1) * 2^(5 - b) - 32 modulo 64.
    level_grid = ({grid_index, 1'b1} << level_shift) - LEVEL_W'(32);
    level = gray_silent_r ? '0 : level_grid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sym_valid   <= 1'b0;
      o_sym_level   <= '0;
      o_sym_idx     <= '1;
      o_data_active <= 1'b0;
    end else begin
      o_sym_valid <= gray_valid_r;
      if (gray_valid_r) begin
        o_sym_level   <= level;
        o_sym_idx     <= o_sym_idx + 1'b1;
        o_data_active <= gray_data_r;
      end
    end
  end

  // SHAPING FILTER
  gdf_tx_shape u_shape (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_strobe      (i_dac_strobe),
      .i_strobe_phase(strobe_phase_r),
      .i_level       (o_sym_level),
      .i_gain        (i_cfg.tx.gain),
      .o_dac_data    (o_dac_data),
      .o_sat         (o_sat_dac)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic on_grid(level_t value, logic [BITS_W-1:0] bits);
    logic [LEVEL_W:0] offset;
    offset = (LEVEL_W + 1)'(signed'(value)) + (LEVEL_W + 1)'(32) - ((LEVEL_W + 1)'(1) << (BITS_MAX - int'(bits)));
    return value != level_t'(-32) && (offset & (((LEVEL_W + 1)'(1) << (BITS_MAX + 1 - int'(bits))) - 1'b1)) == '0;
  endfunction

  logic [3:0] strobes_since_map_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strobes_since_map_r <= '0;
    end else if (o_sym_valid) begin
      strobes_since_map_r <= '0;
    end else if (i_dac_strobe) begin
      strobes_since_map_r <= strobes_since_map_r + 1'b1;
    end
  end

  pop_once_a_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_txd_pop |-> map_go_r)
  else $error("pop outside the mapping cycle");

  symbol_every_four_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobes_since_map_r <= 4'd4)
  else $error("symbols more than four strobes apart");

  symbol_index_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sym_valid |-> o_sym_idx == $past(
      o_sym_idx
  ) + 1'b1)
  else $error("transmit index skipped");

  level_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sym_valid && !$past(
      gray_silent_r
  ) |-> on_grid(
      o_sym_level, $past(gray_num_bits_r)
  ))
  else $error("level off the grid");

  level_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sym_level))
  else $error("unknown transmit level");

  pop_while_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_txd_pop |-> o_tx_open)
  else $error("beat requested while the transmit direction is closed");

  silent_is_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gray_valid_r && gray_silent_r |=> o_sym_level == '0)
  else $error("silent symbol with a level");
`endif

endmodule
