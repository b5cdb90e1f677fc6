// Leading-one logarithm
`include "pvl_defs.vh"

module pvl_stats_log #(
    parameter integer VALUE_W = 24,
    parameter integer LOG_W   = 14,
    parameter integer FLOAT   = 0
) (
    input  wire               clk,
    input  wire [VALUE_W-1:0] s_value,
    output wire [  LOG_W-1:0] m_log
);

  localparam integer POS_W = 6;
  localparam integer MANT_W = 6;
  localparam integer WIDE_W = 64;
  localparam [POS_W-1:0] TOP_BIT = 6'd63;

  function [POS_W-1:0] leading_one;
    input [WIDE_W-1:0] wide_value;
    integer i;
    begin
      leading_one = {POS_W{1'b0}};
      for (i = 0; i < WIDE_W; i = i + 1) begin
        if (wide_value[i]) leading_one = i[POS_W-1:0];
      end
    end
  endfunction

  function [MANT_W-1:0] mantissa_of;
    input [WIDE_W-1:0] wide_value;
    input [POS_W-1:0] one_position;
    // Only the six bits below the leading one are used.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [WIDE_W-1:0] normal;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      normal = wide_value << (TOP_BIT - one_position);
      mantissa_of = normal[WIDE_W-2:WIDE_W-1-MANT_W];
    end
  endfunction

  // round(256 * log2(1 + m / 64))
  function [7:0] log_fraction;
    input [MANT_W-1:0] mantissa;
    begin
      case (mantissa)
        6'd0: log_fraction = 8'd0;
        6'd1: log_fraction = 8'd6;
        6'd2: log_fraction = 8'd11;
        6'd3: log_fraction = 8'd17;
        6'd4: log_fraction = 8'd22;
        6'd5: log_fraction = 8'd28;
        6'd6: log_fraction = 8'd33;
        6'd7: log_fraction = 8'd38;
        6'd8: log_fraction = 8'd44;
        6'd9: log_fraction = 8'd49;
        6'd10: log_fraction = 8'd54;
        6'd11: log_fraction = 8'd59;
        6'd12: log_fraction = 8'd63;
        6'd13: log_fraction = 8'd68;
        6'd14: log_fraction = 8'd73;
        6'd15: log_fraction = 8'd78;
        6'd16: log_fraction = 8'd82;
        6'd17: log_fraction = 8'd87;
        6'd18: log_fraction = 8'd92;
        6'd19: log_fraction = 8'd96;
        6'd20: log_fraction = 8'd100;
        6'd21: log_fraction = 8'd105;
        6'd22: log_fraction = 8'd109;
        6'd23: log_fraction = 8'd113;
        6'd24: log_fraction = 8'd118;
        6'd25: log_fraction = 8'd122;
        6'd26: log_fraction = 8'd126;
        6'd27: log_fraction = 8'd130;
        6'd28: log_fraction = 8'd134;
        6'd29: log_fraction = 8'd138;
        6'd30: log_fraction = 8'd142;
        6'd31: log_fraction = 8'd146;
        6'd32: log_fraction = 8'd150;
        6'd33: log_fraction = 8'd154;
        6'd34: log_fraction = 8'd157;
        6'd35: log_fraction = 8'd161;
        6'd36: log_fraction = 8'd165;
        6'd37: log_fraction = 8'd169;
        6'd38: log_fraction = 8'd172;
        6'd39: log_fraction = 8'd176;
        6'd40: log_fraction = 8'd179;
        6'd41: log_fraction = 8'd183;
        6'd42: log_fraction = 8'd186;
        6'd43: log_fraction = 8'd190;
        6'd44: log_fraction = 8'd193;
        6'd45: log_fraction = 8'd197;
        6'd46: log_fraction = 8'd200;
        6'd47: log_fraction = 8'd203;
        6'd48: log_fraction = 8'd207;
        6'd49: log_fraction = 8'd210;
        6'd50: log_fraction = 8'd213;
        6'd51: log_fraction = 8'd216;
        6'd52: log_fraction = 8'd220;
        6'd53: log_fraction = 8'd223;
        6'd54: log_fraction = 8'd226;
        6'd55: log_fraction = 8'd229;
        6'd56: log_fraction = 8'd232;
        6'd57: log_fraction = 8'd235;
        6'd58: log_fraction = 8'd238;
        6'd59: log_fraction = 8'd241;
        6'd60: log_fraction = 8'd244;
        6'd61: log_fraction = 8'd247;
        6'd62: log_fraction = 8'd250;
        default: log_fraction = 8'd253;
      endcase
    end
  endfunction

  // Normalize, then look up the fraction
  reg [ POS_W-1:0] position_reg;
  reg [MANT_W-1:0] mantissa_reg;

  // A float input already carries its exponent and the bits below the leading one.
  generate
    if (FLOAT != 0) begin : g_float
      // The float leaves the low fraction bits to the table's rounding.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`PVL_SNR_FRAC_W-MANT_W-1:0] fraction_low = s_value[`PVL_SNR_FRAC_W-MANT_W-1:0];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        position_reg <= {1'b0, s_value[`PVL_SNR_EXP]};
        mantissa_reg <= s_value[`PVL_SNR_FRAC_W-1-:MANT_W];
      end
    end else begin : g_integer
      wire [WIDE_W-1:0] value = {{(WIDE_W - VALUE_W) {1'b0}}, s_value};
      wire [ POS_W-1:0] position = leading_one(value);

      always @(posedge clk) begin
        position_reg <= position;
        mantissa_reg <= mantissa_of(value, position);
      end
    end
  endgenerate

  assign m_log = {position_reg, log_fraction(mantissa_reg)};

endmodule
