// Pipelined coefficient read port of the equalizer.
module gdf_dfe_snap
  import gdf_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic  [FFE_TAPS-2:0][C_W-1:0] i_ffe_coef,
    input logic  [FBF_TAPS-1:0][B_W-1:0] i_fbf_coef,
    input gain_t                         i_g,

    input  logic                   i_snap_rd,
    input  logic [SNAP_ADDR_W-1:0] i_snap_addr,
    output logic [     SNAP_W-1:0] o_snap_data
);

  // Address, then a 16-way mux per group of 16 words, then the group mux and extension.
  localparam int SNAP_GROUPS = 8;
  localparam int SNAP_GROUP_W = 3;
  localparam int SNAP_IN_GROUP_W = 4;
  localparam int SNAP_SLOTS = SNAP_GROUPS << SNAP_IN_GROUP_W;
  localparam int SNAP_G_LOCAL = SNAP_G_ADDR - SNAP_FFE_BASE;
  localparam int SNAP_FBF_LOCAL = SNAP_FBF_BASE - SNAP_FFE_BASE;
  localparam int WORD_W = B_W;  // widest coefficient, b with its fraction bits

  logic                                snap_rd_r;
  logic [ SNAP_ADDR_W-1:0]             snap_addr_r;
  logic [  SNAP_SLOTS-1:0][WORD_W-1:0] snap_words;
  logic                                snap_group_valid_r;
  logic [ SNAP_GROUPS-1:0][WORD_W-1:0] snap_group_r;
  logic [SNAP_GROUP_W-1:0]             snap_group_sel_r;
  logic                                snap_zero_r;
  logic                                snap_unsigned_r;

  always_comb begin
    snap_words = '0;
    for (int p = 0; p < FFE_TAPS - 1; p++) begin
      snap_words[p] = WORD_W'($signed(i_ffe_coef[p]));
    end
    for (int m = 0; m < FBF_TAPS; m++) begin
      snap_words[SNAP_FBF_LOCAL+m] = i_fbf_coef[m];
    end
    snap_words[SNAP_G_LOCAL] = WORD_W'(i_g);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_rd_r          <= 1'b0;
      snap_group_valid_r <= 1'b0;
      o_snap_data        <= '0;
    end else begin
      snap_rd_r          <= i_snap_rd;
      snap_group_valid_r <= snap_rd_r;
      if (snap_group_valid_r) begin
        if (snap_zero_r) begin
          o_snap_data <= '0;
        end else if (snap_unsigned_r) begin
          o_snap_data <= SNAP_W'(snap_group_r[snap_group_sel_r]);
        end else begin
          o_snap_data <= SNAP_W'($signed(snap_group_r[snap_group_sel_r]));
        end
      end
    end
  end

  logic [SNAP_GROUPS-1:0][WORD_W-1:0] group_word;

  always_comb begin
    group_word = '0;
    for (int group = 0; group < SNAP_GROUPS; group++) begin
      for (int word = 0; word < (1 << SNAP_IN_GROUP_W); word++) begin
        if (snap_addr_r[SNAP_IN_GROUP_W-1:0] == SNAP_IN_GROUP_W'(word)) begin
          group_word[group] = snap_words[(group<<SNAP_IN_GROUP_W)+word];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_snap_rd) begin
      snap_addr_r <= i_snap_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snap_rd_r) begin
      snap_group_r     <= group_word;
      snap_group_sel_r <= snap_addr_r[SNAP_IN_GROUP_W+:SNAP_GROUP_W];
      snap_zero_r      <= snap_addr_r >= SNAP_ADDR_W'(DFE_SNAP_WORDS);
      snap_unsigned_r  <= snap_addr_r == SNAP_ADDR_W'(SNAP_G_LOCAL);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SNAP_READ_LATENCY-1:0] pending_r;
  logic [           SNAP_W-1:0] data_before_r;
  logic                         data_changed;
  logic                         in_reset_r;

  always_ff @(posedge i_clk) begin
    data_before_r <= o_snap_data;
    in_reset_r    <= !i_rst_n;
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= {pending_r[SNAP_READ_LATENCY-2:0], i_snap_rd};
    end
  end

  assign data_changed = o_snap_data != data_before_r;

  // The read pipeline is exactly SNAP_READ_LATENCY deep
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[1] == snap_group_valid_r);

  // Read data changes only SNAP_READ_LATENCY clocks after a read
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_changed && !in_reset_r |-> pending_r[SNAP_READ_LATENCY-1]);
`endif

endmodule
