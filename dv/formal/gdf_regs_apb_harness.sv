// Proof harness of the register file's APB handshake, against a free APB4 master.
module gdf_regs_apb_harness
  import gdf_pkg::*;
  import gdf_regs_map_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [REG_ADDR_W-1:0] i_paddr,
    input logic [          31:0] i_pwdata,
    input logic [           3:0] i_pstrb,
    input logic [           2:0] i_pprot,

    input logic    [SNAP_W-1:0] i_snap_rdata,
    input status_t              i_status,
    input events_t              i_events
);

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic unused_irq;
  cfg_t unused_cfg;
  logic unused_soft_reset;
  logic unused_retrain;
  logic unused_apply;
  logic unused_const_apply;
  logic unused_snap_req;
  logic [SNAP_ADDR_W-1:0] unused_snap_raddr;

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
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (unused_irq),
      .o_cfg        (unused_cfg),
      .o_soft_reset (unused_soft_reset),
      .o_retrain_cmd(unused_retrain),
      .o_apply      (unused_apply),
      .o_const_apply(unused_const_apply),
      .o_snap_req   (unused_snap_req),
      .o_snap_raddr (unused_snap_raddr),
      .i_snap_rdata (i_snap_rdata),
      .i_status     (i_status),
      .i_events     (i_events)
  );

  // ENVIRONMENT
  // The solver starts from any state, so the first cycle is held in reset with
  // the bus idle.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Bus of the previous cycle
  logic setup_r;
  logic wait_r;  // access phase that did not complete
  logic write_r;
  logic [REG_ADDR_W-1:0] addr_r;
  logic [31:0] wdata_r;
  logic [3:0] strb_r;

  always_ff @(posedge i_clk) begin
    setup_r <= i_psel && !i_penable;
    wait_r  <= i_psel && i_penable && !pready;
    write_r <= i_pwrite;
    addr_r  <= i_paddr;
    wdata_r <= i_pwdata;
    strb_r  <= i_pstrb;
  end

  // APB4 master rules: setup, then access held until ready
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (!i_psel);
    end
    assume (i_psel || !i_penable);
    if (started_r) begin
      assume ((setup_r || wait_r) == (i_psel && i_penable));
      if (setup_r || wait_r) begin
        assume (i_pwrite == write_r);
        assume (i_paddr == addr_r);
        assume (i_pwdata == wdata_r);
        assume (i_pstrb == strb_r);
      end
    end
  end

  // TRANSFER MODEL
  logic access;
  logic snap_read;
  logic [1:0] served_r;  // access cycles out of reset, saturating

  assign access = i_psel && i_penable;
  assign snap_read = !i_pwrite && (i_paddr >= REG_ADDR_W'(SNAP_BASE))
      && (i_paddr < REG_ADDR_W'(SNAP_BASE + 4 * SNAP_WINDOW_WORDS));

  // A reset in the access phase restarts the transfer.
  always_ff @(posedge i_clk) begin
    if (!access || pready || !i_rst_n) begin
      served_r <= '0;
    end else if (served_r != 2'd3) begin
      served_r <= served_r + 1'b1;
    end
  end

  // PROPERTIES
  localparam int WORD_W = REG_ADDR_W - 2;
  localparam logic [31:0] ID_WORD = 32'((ID_BLOCK_RESET << ID_BLOCK_LSB) | (ID_VERSION_RESET << ID_VERSION_LSB));
  localparam logic [WORD_W-1:0] ID_INDEX = WORD_W'(ID_ADDR >> 2);
  localparam logic [WORD_W-1:0] STATUS_INDEX = WORD_W'(STATUS_ADDR >> 2);
  localparam logic [WORD_W-1:0] SNAP_END_INDEX = WORD_W'((SNAP_BASE >> 2) + SNAP_WINDOW_WORDS);

  logic [WORD_W-1:0] word;

  assign word = i_paddr[REG_ADDR_W-1:2];

  always_comb begin
    if (started_r) begin
      // Ready in the second access cycle out of reset, the third for a snapshot read
      assert (pready == (i_rst_n && access && (served_r == (snap_read ? 2'd2 : 2'd1))));

      if (i_rst_n && !pready) begin
        assert (!pslverr);
        assert (prdata == '0);
      end
      assert (!pslverr || (prdata == '0));

      if (pready && !i_pwrite && (word == ID_INDEX)) begin
        assert (!pslverr);
        assert (prdata == ID_WORD);
      end
      if (pready && i_pwrite && ((word == ID_INDEX) || (word == STATUS_INDEX))) begin
        assert (pslverr);
      end
      if (pready && (word >= SNAP_END_INDEX)) begin
        assert (pslverr);
      end
    end
  end

  // Address flop against the transfer's address, which induction needs
  always_comb begin
    if (started_r && access) begin
      assert (u_regs.word_addr_r == i_paddr[REG_ADDR_W-1:2]);
    end
  end

endmodule
