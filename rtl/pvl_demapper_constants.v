// Demapper constellation constants
module pvl_demapper_constants (
    input  wire        clk,
    input  wire [ 3:0] bits,
    output wire [15:0] scale,
    output wire [15:0] scale_copy,
    output wire [ 3:0] fraction,
    output wire [ 5:0] exponent,
    output wire [15:0] mantissa,
    output wire [20:0] point_scale
);

  // Look up the constants of the bit count
  reg [15:0] const_scale_next;
  reg [ 3:0] const_fraction_next;
  reg [ 5:0] const_exponent_next;
  reg [15:0] const_mantissa_next;
  reg [20:0] const_point_next;

  always @(*) begin
    case (bits)
      4'd1: begin
        const_scale_next = 16'd32768;
        const_fraction_next = 4'd12;
        const_exponent_next = 6'd27;
        const_mantissa_next = 16'd32768;
        const_point_next = 21'd1048576;
      end
      4'd2: begin
        const_scale_next = 16'd23170;
        const_fraction_next = 4'd11;
        const_exponent_next = 6'd27;
        const_mantissa_next = 16'd32768;
        const_point_next = 21'd741455;
      end
      4'd3: begin
        const_scale_next = 16'd20066;
        const_fraction_next = 4'd10;
        const_exponent_next = 6'd28;
        const_mantissa_next = 16'd43691;
        const_point_next = 21'd428079;
      end
      4'd4: begin
        const_scale_next = 16'd25905;
        const_fraction_next = 4'd10;
        const_exponent_next = 6'd29;
        const_mantissa_next = 16'd52429;
        const_point_next = 21'd331589;
      end
      4'd5: begin
        const_scale_next = 16'd20886;
        const_fraction_next = 4'd9;
        const_exponent_next = 6'd29;
        const_mantissa_next = 16'd40330;
        const_point_next = 21'd205643;
      end
      4'd6: begin
        const_scale_next = 16'd26545;
        const_fraction_next = 4'd9;
        const_exponent_next = 6'd30;
        const_mantissa_next = 16'd49932;
        const_point_next = 21'd161799;
      end
      4'd7: begin
        const_scale_next = 16'd21085;
        const_fraction_next = 4'd8;
        const_exponent_next = 6'd30;
        const_mantissa_next = 16'd39569;
        const_point_next = 21'd101847;
      end
      4'd8: begin
        const_scale_next = 16'd26703;
        const_fraction_next = 4'd8;
        const_exponent_next = 6'd31;
        const_mantissa_next = 16'd49345;
        const_point_next = 21'd80422;
      end
      4'd9: begin
        const_scale_next = 16'd21135;
        const_fraction_next = 4'd7;
        const_exponent_next = 6'd31;
        const_mantissa_next = 16'd39383;
        const_point_next = 21'd50804;
      end
      4'd10: begin
        const_scale_next = 16'd26742;
        const_fraction_next = 4'd7;
        const_exponent_next = 6'd32;
        const_mantissa_next = 16'd49200;
        const_point_next = 21'd40152;
      end
      default: begin
        const_scale_next = 16'd0;
        const_fraction_next = 4'd7;
        const_exponent_next = 6'd32;
        const_mantissa_next = 16'd0;
        const_point_next = 21'd0;
      end
    endcase
  end


  // Register the constants
  reg [15:0] scale_reg;
  reg [15:0] scale_copy_reg;
  reg [ 3:0] fraction_reg;
  reg [ 5:0] exponent_reg;
  reg [15:0] mantissa_reg;
  reg [20:0] point_reg;

  // Give each axis multiplier its own scale
  // The attribute keeps synthesis from joining the copies, or the bits that
  // the table makes equal, again.
  (* keep *)
  always @(posedge clk) begin
    scale_reg      <= const_scale_next;
    scale_copy_reg <= const_scale_next;
  end

  always @(posedge clk) begin
    fraction_reg <= const_fraction_next;
    exponent_reg <= const_exponent_next;
    mantissa_reg <= const_mantissa_next;
    point_reg    <= const_point_next;
  end

  assign scale       = scale_reg;
  assign scale_copy  = scale_copy_reg;
  assign fraction    = fraction_reg;
  assign exponent    = exponent_reg;
  assign mantissa    = mantissa_reg;
  assign point_scale = point_reg;

endmodule
