// Synthesized block started from unknown state: control outputs must be known out of reset.

module gdf_gate_reset_tb;
  import gdf_pkg::*;

  localparam real CLOCK_PERIOD_NS = 10.417;
  localparam int RESET_CYCLES = 16;
  localparam int MID_RESET_CYCLES = 3;
  localparam int RUN_CYCLES = 600;
  localparam int STROBE_CYCLES = 24;  // four strobes a symbol at 96 clocks a symbol
  localparam int CONTROL_W = 7 + PGA_W + RATE_W;
  localparam int APB_TIMEOUT = 8;
  localparam int REQUEST_TIMEOUT = 20000;
  localparam int HELD_CYCLES = 5;
  localparam int SOFT_RESET_CYCLES = 4;
  localparam int TRANSFERS = 9;
  localparam logic [12:0] ID_ADDR = 13'h000;
  localparam logic [12:0] CTRL_ADDR = 13'h004;
  localparam logic [12:0] KP_ADDR = 13'h138;
  localparam logic [12:0] QUIET_TIME_ADDR = 13'h144;
  localparam logic [12:0] AGC_TIME_ADDR = 13'h15C;
  localparam logic [31:0] ID_VALUE = 32'h4744_0100;  // BLOCK and VERSION of the register map
  localparam logic [31:0] SOFT_RESET = 32'h0000_0001;
  localparam logic [31:0] KP_GEAR0_FULL = 32'h0906_0400;  // CFG_KP at reset but SHIFT_0 = 0

  // DUT PORTS
  logic              i_clk;
  logic              i_rst_n;
  logic              i_psel;
  logic              i_penable;
  logic              i_pwrite;
  logic [      12:0] i_paddr;
  logic [      31:0] i_pwdata;
  logic [       3:0] i_pstrb;
  logic [       2:0] i_pprot;
  logic [      31:0] o_prdata;
  logic              o_pready;
  logic              o_pslverr;
  logic              o_irq;
  logic              i_tx_tvalid;
  logic              o_tx_tready;
  logic [       7:0] i_tx_tdata;
  logic              o_rx_tvalid;
  logic              i_rx_tready;
  logic [       7:0] o_rx_tdata;
  logic [       1:0] o_rx_tuser;
  logic              i_adc_valid;
  logic [ ADC_W-1:0] i_adc_data;
  logic              i_dac_strobe;
  logic [ DAC_W-1:0] o_dac_data;
  logic              o_tx_loop_timed;
  logic [RATE_W-1:0] o_afe_rate;
  logic [ PGA_W-1:0] o_pga_code;
  logic              o_phase_req;
  logic              o_phase_dir;
  logic              i_phase_ack;
  logic              o_link_up;

  gdf_top u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_irq          (o_irq),
      .i_tx_tvalid    (i_tx_tvalid),
      .o_tx_tready    (o_tx_tready),
      .i_tx_tdata     (i_tx_tdata),
      .o_rx_tvalid    (o_rx_tvalid),
      .i_rx_tready    (i_rx_tready),
      .o_rx_tdata     (o_rx_tdata),
      .o_rx_tuser     (o_rx_tuser),
      .i_adc_valid    (i_adc_valid),
      .i_adc_data     (i_adc_data),
      .i_dac_strobe   (i_dac_strobe),
      .o_dac_data     (o_dac_data),
      .o_tx_loop_timed(o_tx_loop_timed),
      .o_afe_rate     (o_afe_rate),
      .o_pga_code     (o_pga_code),
      .o_phase_req    (o_phase_req),
      .o_phase_dir    (o_phase_dir),
      .i_phase_ack    (i_phase_ack),
      .o_link_up      (o_link_up)
  );

  // CLOCK
  initial begin
    i_clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2.0) i_clk = ~i_clk;
  end

  // CONTROL OUTPUTS
  logic [CONTROL_W-1:0] control;
  assign control = {
    o_pready,
    o_tx_tready,
    o_rx_tvalid,
    o_phase_req,
    o_irq,
    o_link_up,
    o_pga_code,
    o_afe_rate,
    o_tx_loop_timed
  };

  int   cycle;
  int   checks;
  int   unknown_cycles;
  int   reset_errors;
  int   transfers;
  int   soft_left;
  int   held_resets;
  logic ack_hold;
  logic setup_prev;
  logic request_prev;

  // STIMULUS
  // Every input is driven to a known value from time zero, so any unknown
  // output comes from the netlist's own state.
  initial begin
    i_rst_n      = 1'b0;
    i_psel       = 1'b0;
    i_penable    = 1'b0;
    i_pwrite     = 1'b0;
    i_paddr      = '0;
    i_pwdata     = '0;
    i_pstrb      = '0;
    i_pprot      = '0;
    i_tx_tdata   = '0;
    i_rx_tready  = 1'b1;
    i_adc_valid  = 1'b0;
    i_adc_data   = '0;
    i_dac_strobe = 1'b0;
    i_phase_ack  = 1'b0;
    ack_hold     = 1'b0;
  end

  // Transmit data is offered whenever reset is off, and the front end keeps
  // strobing through every reset.
  assign i_tx_tvalid = i_rst_n;

  always @(posedge i_clk) begin
    cycle        <= cycle + 1;
    i_adc_valid  <= (cycle % STROBE_CYCLES) == 0;
    i_dac_strobe <= (cycle % STROBE_CYCLES) == STROBE_CYCLES / 2;
    i_adc_data   <= ADC_W'($urandom_range(0, (1 << ADC_W) - 1));
    i_tx_tdata   <= 8'($urandom_range(0, 255));
    i_phase_ack  <= o_phase_req === 1'b1 && !i_phase_ack && i_rst_n && !ack_hold;
  end

  // APB TRANSFER
  // Called just after a rising edge, so the setup phase is the next cycle.
  // The completion is seen half a cycle before the edge that ends it.
  task automatic apb_transfer(input logic write, input logic [12:0] address,
                              input logic [31:0] write_data, input logic [31:0] expected);
    int waited;
    i_psel    <= 1'b1;
    i_penable <= 1'b0;
    i_pwrite  <= write;
    i_paddr   <= address;
    i_pwdata  <= write_data;
    i_pstrb   <= write ? 4'hf : 4'h0;
    @(posedge i_clk);
    i_penable <= 1'b1;
    waited = 0;
    forever begin
      @(negedge i_clk);
      if (o_pready === 1'b1) break;
      waited++;
      if (waited > APB_TIMEOUT) begin
        $error("transfer to %h not ready after %0d cycles", address, waited);
        break;
      end
    end
    if (o_pslverr !== 1'b0) begin
      $error("transfer to %h: pslverr %b", address, o_pslverr);
    end
    if (!write && o_prdata !== expected) begin
      $error("read of %h gave %h, expected %h", address, o_prdata, expected);
    end
    transfers++;
    @(posedge i_clk);
    i_psel    <= 1'b0;
    i_penable <= 1'b0;
    i_pwrite  <= 1'b0;
  endtask

  // Reset ends at this edge, and the next transfer starts in the first cycle out of it
  task automatic end_reset();
    @(posedge i_clk);
    i_rst_n <= 1'b1;
  endtask

  // The front end holds off its acknowledge until a step request has stood for a few cycles
  task automatic hold_request();
    int waited;
    ack_hold <= 1'b1;
    repeat (3) @(posedge i_clk);
    waited = 0;
    while (o_phase_req !== 1'b1 && waited < REQUEST_TIMEOUT) begin
      @(posedge i_clk);
      waited++;
    end
    if (o_phase_req !== 1'b1) begin
      $error("no phase step request within %0d cycles", REQUEST_TIMEOUT);
    end
    repeat (HELD_CYCLES) @(posedge i_clk);
  endtask

  // SEQUENCE
  initial begin
    cycle = 0;
    checks = 0;
    unknown_cycles = 0;
    reset_errors = 0;
    transfers = 0;
    soft_left = 0;
    held_resets = 0;

    // Hard reset from unknown state
    repeat (RESET_CYCLES - 1) @(posedge i_clk);
    end_reset();
    apb_transfer(1'b0, ID_ADDR, '0, ID_VALUE);
    repeat (RUN_CYCLES) @(posedge i_clk);

    // Soft reset in traffic, with the register file still answering
    apb_transfer(1'b1, CTRL_ADDR, SOFT_RESET, '0);
    apb_transfer(1'b0, ID_ADDR, '0, ID_VALUE);
    repeat (RUN_CYCLES) @(posedge i_clk);

    // Short hard reset in traffic
    i_rst_n <= 1'b0;
    repeat (MID_RESET_CYCLES - 1) @(posedge i_clk);
    end_reset();
    apb_transfer(1'b0, ID_ADDR, '0, ID_VALUE);
    repeat (RUN_CYCLES) @(posedge i_clk);

    // Timing loop stepping on the random samples
    // A slave that leaves its quiet state and gain acquisition after one symbol each adapts with
    // its loop on, and gear 0 at full gain turns the detector's noise into a step request a symbol.
    apb_transfer(1'b1, QUIET_TIME_ADDR, 32'd1, '0);
    apb_transfer(1'b1, AGC_TIME_ADDR, 32'd1, '0);
    apb_transfer(1'b1, KP_ADDR, KP_GEAR0_FULL, '0);

    // Step request held into a soft reset
    hold_request();
    apb_transfer(1'b1, CTRL_ADDR, SOFT_RESET, '0);
    ack_hold <= 1'b0;
    repeat (RUN_CYCLES) @(posedge i_clk);

    // Step request held into a hard reset
    hold_request();
    i_rst_n <= 1'b0;
    @(posedge i_clk);
    ack_hold <= 1'b0;
    repeat (MID_RESET_CYCLES - 2) @(posedge i_clk);
    end_reset();
    apb_transfer(1'b0, ID_ADDR, '0, ID_VALUE);
    repeat (RUN_CYCLES) @(posedge i_clk);

    @(negedge i_clk);
    if (transfers != TRANSFERS) begin
      $error("%0d of %0d transfers completed", transfers, TRANSFERS);
    end
    if (checks < RESET_CYCLES + 5 * RUN_CYCLES) begin
      $error("only %0d checks ran", checks);
    end
    if (held_resets != 2) begin
      $error("%0d of 2 resets started with a step request held", held_resets);
    end
    if (unknown_cycles != 0) begin
      $error("%0d cycles with an unknown control output", unknown_cycles);
    end else if (reset_errors != 0) begin
      $error("%0d reset cycles with an output that the reset holds low, %0d cycles checked",
             reset_errors, checks);
    end else begin
      $display("gate reset: %0d cycles checked, every control output known", checks);
    end
    $finish;
  end

  // CHECKS
  // Outputs are sampled on the falling edge, half a period after the
  // netlist's registers have moved. Only the time before the first edge of
  // reset goes unchecked.
  always @(negedge i_clk) begin
    if (cycle > 0) begin
      checks++;
      if ($isunknown(control)) begin
        unknown_cycles++;
        $error("cycle %0d: unknown control output %b", cycle, control);
      end
    end
  end

  // Every cycle of a hard reset holds the ready, valid and request outputs low, the first included
  always @(negedge i_clk) begin
    if (cycle > 0 && !i_rst_n &&
        (o_pready !== 1'b0 || o_tx_tready !== 1'b0 || o_rx_tvalid !== 1'b0 || o_phase_req !== 1'b0)) begin
      reset_errors++;
      $error("cycle %0d in hard reset: pready %b tx_tready %b rx_tvalid %b phase_req %b", cycle,
             o_pready, o_tx_tready, o_rx_tvalid, o_phase_req);
    end
  end

  // SOFT RESET AND HELD REQUESTS
  // The register file acts in the first access cycle of the CTRL write and drives its commands from
  // the next, the cycle in which o_pready completes the write, so the soft reset's four cycles start
  // there. The offered receive beat survives a soft reset, so only the transmit ready and the step
  // request are checked. The test counts the resets that start with a request held by the front end.
  always @(negedge i_clk) begin
    if (soft_left > 0) begin
      soft_left--;
      if (o_tx_tready !== 1'b0 || o_phase_req !== 1'b0) begin
        reset_errors++;
        $error("cycle %0d in soft reset: tx_tready %b phase_req %b", cycle, o_tx_tready,
               o_phase_req);
      end
    end
    if (!i_rst_n && request_prev && ack_hold) held_resets++;
    if (i_psel && i_penable && setup_prev && i_pwrite && i_paddr == CTRL_ADDR && i_pwdata[0]) begin
      soft_left = SOFT_RESET_CYCLES;
      if (o_phase_req === 1'b1 && ack_hold) held_resets++;
    end
    setup_prev   = i_psel && !i_penable;
    request_prev = i_rst_n && o_phase_req === 1'b1;
  end

endmodule
