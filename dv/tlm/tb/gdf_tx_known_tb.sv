// Transmitter outputs stay known from reset on, under random modes, constellation codes and gains.
module gdf_tx_known_tb
  import gdf_pkg::*;
;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned RESET_CYCLES = 4;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DESIGN
  logic                  rst_n;
  cfg_t                  cfg;
  mode_t                 mode;
  logic                  dac_strobe;
  logic   [   DAC_W-1:0] dac_data;
  logic                  txd_valid;
  logic   [BITS_MAX-1:0] txd_data;
  logic                  txd_pop;
  logic                  sym_valid;
  level_t                sym_level;
  idx_t                  sym_idx;
  logic                  data_active;
  logic                  tx_open;
  logic                  sat_dac;

  gdf_tx u_tx (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_mode       (mode),
      .i_dac_strobe (dac_strobe),
      .o_dac_data   (dac_data),
      .i_txd_valid  (txd_valid),
      .i_txd_data   (txd_data),
      .o_txd_pop    (txd_pop),
      .o_sym_valid  (sym_valid),
      .o_sym_level  (sym_level),
      .o_sym_idx    (sym_idx),
      .o_data_active(data_active),
      .o_tx_open    (tx_open),
      .o_sat_dac    (sat_dac)
  );

  gdf_tb_watchdog #(.CYCLES(2 * CYCLES)) u_watchdog (.i_clk(clk));

  // STIMULUS
  int unsigned cycle = 0;
  int unsigned gap = 6;
  int unsigned next_strobe = 0;
  int unsigned block_left = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned symbols = 0;
  int unsigned switched = 0;

  initial begin
    cfg        = '0;
    mode       = '0;
    rst_n      = 1'b0;
    dac_strobe = 1'b0;
    txd_valid  = 1'b0;
    txd_data   = '0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= cycle >= RESET_CYCLES - 1;

    // Strobes at least five clocks apart, the mode and settings changed in blocks
    dac_strobe <= 1'b0;
    if (rst_n && next_strobe == 0) begin
      dac_strobe <= 1'b1;
      next_strobe <= gap;
      txd_valid <= ($urandom_range(9) != 0);
      txd_data <= BITS_MAX'($urandom);
      if (block_left == 0) begin
        block_left <= $urandom_range(400, 20);
        gap <= $urandom_range(48, 5);
        cfg.common.data_const <= const_e'($urandom_range(7));
        cfg.tx.gain <= 8'($urandom);
        mode.phase <= phase_e'($urandom_range(5));
        mode.tx_src <= txsrc_e'($urandom_range(3));
        mode.tx_pattern <= pattern_e'($urandom_range(3));
        if ($urandom_range(2) == 0) begin
          mode.phase <= PHASE_4;
          mode.tx_src <= TXSRC_PATTERN;
          mode.tx_pattern <= PAT_MARKER;
        end
      end else begin
        block_left <= block_left - 1;
        if (data_active && $urandom_range(20) == 0) begin
          mode.tx_src <= TXSRC_DATA;
        end
      end
    end else if (next_strobe != 0) begin
      next_strobe <= next_strobe - 1;
    end
  end

  // CHECKS
  always @(negedge clk) begin
    if (rst_n && cycle > RESET_CYCLES) begin
      if ($isunknown({dac_data, txd_pop, sym_valid, sym_idx, data_active, tx_open, sat_dac})) begin
        $error("unknown transmitter output at cycle %0d", cycle);
        errors <= errors + 1;
      end
      if (sym_valid) begin
        if ($isunknown(sym_level)) begin
          $error("unknown level at cycle %0d", cycle);
          errors <= errors + 1;
        end
        symbols  <= symbols + 1;
        switched <= switched + 32'(data_active);
      end
      checks <= checks + 1;
    end
    if (cycle == CYCLES) begin
      $display("result: %0d symbols, %0d switched, %0d unknown outputs", symbols, switched, errors);
      if (symbols == 0 || switched == 0 || errors != 0) begin
        $fatal(1, "FAIL: unknown outputs or no switched symbols");
      end
      $display("PASS: %0d checks", checks);
      $finish;
    end
  end

endmodule
