// Demapper decision error energy
module pvl_demapper_error (
    input  wire        clk,
    input  wire [ 6:0] s_level_re,
    input  wire [ 6:0] s_level_im,
    input  wire [20:0] s_point_scale,
    input  wire [15:0] s_re,
    input  wire [15:0] s_im,
    output wire [37:0] m_energy
);

  localparam LEVEL_W = 7;
  localparam SCALE_W = 21;
  localparam POINT_W = LEVEL_W + SCALE_W;
  localparam ERROR_W = 21;
  localparam MAG_W = 19;
  localparam SPLIT_W = 10;
  localparam SPLIT_HIGH_W = MAG_W - SPLIT_W;
  localparam HH_W = 2 * SPLIT_HIGH_W;
  localparam HL_W = SPLIT_HIGH_W + SPLIT_W;
  localparam LL_W = 2 * SPLIT_W;
  localparam CROSS_LOW_W = 9;
  localparam JOIN_LOW_W = LL_W + 2;
  localparam LOW_OUT_W = 20;
  localparam ENERGY_W = 38;
  localparam HIGH_OUT_W = ENERGY_W - LOW_OUT_W;
  localparam [MAG_W-1:0] MAG_LIMIT = 19'd262144;

  // Scale the decided levels
  // The level and the point scale bound the point to 22 bits, and its four
  // bits below 2^-16 only round.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POINT_W-1:0] point_re_full;
  wire [POINT_W-1:0] point_im_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [15:0] re_d1_reg;
  reg signed [15:0] im_d1_reg;
  reg signed [15:0] re_d2_reg;
  reg signed [15:0] im_d2_reg;

  pvl_mult #(
      .A_W     (LEVEL_W),
      .B_W     (SCALE_W),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .STAGES  (2)
  ) u_point_re (
      .clk    (clk),
      .a      (s_level_re),
      .b      (s_point_scale),
      .product(point_re_full)
  );

  pvl_mult #(
      .A_W     (LEVEL_W),
      .B_W     (SCALE_W),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .STAGES  (2)
  ) u_point_im (
      .clk    (clk),
      .a      (s_level_im),
      .b      (s_point_scale),
      .product(point_im_full)
  );

  always @(posedge clk) begin
    re_d1_reg <= s_re;
    im_d1_reg <= s_im;
    re_d2_reg <= re_d1_reg;
    im_d2_reg <= im_d1_reg;
  end

  // Subtract the rounded point
  // 16x - rnd(P, 4) is formed as 16x + (~P >>> 4) + !P[3], which needs one
  // adder and keeps the chain at the error width.
  wire signed [ERROR_W-1:0] point_re_inverse = ~point_re_full[ERROR_W+3:4];
  wire signed [ERROR_W-1:0] point_im_inverse = ~point_im_full[ERROR_W+3:4];
  wire signed [ERROR_W-1:0] error_re_full;
  wire signed [ERROR_W-1:0] error_im_full;
  reg signed  [ERROR_W-1:0] error_re_reg;
  reg signed  [ERROR_W-1:0] error_im_reg;

  assign error_re_full = $signed(
      {re_d2_reg[15], re_d2_reg, 4'd0}
  ) + point_re_inverse + $signed(
      {{(ERROR_W - 1) {1'b0}}, !point_re_full[3]}
  );
  assign error_im_full = $signed(
      {im_d2_reg[15], im_d2_reg, 4'd0}
  ) + point_im_inverse + $signed(
      {{(ERROR_W - 1) {1'b0}}, !point_im_full[3]}
  );

  always @(posedge clk) begin
    error_re_reg <= error_re_full;
    error_im_reg <= error_im_full;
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

  // Square both parts from split magnitudes
  // Each magnitude is split at bit 10, so that every product and every
  // sum of the four stages below stays within 22 bits.
  wire [SPLIT_HIGH_W-1:0] high_re = mag_re_reg[MAG_W-1:SPLIT_W];
  wire [SPLIT_HIGH_W-1:0] high_im = mag_im_reg[MAG_W-1:SPLIT_W];
  wire [     SPLIT_W-1:0] low_re = mag_re_reg[SPLIT_W-1:0];
  wire [     SPLIT_W-1:0] low_im = mag_im_reg[SPLIT_W-1:0];
  reg  [        HH_W-1:0] high_high_re_reg;
  reg  [        HH_W-1:0] high_high_im_reg;
  reg  [        HL_W-1:0] high_low_re_reg;
  reg  [        HL_W-1:0] high_low_im_reg;
  reg  [        LL_W-1:0] low_low_re_reg;
  reg  [        LL_W-1:0] low_low_im_reg;

  always @(posedge clk) begin
    high_high_re_reg <= high_re * high_re;
    high_high_im_reg <= high_im * high_im;
    high_low_re_reg  <= high_re * low_re;
    high_low_im_reg  <= high_im * low_im;
    low_low_re_reg   <= low_re * low_re;
    low_low_im_reg   <= low_im * low_im;
  end

  // Add the parts of both axes
  reg [HH_W:0] high_high_reg;
  reg [HL_W:0] high_low_reg;
  reg [LL_W:0] low_low_reg;

  always @(posedge clk) begin
    high_high_reg <= {1'b0, high_high_re_reg} + {1'b0, high_high_im_reg};
    high_low_reg  <= {1'b0, high_low_re_reg} + {1'b0, high_low_im_reg};
    low_low_reg   <= {1'b0, low_low_re_reg} + {1'b0, low_low_im_reg};
  end

  // Join the bits below 2^20
  // The cross term counts twice, so it enters one place up at bit 11.
  wire [JOIN_LOW_W-1:0] low_join = {1'b0, low_low_reg} + {
    {(JOIN_LOW_W - 2 * SPLIT_W) {1'b0}}, high_low_reg[CROSS_LOW_W-1:0], {(SPLIT_W + 1) {1'b0}}
  };
  reg [LOW_OUT_W-1:0] low_out_reg;
  reg [1:0] low_carry_reg;
  reg [HH_W:0] high_high_d_reg;
  reg [HL_W-CROSS_LOW_W:0] cross_high_reg;

  always @(posedge clk) begin
    low_out_reg     <= low_join[LOW_OUT_W-1:0];
    low_carry_reg   <= low_join[LOW_OUT_W+:2];
    high_high_d_reg <= high_high_reg;
    cross_high_reg  <= high_low_reg[HL_W:CROSS_LOW_W];
  end

  // Join the bits from 2^20 up
  // The energy is at most 2^37, so the top sum needs no saturation.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIGH_OUT_W:0] high_join = {{(HIGH_OUT_W - HH_W) {1'b0}}, high_high_d_reg} + {
    {(HIGH_OUT_W - HL_W + CROSS_LOW_W) {1'b0}}, cross_high_reg
  } + {{(HIGH_OUT_W - 1) {1'b0}}, low_carry_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ENERGY_W-1:0] energy_reg;

  always @(posedge clk) begin
    energy_reg <= {high_join[HIGH_OUT_W-1:0], low_out_reg};
  end

  assign m_energy = energy_reg;

endmodule
