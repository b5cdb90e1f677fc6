// Pipelined multiplier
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

  localparam PRODUCT_W = A_W + B_W;
  localparam LOW_W = B_W / 2;
  localparam HIGH_W = B_W - LOW_W;
  localparam LOW_PART_W = A_W + LOW_W + 2;
  localparam HIGH_PART_W = A_W + HIGH_W + 2;
  localparam SUM_W = PRODUCT_W - LOW_W;
  localparam SPLIT_W = SUM_W / 2;
  localparam UPPER_W = SUM_W - SPLIT_W;

  wire signed [         A_W:0] a_wide;
  wire signed [       LOW_W:0] b_low;
  wire signed [      HIGH_W:0] b_high;
  wire        [     SUM_W-1:0] high_operand;
  wire        [     SUM_W-1:0] low_operand;

  // The parts carry two guard bits that the modular sum drops.
  // verilator lint_off UNUSEDSIGNAL
  reg signed  [LOW_PART_W-1:0] low_part_reg;
  reg signed  [HIGH_PART_W-1:0] high_part_reg;
  // verilator lint_on UNUSEDSIGNAL

  // Split b into an unsigned low part and a signed high part
  assign a_wide = (SIGNED != 0) ? {a[A_W-1], a} : {1'b0, a};
  assign b_low  = {1'b0, b[LOW_W-1:0]};
  assign b_high = (SIGNED != 0) ? {b[B_W-1], b[B_W-1:LOW_W]} : {1'b0, b[B_W-1:LOW_W]};

  // Form the partial products
  always @(posedge clk) begin
    low_part_reg  <= a_wide * b_low;
    high_part_reg <= a_wide * b_high;
  end

  // Align the two parts; the sum is taken modulo 2^SUM_W, which holds the product
  assign high_operand = high_part_reg[SUM_W-1:0];
  assign low_operand  = {{(HIGH_W - 2) {low_part_reg[LOW_PART_W-1]}}, low_part_reg[LOW_PART_W-1:LOW_W]};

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
