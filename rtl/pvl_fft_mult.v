// FFT twiddle multiplier
module pvl_fft_mult #(
    parameter A_W = 19,
    parameter B_W = 16
) (
    input  wire               clk,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire [A_W+B_W-1:0] product
);

  localparam PRODUCT_W = A_W + B_W;
  localparam A_LOW_W = 10;
  localparam A_HIGH_W = A_W - A_LOW_W;
  localparam B_LOW_W = B_W / 2;
  localparam B_HIGH_W = B_W - B_LOW_W;
  localparam LOW_W = A_LOW_W + B_LOW_W;
  localparam HIGH_W = PRODUCT_W - LOW_W;
  localparam LL_W = A_LOW_W + B_LOW_W;
  localparam LH_W = A_LOW_W + 1 + B_HIGH_W;
  localparam HL_W = A_HIGH_W + B_LOW_W + 1;
  localparam LH_TOP_W = LH_W - A_LOW_W;
  localparam HL_TOP_W = HL_W - B_LOW_W;

  // Split both operands into an unsigned low and a signed high part
  wire signed [A_LOW_W:0] a_low;
  wire signed [A_HIGH_W-1:0] a_high;
  wire signed [B_LOW_W:0] b_low;
  wire signed [B_HIGH_W-1:0] b_high;

  assign a_low  = {1'b0, a[A_LOW_W-1:0]};
  assign a_high = a[A_W-1:A_LOW_W];
  assign b_low  = {1'b0, b[B_LOW_W-1:0]};
  assign b_high = b[B_W-1:B_LOW_W];

  // Form the four partial products
  reg        [  LL_W-1:0] low_low_reg;
  reg signed [  LH_W-1:0] low_high_reg;
  reg signed [  HL_W-1:0] high_low_reg;
  reg signed [HIGH_W-1:0] high_high_reg;

  always @(posedge clk) begin
    low_low_reg   <= a_low * b_low;
    low_high_reg  <= a_low * b_high;
    high_low_reg  <= a_high * b_low;
    high_high_reg <= a_high * b_high;
  end

  // Add the parts below bit LOW_W and keep the carry
  wire       [   LOW_W+1:0] low_sum;
  reg        [   LOW_W-1:0] low_sum_reg;
  reg        [         1:0] carry_reg;
  reg signed [LH_TOP_W-1:0] low_high_top_reg;
  reg signed [HL_TOP_W-1:0] high_low_top_reg;
  reg signed [  HIGH_W-1:0] high_high_d2_reg;

  assign low_sum = {2'b00, low_low_reg}
                 + {2'b00, low_high_reg[A_LOW_W-1:0], {B_LOW_W{1'b0}}}
                 + {2'b00, high_low_reg[B_LOW_W-1:0], {A_LOW_W{1'b0}}};

  always @(posedge clk) begin
    low_sum_reg      <= low_sum[LOW_W-1:0];
    carry_reg        <= low_sum[LOW_W+1:LOW_W];
    low_high_top_reg <= low_high_reg[LH_W-1:A_LOW_W];
    high_low_top_reg <= high_low_reg[HL_W-1:B_LOW_W];
    high_high_d2_reg <= high_high_reg;
  end

  // Add the parts above it with the carry
  // The sum is taken modulo 2^HIGH_W, which holds the product.
  wire [HIGH_W-1:0] high_sum;
  reg [PRODUCT_W-1:0] product_reg;

  assign high_sum = high_high_d2_reg
                  + {{(HIGH_W - LH_TOP_W) {low_high_top_reg[LH_TOP_W-1]}}, low_high_top_reg}
                  + {{(HIGH_W - HL_TOP_W) {high_low_top_reg[HL_TOP_W-1]}}, high_low_top_reg}
                  + {{(HIGH_W - 2) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    product_reg <= {high_sum, low_sum_reg};
  end

  assign product = product_reg;

endmodule
