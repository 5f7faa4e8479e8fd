// Base-2 logarithm from the leading one and a table of the fraction bits below it.
module gdf_agc_log2 #(
    parameter  int IN_W       = 16,
    parameter  int FRACTION_W = 4,                  // 4 or 6
    localparam int EXP_W      = $clog2(IN_W),
    localparam int LOG_W      = EXP_W + FRACTION_W
) (
    input  logic [ IN_W-1:0] i_value,
    output logic [LOG_W-1:0] o_log
);

  // FRACTION TABLES
  // round(16 log2(1 + m / 16)) and round(64 log2(1 + m / 64)) for the bits m below the leading one
  localparam logic [3:0] FRACTION_16[16] = '{
      4'd0,
      4'd1,
      4'd3,
      4'd4,
      4'd5,
      4'd6,
      4'd7,
      4'd8,
      4'd9,
      4'd10,
      4'd11,
      4'd12,
      4'd13,
      4'd14,
      4'd15,
      4'd15
  };
  localparam logic [5:0] FRACTION_64[64] = '{
      6'd0,
      6'd1,
      6'd3,
      6'd4,
      6'd6,
      6'd7,
      6'd8,
      6'd10,
      6'd11,
      6'd12,
      6'd13,
      6'd15,
      6'd16,
      6'd17,
      6'd18,
      6'd19,
      6'd21,
      6'd22,
      6'd23,
      6'd24,
      6'd25,
      6'd26,
      6'd27,
      6'd28,
      6'd29,
      6'd30,
      6'd31,
      6'd32,
      6'd34,
      6'd35,
      6'd35,
      6'd36,
      6'd37,
      6'd38,
      6'd39,
      6'd40,
      6'd41,
      6'd42,
      6'd43,
      6'd44,
      6'd45,
      6'd46,
      6'd47,
      6'd47,
      6'd48,
      6'd49,
      6'd50,
      6'd51,
      6'd52,
      6'd52,
      6'd53,
      6'd54,
      6'd55,
      6'd56,
      6'd56,
      6'd57,
      6'd58,
      6'd59,
      6'd60,
      6'd60,
      6'd61,
      6'd62,
      6'd63,
      6'd63
  };

  // LEADING ONE
  logic [          EXP_W-1:0] exponent;
  logic [IN_W+FRACTION_W-1:0] padded;
  logic [     FRACTION_W-1:0] mantissa;
  logic [     FRACTION_W-1:0] fraction;

  always_comb begin
    exponent = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (i_value[i]) begin
        exponent = EXP_W'(i);
      end
    end
  end

  // Zero bits below the word give the mantissa of a small value.
  assign padded   = {i_value, FRACTION_W'(0)};
  assign mantissa = padded[int'(exponent)+:FRACTION_W];

  if (FRACTION_W == 6) begin : g_fine
    assign fraction = FRACTION_W'(FRACTION_64[mantissa]);
  end else begin : g_coarse
    assign fraction = FRACTION_W'(FRACTION_16[mantissa]);
  end

  assign o_log = (i_value == '0) ? '0 : {exponent, fraction};

endmodule
