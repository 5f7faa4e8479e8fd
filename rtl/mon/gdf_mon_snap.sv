// Coefficient snapshot: holds the adapting units, copies their words into the snapshot RAM.
module gdf_mon_snap
  import gdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_snap_req,
    input logic i_dec_valid,
    input idx_t i_dec_idx,
    input logic i_rx_valid,

    output logic                   o_snap_hold,
    output logic                   o_snap_rd,
    output logic [SNAP_ADDR_W-1:0] o_snap_addr,
    input  logic [     SNAP_W-1:0] i_ec_snap_data,
    input  logic [     SNAP_W-1:0] i_dfe_snap_data,

    input  logic [SNAP_ADDR_W-1:0] i_snap_raddr,
    output logic [     SNAP_W-1:0] o_snap_rdata,

    output logic o_snap_busy,
    output idx_t o_snap_idx,
    output logic o_snap_done
);

  localparam int RAM_DEPTH = 1 << SNAP_ADDR_W;
  localparam int TICKS_BEFORE_READ = 2;

  typedef enum logic [1:0] {
    SNAP_IDLE = 2'd0,
    SNAP_ARM = 2'd1,  // wait for a decision
    SNAP_SETTLE = 2'd2,  // wait for passes begun before the hold
    SNAP_READ = 2'd3
  } snap_state_e;

  // CONTROL
  snap_state_e state_r;
  logic busy_r;
  logic hold_r;
  logic done_r;
  logic [1:0] tick_count_r;
  logic [SNAP_ADDR_W-1:0] word_r;
  idx_t idx_r;
  logic last_read;
  logic last_write;

  assign last_read = (state_r == SNAP_READ) && (word_r == SNAP_ADDR_W'(SNAP_WORDS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= SNAP_IDLE;
      busy_r       <= 1'b0;
      hold_r       <= 1'b0;
      done_r       <= 1'b0;
      tick_count_r <= '0;
      word_r       <= '0;
      idx_r        <= '0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        SNAP_IDLE: begin
          if (i_snap_req && !busy_r) begin
            state_r <= SNAP_ARM;
            busy_r  <= 1'b1;
          end
        end
        SNAP_ARM: begin
          if (i_dec_valid) begin
            state_r      <= SNAP_SETTLE;
            hold_r       <= 1'b1;
            idx_r        <= i_dec_idx;
            tick_count_r <= '0;
          end
        end
        SNAP_SETTLE: begin
          if (i_rx_valid) begin
            tick_count_r <= tick_count_r + 1'b1;
            if (tick_count_r == 2'(TICKS_BEFORE_READ - 1)) begin
              state_r <= SNAP_READ;
              word_r  <= '0;
            end
          end
        end
        SNAP_READ: begin
          if (last_read) begin
            state_r <= SNAP_IDLE;
          end else begin
            word_r <= word_r + 1'b1;
          end
        end
        default: state_r <= SNAP_IDLE;
      endcase

      // The capture ends with its last RAM write, which trails the last read.
      if (last_write) begin
        busy_r <= 1'b0;
        hold_r <= 1'b0;
        done_r <= 1'b1;
      end
    end
  end

  // READ PORTS
  // Words before the equalizer's and the step taps after it come from the canceller.
  logic word_dfe;
  logic word_step;

  assign word_dfe  = (word_r >= SNAP_ADDR_W'(SNAP_FFE_BASE)) && (word_r < SNAP_ADDR_W'(SNAP_STEP_BASE));
  assign word_step = word_r >= SNAP_ADDR_W'(SNAP_STEP_BASE);
  assign o_snap_rd = (state_r == SNAP_READ);

  always_comb begin
    if (word_step) begin
      o_snap_addr = word_r - SNAP_ADDR_W'(SNAP_STEP_BASE - SNAP_EC_STEP_ADDR);
    end else if (word_dfe) begin
      o_snap_addr = word_r - SNAP_ADDR_W'(SNAP_FFE_BASE);
    end else begin
      o_snap_addr = word_r;
    end
  end

  // RETURN PIPELINE
  logic [SNAP_READ_LATENCY-1:0] return_valid_r;
  logic [SNAP_READ_LATENCY-1:0] return_dfe_r;
  logic [SNAP_ADDR_W-1:0] return_word_r[SNAP_READ_LATENCY];
  logic write_r;
  logic [SNAP_ADDR_W-1:0] write_word_r;
  logic [SNAP_W-1:0] write_data_r;
  logic [SNAP_ADDR_W-1:0] arrived_word;

  assign arrived_word = return_word_r[SNAP_READ_LATENCY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_valid_r <= '0;
      return_dfe_r   <= '0;
      write_r        <= 1'b0;
      write_word_r   <= '0;
      write_data_r   <= '0;
      for (int stage = 0; stage < SNAP_READ_LATENCY; stage++) begin
        return_word_r[stage] <= '0;
      end
    end else begin
      return_valid_r   <= {return_valid_r[SNAP_READ_LATENCY-2:0], o_snap_rd};
      return_dfe_r     <= {return_dfe_r[SNAP_READ_LATENCY-2:0], word_dfe};
      return_word_r[0] <= word_r;
      for (int stage = 1; stage < SNAP_READ_LATENCY; stage++) begin
        return_word_r[stage] <= return_word_r[stage-1];
      end
      write_r <= return_valid_r[SNAP_READ_LATENCY-1];
      if (return_valid_r[SNAP_READ_LATENCY-1]) begin
        write_word_r <= arrived_word;
        write_data_r <= return_dfe_r[SNAP_READ_LATENCY-1] ? i_dfe_snap_data : i_ec_snap_data;
      end
    end
  end

  assign last_write = write_r && (write_word_r == SNAP_ADDR_W'(SNAP_WORDS - 1));

  // SNAPSHOT RAM
  logic read_ok_r;
  logic [SNAP_W-1:0] ram_data;

  gdf_ram_2p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(SNAP_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (write_r),
      .i_wr_addr(write_word_r),
      .i_wr_data(write_data_r),
      .i_rd_en  (!busy_r),
      .i_rd_addr(i_snap_raddr),
      .o_rd_data(ram_data)
  );

  // A read during a capture or in reset returns zero.
  // The macro's data comes late in the cycle, so it is registered before it
  // leaves the unit, and a read takes two cycles from its address.
  logic [SNAP_W-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ok_r <= 1'b0;
      rdata_r   <= '0;
    end else begin
      read_ok_r <= !busy_r;
      rdata_r   <= read_ok_r ? ram_data : '0;
    end
  end

  assign o_snap_rdata = rdata_r;
  assign o_snap_hold  = hold_r;
  assign o_snap_busy  = busy_r;
  assign o_snap_idx   = idx_r;
  assign o_snap_done  = done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_under_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snap_rd |-> o_snap_hold)
  else $error("snapshot read without the hold");

  a_write_under_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r |-> o_snap_hold && o_snap_busy)
  else $error("snapshot write outside a capture");

  a_done_after_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snap_done |-> !o_snap_busy && !o_snap_hold)
  else $error("snapshot done with the capture still open");

  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_snap_hold
  ) && $past(
      i_rst_n
  ) |-> o_snap_done)
  else $error("hold dropped before the last write");

  f_addr_range :
  assert property (@(posedge i_clk) !i_rst_n || !o_snap_rd || word_r < SNAP_ADDR_W'(SNAP_WORDS));
`endif

endmodule
