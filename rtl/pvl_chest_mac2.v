// Two-product multiply-add
module pvl_chest_mac2 #(
    parameter A_W = 16,
    parameter B_W = 16,
    parameter SUBTRACT = 0,
    parameter SHIFT = 14,
    parameter OUT_W = 16,
    parameter UNSIGNED_OUT = 0,
    parameter MULT_STAGES = 2
) (
    input  wire                    clk,
    input  wire signed [  A_W-1:0] a,
    input  wire signed [  B_W-1:0] b,
    input  wire signed [  A_W-1:0] c,
    input  wire signed [  B_W-1:0] d,
    output reg         [OUT_W-1:0] result
);

  localparam PRODUCT_W = A_W + B_W;
  localparam LOW_W = (SHIFT > PRODUCT_W / 2) ? SHIFT : PRODUCT_W / 2;
  localparam HIGH_W = PRODUCT_W + 1 - LOW_W;
  localparam FULL_W = PRODUCT_W + 1;
  localparam SHIFTED_W = FULL_W - SHIFT;
  localparam [63:0] ROUND = (SHIFT > 0) ? (64'd1 << (SHIFT - 1)) : 64'd0;
  localparam [OUT_W-1:0] MAX_SIGNED = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam [OUT_W-1:0] MIN_SIGNED = {1'b1, {(OUT_W - 1) {1'b0}}};

  wire signed [PRODUCT_W-1:0] product_ab;
  wire signed [PRODUCT_W-1:0] product_cd;
  reg signed  [    LOW_W+2:0] low_reg;
  reg signed  [   HIGH_W-1:0] high_reg;

  wire signed [    LOW_W+2:0] low_ab;
  wire signed [    LOW_W+2:0] low_cd;
  wire signed [   HIGH_W-1:0] high_ab;
  wire signed [   HIGH_W-1:0] high_cd;
  wire signed [   HIGH_W-1:0] high_sum;
  // The bits below SHIFT only carry the rounding into the result.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [   FULL_W-1:0] full_sum;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [SHIFTED_W-1:0] shifted;
  wire        [  SHIFTED_W:0] extended;
  wire                        fits_signed;
  wire                        negative;
  wire                        above_unsigned;

  // Form the products
  pvl_mult #(
      .A_W   (A_W),
      .B_W   (B_W),
      .SIGNED(1),
      .STAGES(MULT_STAGES)
  ) u_product_ab (
      .clk    (clk),
      .a      (a),
      .b      (b),
      .product(product_ab)
  );

  pvl_mult #(
      .A_W   (A_W),
      .B_W   (B_W),
      .SIGNED(1),
      .STAGES(MULT_STAGES)
  ) u_product_cd (
      .clk    (clk),
      .a      (c),
      .b      (d),
      .product(product_cd)
  );

  // Add the low and high halves apart
  assign low_ab  = {3'b000, product_ab[LOW_W-1:0]};
  assign low_cd  = {3'b000, product_cd[LOW_W-1:0]};
  assign high_ab = {product_ab[PRODUCT_W-1], product_ab[PRODUCT_W-1:LOW_W]};
  assign high_cd = {product_cd[PRODUCT_W-1], product_cd[PRODUCT_W-1:LOW_W]};

  always @(posedge clk) begin
    if (SUBTRACT != 0) begin
      low_reg  <= low_ab - low_cd + $signed({3'b000, ROUND[LOW_W-1:0]});
      high_reg <= high_ab - high_cd;
    end else begin
      low_reg  <= low_ab + low_cd + $signed({3'b000, ROUND[LOW_W-1:0]});
      high_reg <= high_ab + high_cd;
    end
  end

  // Join the halves, shift and saturate
  assign high_sum       = high_reg + {{(HIGH_W - 3) {low_reg[LOW_W+2]}}, low_reg[LOW_W+2:LOW_W]};
  assign full_sum       = {high_sum, low_reg[LOW_W-1:0]};
  assign shifted        = full_sum[FULL_W-1:SHIFT];

  // Test the range by the bits above the result, to avoid wide compares
  assign extended       = {shifted[SHIFTED_W-1], shifted};
  assign fits_signed    = (&extended[SHIFTED_W:OUT_W-1]) || !(|extended[SHIFTED_W:OUT_W-1]);
  assign negative       = extended[SHIFTED_W];
  assign above_unsigned = |extended[SHIFTED_W:OUT_W];

  always @(posedge clk) begin
    if (UNSIGNED_OUT != 0) begin
      if (negative) result <= {OUT_W{1'b0}};
      else if (above_unsigned) result <= {OUT_W{1'b1}};
      else result <= shifted[OUT_W-1:0];
    end else begin
      if (fits_signed) result <= shifted[OUT_W-1:0];
      else if (negative) result <= MIN_SIGNED;
      else result <= MAX_SIGNED;
    end
  end

endmodule
