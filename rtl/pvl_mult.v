// Pipelined multiplier
//
// The wider operand is split into an unsigned low part and a signed high
// part, and both partial products are registered in the first stage. The
// second stage adds them. The low part is made wide enough that this sum
// is at most SUM_LIMIT bits long; a two-stage instance whose operands are
// too wide for that fails to elaborate and needs STAGES = 3, where the sum
// is split into two registered halves that carry between the second and
// third stage.
module pvl_mult #(
    parameter A_W = 16,
    parameter B_W = 16,
    parameter SIGNED = 1,
    parameter STAGES = 2
) (
    input  wire               clk,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire [A_W+B_W-1:0] product
);

  localparam SUM_LIMIT = 24;
  localparam PRODUCT_W = A_W + B_W;
  // The operand that stays whole (X) and the one that is split (Y)
  localparam X_W = (B_W >= A_W) ? A_W : B_W;
  localparam Y_W = (B_W >= A_W) ? B_W : A_W;
  localparam HALF_W = Y_W / 2;
  localparam NARROW_LOW_W = PRODUCT_W - SUM_LIMIT;
  localparam LOW_W = (STAGES == 2 && NARROW_LOW_W > HALF_W) ? NARROW_LOW_W : HALF_W;
  localparam HIGH_W = Y_W - LOW_W;
  localparam LOW_PART_W = X_W + LOW_W + 2;
  localparam HIGH_PART_W = X_W + HIGH_W + 2;
  localparam SUM_W = PRODUCT_W - LOW_W;
  localparam SPLIT_W = SUM_W / 2;
  localparam UPPER_W = SUM_W - SPLIT_W;

  wire        [       X_W-1:0] x;
  wire        [       Y_W-1:0] y;
  wire signed [         X_W:0] x_wide;
  wire signed [       LOW_W:0] y_low;
  wire signed [      HIGH_W:0] y_high;
  wire        [     SUM_W-1:0] high_operand;
  wire        [     SUM_W-1:0] low_operand;

  // The parts carry guard bits that the modular sum drops.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [LOW_PART_W-1:0] low_shifted;
  reg signed  [LOW_PART_W-1:0] low_part_reg;
  reg signed  [HIGH_PART_W-1:0] high_part_reg;
  // verilator lint_on UNUSEDSIGNAL

  generate
    if (B_W >= A_W) begin : g_split_b
      assign x = a;
      assign y = b;
    end else begin : g_split_a
      assign x = b;
      assign y = a;
    end
    if (HIGH_W < 1 || (STAGES == 2 && SUM_W > SUM_LIMIT)) begin : g_too_wide
      // Elaboration stops here: this module does not exist.
      pvl_mult_sum_over_limit_needs_three_stages u_check ();
    end
  endgenerate

  // Split y into an unsigned low part and a signed high part
  assign x_wide = (SIGNED != 0) ? {x[X_W-1], x} : {1'b0, x};
  assign y_low  = {1'b0, y[LOW_W-1:0]};
  assign y_high = (SIGNED != 0) ? {y[Y_W-1], y[Y_W-1:LOW_W]} : {1'b0, y[Y_W-1:LOW_W]};

  // Form the partial products
  always @(posedge clk) begin
    low_part_reg  <= x_wide * y_low;
    high_part_reg <= x_wide * y_high;
  end

  // Align the two parts; the sum is taken modulo 2^SUM_W, which holds the product
  assign low_shifted  = low_part_reg >>> LOW_W;
  assign high_operand = high_part_reg[SUM_W-1:0];
  assign low_operand  = low_shifted[SUM_W-1:0];

  generate
    if (STAGES == 2) begin : g_two

      reg [PRODUCT_W-1:0] product_reg;

      // Add the parts
      always @(posedge clk) begin
        product_reg <= {high_operand + low_operand, low_part_reg[LOW_W-1:0]};
      end

      assign product = product_reg;

    end else begin : g_three

      reg [SPLIT_W:0] lower_sum_reg;
      reg [UPPER_W-1:0] high_upper_reg;
      reg [UPPER_W-1:0] low_upper_reg;
      reg [LOW_W-1:0] bottom_reg;
      reg [PRODUCT_W-1:0] product_reg;
      wire [UPPER_W-1:0] upper_sum;

      // Add the lower halves and keep the carry
      always @(posedge clk) begin
        lower_sum_reg  <= {1'b0, high_operand[SPLIT_W-1:0]} + {1'b0, low_operand[SPLIT_W-1:0]};
        high_upper_reg <= high_operand[SUM_W-1:SPLIT_W];
        low_upper_reg  <= low_operand[SUM_W-1:SPLIT_W];
        bottom_reg     <= low_part_reg[LOW_W-1:0];
      end

      // Add the upper halves with the carry
      assign upper_sum = high_upper_reg + low_upper_reg + {{(UPPER_W - 1) {1'b0}}, lower_sum_reg[SPLIT_W]};

      always @(posedge clk) begin
        product_reg <= {upper_sum, lower_sum_reg[SPLIT_W-1:0], bottom_reg};
      end

      assign product = product_reg;

    end
  endgenerate

endmodule
