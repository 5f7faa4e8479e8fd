// Echo canceller step-tap control: master steps to compensate and the learning window.
module gdf_ec_step
  import gdf_pkg::*;
#(
    parameter int RECORDS  = 32,
    parameter int WINDOW_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_step_done,
    input logic i_step_dir,

    // Pass start, in the cycle of i_rx_valid
    input  logic                              i_rx_valid,
    input  logic        [$clog2(RECORDS)-1:0] i_rx_slot,
    input  logic                              i_clear,
    input  logic                              i_step_en,
    input  logic                              i_snap_hold,
    input  logic                              i_learn_ok,
    input  logic        [       WINDOW_W-1:0] i_window,
    output logic signed [     EC_STEPS_W-1:0] o_comp,

    // Learning marks of the error symbol
    input logic [$clog2(RECORDS)-1:0] i_lookup_slot,
    output logic o_lookup_learn,
    output logic o_lookup_up
);

  localparam int SUM_W = EC_STEPS_W + 2;
  localparam int LIMIT = 3;

  typedef logic signed [EC_STEPS_W-1:0] steps_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic steps_t steps_sat(input sum_t value);
    if (value > sum_t'(LIMIT)) begin
      return steps_t'(LIMIT);
    end else if (value < -sum_t'(LIMIT)) begin
      return -steps_t'(LIMIT);
    end
    return steps_t'(value);
  endfunction

  // A step moves the ADC strobes from its step_done cycle on, and a symbol leaves the front
  // end EC_STEP_RX_DELAY clocks after its selected strobe. So the delayed pulse marks the first
  // symbol sampled after the step, and the compensation waits EC_STEP_PASS_DELAY more passes
  // for the matched filter's centre taps.
  logic   [EC_STEP_RX_DELAY-1:0] due_r;
  logic   [EC_STEP_RX_DELAY-1:0] due_up_r;
  steps_t                        first_r;  // steps due since the last pass
  steps_t                        line_r                                    [EC_STEP_PASS_DELAY];
  steps_t                        held_r;  // deferred by the snapshot hold
  logic   [        WINDOW_W-1:0] window_r;
  logic                          window_up_r;
  logic                          record_learn_r                            [           RECORDS];
  logic                          record_up_r                               [           RECORDS];

  steps_t                        due_now;
  sum_t                          first_sum;
  sum_t                          steps_sum;
  steps_t                        first_new;
  steps_t                        steps;
  logic                          comp_hold;
  logic                          comp_go;
  logic   [        WINDOW_W-1:0] window_new;
  logic                          window_up_new;
  logic                          learn_symbol;

  // STEPS OF THE PASS
  always_comb begin
    due_now = '0;
    if (due_r[EC_STEP_RX_DELAY-1]) begin
      due_now = due_up_r[EC_STEP_RX_DELAY-1] ? steps_t'(1) : -steps_t'(1);
    end
    first_sum = sum_t'(first_r) + sum_t'(due_now);
    steps_sum = sum_t'(line_r[EC_STEP_PASS_DELAY-1]) + sum_t'(held_r);
    first_new = steps_sat(first_sum);
    steps = steps_sat(steps_sum);

    comp_hold = !i_clear && i_step_en && i_snap_hold;
    comp_go = !i_clear && i_step_en && !i_snap_hold && steps != '0;
    o_comp = comp_go ? steps : '0;

    window_new = window_r;
    window_up_new = window_up_r;
    if (i_clear) begin
      window_new = '0;
    end else if (comp_go) begin
      window_new = i_learn_ok ? i_window : '0;
      window_up_new = !steps[EC_STEPS_W-1];
    end
    learn_symbol = window_new != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r       <= '0;
      due_up_r    <= '0;
      first_r     <= '0;
      held_r      <= '0;
      window_r    <= '0;
      window_up_r <= 1'b0;
      for (int i = 0; i < EC_STEP_PASS_DELAY; i++) begin
        line_r[i] <= '0;
      end
    end else begin
      due_r    <= {due_r[EC_STEP_RX_DELAY-2:0], i_step_done};
      due_up_r <= {due_up_r[EC_STEP_RX_DELAY-2:0], i_step_dir};
      if (i_rx_valid) begin
        first_r     <= '0;
        held_r      <= comp_hold ? steps : '0;
        window_r    <= learn_symbol ? window_new - 1'b1 : '0;
        window_up_r <= window_up_new;
        line_r[0]   <= i_clear ? '0 : first_new;
        for (int i = 1; i < EC_STEP_PASS_DELAY; i++) begin
          line_r[i] <= i_clear ? '0 : line_r[i-1];
        end
      end else begin
        first_r <= first_new;
      end
    end
  end

  // LEARNING MARKS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RECORDS; r++) begin
        record_learn_r[r] <= 1'b0;
        record_up_r[r]    <= 1'b0;
      end
    end else if (i_rx_valid) begin
      record_learn_r[i_rx_slot] <= learn_symbol;
      record_up_r[i_rx_slot]    <= window_up_new;
    end
  end

  assign o_lookup_learn = record_learn_r[i_lookup_slot];
  assign o_lookup_up    = record_up_r[i_lookup_slot];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_due_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   first_sum <= sum_t'(LIMIT) && first_sum >= -sum_t'(LIMIT));
  a_pass_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rx_valid |-> steps_sum <= sum_t'(LIMIT) && steps_sum >= -sum_t'(LIMIT));
`endif

endmodule
