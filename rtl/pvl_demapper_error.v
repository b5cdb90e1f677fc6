// Demapper decision error energy
module pvl_demapper_error (
    input  wire        clk,
    input  wire [ 6:0] s_level_re,
    input  wire [ 6:0] s_level_im,
    input  wire [16:0] s_point_scale,
    input  wire [15:0] s_re,
    input  wire [15:0] s_im,
    output wire [15:0] m_energy
);

  localparam POINT_W = 21;
  localparam ERROR_W = 21;
  localparam MAG_W = 15;
  localparam SQUARE_W = 2 * MAG_W;
  localparam LOW_W = 12;
  localparam HIGH_W = SQUARE_W - LOW_W + 1;
  localparam [MAG_W-1:0] MAG_LIMIT = 15'd16384;

  // Scale the decided levels
  // Form the products at the point width, so the last sum is a 21-bit chain.
  // The level and the point scale bound the product to 18 bits.
  wire signed [  POINT_W-1:0] point_re_full;
  wire signed [  POINT_W-1:0] point_im_full;
  reg signed  [  POINT_W-1:0] point_re_reg;
  reg signed  [  POINT_W-1:0] point_im_reg;
  reg signed  [  POINT_W-1:0] point_re_hold_reg;
  reg signed  [  POINT_W-1:0] point_im_hold_reg;
  reg signed  [         15:0] re_d1_reg;
  reg signed  [         15:0] im_d1_reg;
  reg signed  [         15:0] re_d2_reg;
  reg signed  [         15:0] im_d2_reg;

  assign point_re_full = $signed(s_level_re) * $signed({1'b0, s_point_scale});
  assign point_im_full = $signed(s_level_im) * $signed({1'b0, s_point_scale});

  always @(posedge clk) begin
    point_re_reg      <= point_re_full;
    point_im_reg      <= point_im_full;
    point_re_hold_reg <= point_re_reg;
    point_im_hold_reg <= point_im_reg;
    re_d1_reg         <= s_re;
    im_d1_reg         <= s_im;
    re_d2_reg         <= re_d1_reg;
    im_d2_reg         <= im_d1_reg;
  end

  // Subtract the rounded point
  wire signed [POINT_W-1:0] error_re_full;
  wire signed [POINT_W-1:0] error_im_full;
  reg signed  [ERROR_W-1:0] error_re_reg;
  reg signed  [ERROR_W-1:0] error_im_reg;

  // x - rnd(p, 4) is formed as (16x - p + 7) >>> 4 to need one adder.
  assign error_re_full = ($signed(
      {{(POINT_W - 20) {re_d2_reg[15]}}, re_d2_reg, 4'd0}
  ) - point_re_hold_reg + 21'sd7) >>> 4;
  assign error_im_full = ($signed(
      {{(POINT_W - 20) {im_d2_reg[15]}}, im_d2_reg, 4'd0}
  ) - point_im_hold_reg + 21'sd7) >>> 4;

  always @(posedge clk) begin
    error_re_reg <= error_re_full[ERROR_W-1:0];
    error_im_reg <= error_im_full[ERROR_W-1:0];
  end

  // Take the clamped magnitude
  wire [ERROR_W-1:0] abs_re;
  wire [ERROR_W-1:0] abs_im;
  reg  [  MAG_W-1:0] mag_re_reg;
  reg  [  MAG_W-1:0] mag_im_reg;

  assign abs_re = error_re_reg[ERROR_W-1] ? -error_re_reg : error_re_reg;
  assign abs_im = error_im_reg[ERROR_W-1] ? -error_im_reg : error_im_reg;

  always @(posedge clk) begin
    mag_re_reg <= (abs_re > {{(ERROR_W - MAG_W) {1'b0}}, MAG_LIMIT}) ? MAG_LIMIT : abs_re[MAG_W-1:0];
    mag_im_reg <= (abs_im > {{(ERROR_W - MAG_W) {1'b0}}, MAG_LIMIT}) ? MAG_LIMIT : abs_im[MAG_W-1:0];
  end

  // Square both parts
  wire [SQUARE_W-1:0] square_re;
  wire [SQUARE_W-1:0] square_im;

  pvl_mult #(
      .A_W   (MAG_W),
      .B_W   (MAG_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_square_re (
      .clk    (clk),
      .a      (mag_re_reg),
      .b      (mag_re_reg),
      .product(square_re)
  );

  pvl_mult #(
      .A_W   (MAG_W),
      .B_W   (MAG_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_square_im (
      .clk    (clk),
      .a      (mag_im_reg),
      .b      (mag_im_reg),
      .product(square_im)
  );

  // Add the low halves
  wire [           LOW_W:0] low_sum;
  reg                       carry_reg;
  reg  [SQUARE_W-LOW_W-1:0] high_re_reg;
  reg  [SQUARE_W-LOW_W-1:0] high_im_reg;

  assign low_sum = {1'b0, square_re[LOW_W-1:0]} + {1'b0, square_im[LOW_W-1:0]};

  always @(posedge clk) begin
    carry_reg   <= low_sum[LOW_W];
    high_re_reg <= square_re[SQUARE_W-1:LOW_W];
    high_im_reg <= square_im[SQUARE_W-1:LOW_W];
  end

  // Add the high halves and saturate
  wire [HIGH_W-1:0] high_sum;
  reg  [      15:0] energy_reg;

  assign high_sum = {1'b0, high_re_reg} + {1'b0, high_im_reg} + {{(HIGH_W - 1) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    energy_reg <= (high_sum > {{(HIGH_W - 16) {1'b0}}, 16'hFFFF}) ? 16'hFFFF : high_sum[15:0];
  end

  assign m_energy = energy_reg;

endmodule
