// Exponential mean square of one 16-bit sample stream.
module gdf_mon_avg #(
    parameter logic [31:0] RESET_VALUE = '0,
    parameter bit          LIMIT       = 1'b0
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic signed [15:0] i_sample,
    input  logic               i_limit,
    input  logic               i_hold,
    input  logic        [ 4:0] i_shift,
    output logic        [31:0] o_avg,
    output logic               o_written
);

  // Every add is split into 16-bit halves over two stages to keep carry chains short.
  localparam int STAGES = 8;
  localparam int HALF_W = 16;
  localparam int BYTE_W = 8;

  // STAGE VALIDS
  logic [STAGES-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_valid};
    end
  end

  // SQUARE
  logic [HALF_W-1:0] magnitude_r;
  logic [HALF_W-1:0] high_high_r;
  logic [HALF_W-1:0] high_low_r;
  logic [HALF_W-1:0] low_low_r;
  logic [HALF_W:0] square_low_r;
  logic [HALF_W-1:0] square_high_part_r;
  logic [8:0] cross_high_r;
  logic [2*HALF_W-1:0] square_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      magnitude_r        <= '0;
      high_high_r        <= '0;
      high_low_r         <= '0;
      low_low_r          <= '0;
      square_low_r       <= '0;
      square_high_part_r <= '0;
      cross_high_r       <= '0;
      square_r           <= '0;
    end else begin
      if (i_valid) begin
        magnitude_r <= i_sample[15] ? $unsigned(-i_sample) : $unsigned(i_sample);
      end

      // m^2 = hh 2^16 + hl 2^9 + ll for m = h 2^8 + l
      if (stage_r[0]) begin
        high_high_r <= magnitude_r[HALF_W-1:BYTE_W] * magnitude_r[HALF_W-1:BYTE_W];
        high_low_r  <= magnitude_r[HALF_W-1:BYTE_W] * magnitude_r[BYTE_W-1:0];
        low_low_r   <= magnitude_r[BYTE_W-1:0] * magnitude_r[BYTE_W-1:0];
      end
      if (stage_r[1]) begin
        square_low_r       <= {1'b0, high_low_r[6:0], 9'b0} + {1'b0, low_low_r};
        square_high_part_r <= high_high_r;
        cross_high_r       <= high_low_r[HALF_W-1:7];
      end
      if (stage_r[2]) begin
        square_r <= {
          square_high_part_r + HALF_W'(cross_high_r) + HALF_W'(square_low_r[HALF_W]),
          square_low_r[HALF_W-1:0]
        };
      end
    end
  end

  // LIMIT AND HOLD
  // A held sample equals the average, so the update leaves it unchanged. The limit is chosen only
  // below the square, which never passes 2^30, so its low 32 bits hold it.
  logic [31:0] avg_r;
  logic limit_r;
  logic hold_r;
  logic [2*HALF_W:0] four_avg;
  logic [2*HALF_W-1:0] sample_square;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= 1'b0;
      hold_r  <= 1'b0;
    end else if (i_valid) begin
      limit_r <= LIMIT && i_limit;
      hold_r  <= LIMIT && i_hold;
    end
  end

  assign four_avg = {avg_r[2*HALF_W-2:0], 2'b00};

  always_comb begin
    if (hold_r) begin
      sample_square = avg_r;
    end else if (limit_r && ({1'b0, square_r} > four_avg)) begin
      sample_square = four_avg[2*HALF_W-1:0];
    end else begin
      sample_square = square_r;
    end
  end

  // DIFFERENCE AND STEP
  logic [HALF_W:0] diff_low_r;
  logic signed [32:0] diff_r;
  logic signed [32:0] step_r;
  logic [HALF_W:0] sum_low_r;
  logic written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_low_r <= '0;
      diff_r     <= '0;
      step_r     <= '0;
      sum_low_r  <= '0;
    end else begin
      if (stage_r[3]) begin
        diff_low_r <= {1'b0, sample_square[HALF_W-1:0]} - {1'b0, avg_r[HALF_W-1:0]};
      end
      if (stage_r[4]) begin
        diff_r <= {
          {1'b0, sample_square[31:HALF_W]} - {1'b0, avg_r[31:HALF_W]} - 17'(diff_low_r[HALF_W]),
          diff_low_r[HALF_W-1:0]
        };
      end
      if (stage_r[5]) begin
        step_r <= diff_r >>> i_shift;
      end
      if (stage_r[6]) begin
        sum_low_r <= {1'b0, avg_r[HALF_W-1:0]} + {1'b0, step_r[HALF_W-1:0]};
      end
    end
  end

  // UPDATE
  // The new average lies between the old one and the square, so 32 bits hold it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avg_r     <= RESET_VALUE;
      written_r <= 1'b0;
    end else begin
      written_r <= stage_r[7];
      if (stage_r[7]) begin
        avg_r <= {
          avg_r[31:HALF_W] + step_r[31:HALF_W] + HALF_W'(sum_low_r[HALF_W]), sum_low_r[HALF_W-1:0]
        };
      end
    end
  end

  assign o_avg     = avg_r;
  assign o_written = written_r;

  logic unused_bits;
  assign unused_bits = step_r[32];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid [* STAGES - 1])
  else $error("samples closer than the averaging pipeline");

  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avg_r <= 32'h4000_0000)
  else $error("average above the largest square");

  a_square :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r[3] |-> square_r == 32'(magnitude_r) * 32'(magnitude_r))
  else $error("split square differs from the product");
`endif

endmodule
