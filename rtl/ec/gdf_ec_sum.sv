// Echo canceller adder tree, estimate accumulator and residual.
module gdf_ec_sum
  import gdf_pkg::*;
#(
    parameter int LANES  = EC_LANES,
    parameter int PROD_W = EC_COEF_W + LEVEL_W,
    parameter int ACC_W  = 37,
    parameter int LO_W   = 20
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lane products, one slot a clock
    input logic                     i_valid,
    input logic                     i_first,
    input logic                     i_last,
    input logic signed [PROD_W-1:0] i_product [LANES],
    input logic                     i_sat     [LANES],
    input logic                     i_sat_step[LANES],

    // Pass data, taken with the first slot
    input line_t i_rx_sample,
    input idx_t  i_rx_idx,
    input logic  i_subtract,
    input logic  i_clip_event,

    output logic  o_res_valid,
    output line_t o_residual,
    output idx_t  o_res_idx,
    output logic  o_sat_coef,
    output logic  o_sat_step,
    output logic  o_sat_resid,
    output logic  o_sat_err_clip
);

  localparam int GROUPS = 3;
  localparam int GROUP_SIZE = LANES / GROUPS;
  localparam int PART_W = PROD_W + 2;
  localparam int TOTAL_W = PART_W + 2;
  localparam int HI_W = ACC_W - LO_W;
  localparam int ROUND = 1 << (EC_COEF_FRAC - 1);
  localparam int EST_W = ACC_W - EC_COEF_FRAC;
  localparam int DIFF_W = EST_W + 1;
  localparam logic signed [DIFF_W-1:0] LINE_MAX = DIFF_W'((1 << (LINE_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] LINE_MIN = -DIFF_W'(1 << (LINE_W - 1));

  // PASS DATA
  typedef struct packed {
    line_t rx;
    idx_t  idx;
    logic  subtract;
    logic  clip_event;
    logic  sat_coef;
    logic  sat_step;
  } pass_t;

  pass_t head_r;
  pass_t tail_r;
  logic  sat_seen_r;
  logic  step_sat_seen_r;
  logic  lane_sat;
  logic  lane_step_sat;

  always_comb begin
    lane_sat      = 1'b0;
    lane_step_sat = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      lane_sat      = lane_sat | i_sat[l];
      lane_step_sat = lane_step_sat | i_sat_step[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r          <= '0;
      tail_r          <= '0;
      sat_seen_r      <= 1'b0;
      step_sat_seen_r <= 1'b0;
    end else if (i_valid) begin
      if (i_first) begin
        head_r.rx         <= i_rx_sample;
        head_r.idx        <= i_rx_idx;
        head_r.subtract   <= i_subtract;
        head_r.clip_event <= i_clip_event;
        head_r.sat_coef   <= 1'b0;
        head_r.sat_step   <= 1'b0;
      end
      sat_seen_r      <= (sat_seen_r && !i_first) || lane_sat;
      step_sat_seen_r <= (step_sat_seen_r && !i_first) || lane_step_sat;
      if (i_last) begin
        tail_r          <= head_r;
        tail_r.sat_coef <= sat_seen_r || lane_sat;
        tail_r.sat_step <= step_sat_seen_r || lane_step_sat;
      end
    end
  end

  // TREE STAGE 1: THREE GROUPS OF FOUR
  logic signed [PART_W-1:0] part      [GROUPS];
  logic signed [PART_W-1:0] part_r    [GROUPS];
  logic                     a_valid_r;
  logic                     a_first_r;
  logic                     a_last_r;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      part[g] = '0;
      for (int i = 0; i < GROUP_SIZE; i++) begin
        part[g] = part[g] + PART_W'(i_product[g*GROUP_SIZE+i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      a_first_r <= 1'b0;
      a_last_r  <= 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        part_r[g] <= '0;
      end
    end else begin
      a_valid_r <= i_valid;
      a_first_r <= i_valid && i_first;
      a_last_r  <= i_valid && i_last;
      for (int g = 0; g < GROUPS; g++) begin
        part_r[g] <= part[g];
      end
    end
  end

  // TREE STAGE 2: ONE TOTAL A SLOT
  logic signed [TOTAL_W-1:0] total_r;
  logic                      b_valid_r;
  logic                      b_first_r;
  logic                      b_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_r   <= '0;
      b_valid_r <= 1'b0;
      b_first_r <= 1'b0;
      b_last_r  <= 1'b0;
    end else begin
      total_r   <= TOTAL_W'(part_r[0]) + TOTAL_W'(part_r[1]) + TOTAL_W'(part_r[2]);
      b_valid_r <= a_valid_r;
      b_first_r <= a_first_r;
      b_last_r  <= a_last_r;
    end
  end

  // ACCUMULATOR
  // The low part's carry is added to the high part one clock later, which keeps every
  // carry chain near 20 bits. The last carry is added in the finish stage.
  logic signed [ACC_W-1:0] total_ext;
  logic        [   LO_W:0] lo_sum;
  logic        [ LO_W-1:0] acc_lo_r;
  logic signed [ HI_W-1:0] acc_hi_r;
  logic                    carry_r;
  logic                    c_done_r;

  assign total_ext = ACC_W'(total_r);

  always_comb begin
    if (b_first_r) begin
      lo_sum = (LO_W + 1)'(ROUND) + (LO_W + 1)'(total_ext[LO_W-1:0]);
    end else begin
      lo_sum = (LO_W + 1)'(acc_lo_r) + (LO_W + 1)'(total_ext[LO_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_lo_r <= '0;
      acc_hi_r <= '0;
      carry_r  <= 1'b0;
      c_done_r <= 1'b0;
    end else begin
      c_done_r <= b_valid_r && b_last_r;
      if (b_valid_r) begin
        acc_lo_r <= lo_sum[LO_W-1:0];
        carry_r  <= lo_sum[LO_W];
        if (b_first_r) begin
          acc_hi_r <= total_ext[ACC_W-1:LO_W];
        end else begin
          acc_hi_r <= acc_hi_r + total_ext[ACC_W-1:LO_W] + HI_W'(carry_r);
        end
      end
    end
  end

  // FINISH
  logic signed [ACC_W-1:0] est_r;
  logic                    d_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_r     <= '0;
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_done_r;
      if (c_done_r) begin
        est_r <= {acc_hi_r + HI_W'(carry_r), acc_lo_r};
      end
    end
  end

  // RESIDUAL
  logic signed [ EST_W-1:0] est_line;
  logic signed [DIFF_W-1:0] diff;
  line_t                    residual;
  logic                     resid_sat;

  always_comb begin
    est_line = EST_W'(est_r >>> EC_COEF_FRAC);
    diff     = DIFF_W'($signed(tail_r.rx)) - DIFF_W'(est_line);
    if (!tail_r.subtract) begin
      residual  = tail_r.rx;
      resid_sat = 1'b0;
    end else if (diff > LINE_MAX) begin
      residual  = LINE_MAX[LINE_W-1:0];
      resid_sat = 1'b1;
    end else if (diff < LINE_MIN) begin
      residual  = LINE_MIN[LINE_W-1:0];
      resid_sat = 1'b1;
    end else begin
      residual  = diff[LINE_W-1:0];
      resid_sat = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_res_valid    <= 1'b0;
      o_residual     <= '0;
      o_res_idx      <= '0;
      o_sat_coef     <= 1'b0;
      o_sat_step     <= 1'b0;
      o_sat_resid    <= 1'b0;
      o_sat_err_clip <= 1'b0;
    end else begin
      o_res_valid    <= d_valid_r;
      o_sat_coef     <= d_valid_r && tail_r.sat_coef;
      o_sat_step     <= d_valid_r && tail_r.sat_step;
      o_sat_resid    <= d_valid_r && resid_sat;
      o_sat_err_clip <= d_valid_r && tail_r.clip_event;
      if (d_valid_r) begin
        o_residual <= residual;
        o_res_idx  <= tail_r.idx;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_last_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_first |-> !(i_last));
  a_finish_before_next_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_last |-> !c_done_r && !d_valid_r);
`endif

endmodule
