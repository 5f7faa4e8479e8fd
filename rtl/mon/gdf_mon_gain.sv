// Gain watch: agreement of the slicer error's sign with the equalizer input's sign in data mode.
module gdf_mon_gain
  import gdf_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  phase_e i_phase,
    input  logic   i_dec_valid,
    input  logic   i_dec_data_const,
    input  z_t     i_err,
    input  x_t     i_x_cursor,
    output logic   o_watch
);

  localparam int SHIFT = 6;  // GAIN_WATCH_SHIFT
  localparam int AVG_W = 14;
  localparam logic signed [AVG_W-1:0] ONE = 14'sd4096;
  localparam logic [AVG_W-1:0] ON_LEVEL = 14'd2048;
  localparam logic [AVG_W-1:0] OFF_LEVEL = 14'd512;

  // SIGN AGREEMENT
  logic                    active;
  logic                    error_zero;
  logic                    agree;
  logic signed [AVG_W-1:0] target;

  assign active     = (i_phase == PHASE_4) && i_dec_data_const;
  assign error_zero = (i_err == '0);
  assign agree      = (i_err[Z_W-1] == i_x_cursor[X_W-1]);

  always_comb begin
    if (error_zero) begin
      target = '0;
    end else if (agree) begin
      target = ONE;
    end else begin
      target = -ONE;
    end
  end

  // AVERAGE AND HYSTERESIS
  logic signed [AVG_W-1:0] avg_r;
  logic signed [  AVG_W:0] step;
  logic signed [AVG_W-1:0] avg_nxt;
  logic        [AVG_W-1:0] distance;

  assign step = ($signed({target[AVG_W-1], target}) - $signed({avg_r[AVG_W-1], avg_r})) >>> SHIFT;
  assign avg_nxt = AVG_W'($signed({avg_r[AVG_W-1], avg_r}) + step);
  assign distance = avg_nxt[AVG_W-1] ? AVG_W'(-avg_nxt) : AVG_W'(avg_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avg_r   <= '0;
      o_watch <= 1'b0;
    end else if (i_dec_valid) begin
      if (!active) begin
        avg_r   <= '0;
        o_watch <= 1'b0;
      end else begin
        avg_r <= avg_nxt;
        if (distance >= ON_LEVEL) begin
          o_watch <= 1'b1;
        end else if (distance < OFF_LEVEL) begin
          o_watch <= 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_average_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (avg_r <= ONE) && (avg_r >= -ONE))
  else $error("gain watch average outside -4096 to 4096");

  a_watch_data_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid && !active |=> !o_watch)
  else $error("gain watch outside data decisions in phase 4");
`endif

endmodule
