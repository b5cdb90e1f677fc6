// Pipelined multiplier
module pvl_mult #(
    parameter A_W = 16,
    parameter B_W = 16,
    parameter SIGNED = 1,
    parameter A_SIGNED = SIGNED,
    parameter B_SIGNED = SIGNED,
    parameter STAGES = 2,
    // Split both operands where the sums allow it, or with 0 only the wider
    parameter SPLIT_BOTH = 1,
    // Low width of a when both are split, or 0 to choose it here
    parameter A_LOW_W = 0,
    // With 0 the last sum is left unregistered, so the product comes a clock
    // earlier and that sum falls in the stage that takes it.
    parameter REGISTER_PRODUCT = 1
) (
    input  wire               clk,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire [A_W+B_W-1:0] product
);

  localparam SUM_LIMIT = 24;
  localparam PRODUCT_W = A_W + B_W;

  // One operand split: the whole operand (X) and the split one (Y)
  localparam X_W = (B_W >= A_W) ? A_W : B_W;
  localparam Y_W = (B_W >= A_W) ? B_W : A_W;
  localparam X_SIGNED = (B_W >= A_W) ? A_SIGNED : B_SIGNED;
  localparam Y_SIGNED = (B_W >= A_W) ? B_SIGNED : A_SIGNED;
  localparam HALF_W = Y_W / 2;
  localparam NARROW_LOW_W = PRODUCT_W - SUM_LIMIT;
  localparam LOW_W = (STAGES == 2 && NARROW_LOW_W > HALF_W) ? NARROW_LOW_W : HALF_W;
  localparam HIGH_W = Y_W - LOW_W;
  localparam LOW_PART_W = X_W + LOW_W + 2;
  localparam HIGH_PART_W = X_W + HIGH_W + 2;
  localparam SUM_W = PRODUCT_W - LOW_W;
  localparam SPLIT_W = SUM_W / 2;
  localparam UPPER_W = SUM_W - SPLIT_W;

  // Both operands split. Two stages add all four parts at once, so both
  // low widths must reach NARROW_LOW_W to keep that sum within the limit.
  // Three stages add the parts below BOTTOM_W first, so the low width of a is
  // cut where that sum and its two carry bits would pass the limit.
  localparam A_HALF_W = A_W / 2;
  localparam B_HALF_W = B_W / 2;
  localparam B_LOW_W = (STAGES == 2 && NARROW_LOW_W > B_HALF_W) ? NARROW_LOW_W : B_HALF_W;
  localparam BOTTOM_FIT_W = SUM_LIMIT - 2 - B_LOW_W;
  localparam A_AUTO_W = (STAGES == 2 && NARROW_LOW_W > A_HALF_W) ? NARROW_LOW_W
      : (STAGES == 3 && A_HALF_W > BOTTOM_FIT_W) ? BOTTOM_FIT_W : A_HALF_W;
  localparam A_SPLIT_W = (A_LOW_W > 0) ? A_LOW_W : A_AUTO_W;
  localparam A_HIGH_W = A_W - A_SPLIT_W;
  localparam B_HIGH_W = B_W - B_LOW_W;
  localparam BOTTOM_W = A_SPLIT_W + B_LOW_W;
  localparam TOP_W = PRODUCT_W - BOTTOM_W;
  localparam LOW_HIGH_W = A_SPLIT_W + B_HIGH_W + 1;
  localparam HIGH_LOW_W = A_HIGH_W + B_LOW_W + 1;
  localparam MIN_LOW_W = (A_SPLIT_W < B_LOW_W) ? A_SPLIT_W : B_LOW_W;
  localparam JOIN_W = PRODUCT_W - MIN_LOW_W;
  localparam PARTS_FIT = (A_SPLIT_W >= 1) && (B_LOW_W >= 1) && (A_HIGH_W >= 2) && (B_HIGH_W >= 2);
  localparam SUMS_FIT = (STAGES == 2) ? (JOIN_W <= SUM_LIMIT)
      : (BOTTOM_W + 2 <= SUM_LIMIT && TOP_W <= SUM_LIMIT);
  localparam FOUR_PARTS = (SPLIT_BOTH != 0) && (STAGES == 2 || STAGES == 3) && PARTS_FIT && SUMS_FIT;

  // The last sum of the chosen form
  wire [PRODUCT_W-1:0] product_next;

  generate
    if (!FOUR_PARTS) begin : g_split_one

      wire        [        X_W-1:0] x;
      wire        [        Y_W-1:0] y;
      wire signed [          X_W:0] x_wide;
      wire signed [        LOW_W:0] y_low;
      wire signed [       HIGH_W:0] y_high;
      wire        [      SUM_W-1:0] high_operand;
      wire        [      SUM_W-1:0] low_operand;

      // The parts carry guard bits that the modular sum drops.
      // verilator lint_off UNUSEDSIGNAL
      wire signed [ LOW_PART_W-1:0] low_shifted;
      reg signed  [ LOW_PART_W-1:0] low_part_reg;
      reg signed  [HIGH_PART_W-1:0] high_part_reg;
      // verilator lint_on UNUSEDSIGNAL

      if (B_W >= A_W) begin : g_split_b
        assign x = a;
        assign y = b;
      end else begin : g_split_a
        assign x = b;
        assign y = a;
      end

      // Elaboration stops at the missing module when the second-stage sum is
      // over the limit, so a wide two-stage instance is caught early.
      if (HIGH_W < 1 || (STAGES == 2 && SUM_W > SUM_LIMIT)) begin : g_too_wide
        pvl_mult_sum_over_limit_needs_three_stages u_check ();
      end
      if ((STAGES != 2 && STAGES != 3) || (STAGES == 3 && UPPER_W > SUM_LIMIT)) begin : g_no_form
        pvl_mult_no_form_for_this_shape u_check ();
      end

      // Split y into an unsigned low part and a high part
      assign x_wide = (X_SIGNED != 0) ? {x[X_W-1], x} : {1'b0, x};
      assign y_low  = {1'b0, y[LOW_W-1:0]};
      assign y_high = (Y_SIGNED != 0) ? {y[Y_W-1], y[Y_W-1:LOW_W]} : {1'b0, y[Y_W-1:LOW_W]};

      // Form the partial products
      always @(posedge clk) begin
        low_part_reg  <= x_wide * y_low;
        high_part_reg <= x_wide * y_high;
      end

      // Align the two parts; the sum is taken modulo 2^SUM_W, which holds the product
      assign low_shifted  = low_part_reg >>> LOW_W;
      assign high_operand = high_part_reg[SUM_W-1:0];
      assign low_operand  = low_shifted[SUM_W-1:0];

      if (STAGES == 2) begin : g_two

        // Add the parts
        assign product_next = {high_operand + low_operand, low_part_reg[LOW_W-1:0]};

      end else begin : g_three

        reg  [  SPLIT_W:0] lower_sum_reg;
        reg  [UPPER_W-1:0] high_upper_reg;
        reg  [UPPER_W-1:0] low_upper_reg;
        reg  [  LOW_W-1:0] bottom_reg;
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

        assign product_next = {upper_sum, lower_sum_reg[SPLIT_W-1:0], bottom_reg};

      end

    end else begin : g_split_both

      wire signed [   A_SPLIT_W:0] a_low;
      wire signed [    A_HIGH_W:0] a_high;
      wire signed [     B_LOW_W:0] b_low;
      wire signed [    B_HIGH_W:0] b_high;

      reg         [  BOTTOM_W-1:0] low_low_reg;
      reg signed  [LOW_HIGH_W-1:0] low_high_reg;
      reg signed  [HIGH_LOW_W-1:0] high_low_reg;
      reg         [     TOP_W-1:0] high_high_reg;

      // Split both operands into an unsigned low and a high part
      assign a_low  = {1'b0, a[A_SPLIT_W-1:0]};
      assign a_high = {(A_SIGNED != 0) && a[A_W-1], a[A_W-1:A_SPLIT_W]};
      assign b_low  = {1'b0, b[B_LOW_W-1:0]};
      assign b_high = {(B_SIGNED != 0) && b[B_W-1], b[B_W-1:B_LOW_W]};

      // Form the four partial products
      always @(posedge clk) begin
        low_low_reg   <= a_low * b_low;
        low_high_reg  <= a_low * b_high;
        high_low_reg  <= a_high * b_low;
        high_high_reg <= a_high * b_high;
      end

      if (STAGES == 2) begin : g_two

        wire [JOIN_W-1:0] low_low_upper;
        wire [JOIN_W-1:0] low_high_wide;
        wire [JOIN_W-1:0] high_low_wide;
        wire [JOIN_W-1:0] high_high_wide;
        wire [JOIN_W-1:0] join_sum;

        // Align the parts above the lower split; the sum is taken modulo 2^JOIN_W
        assign low_low_upper = {{TOP_W{1'b0}}, low_low_reg[BOTTOM_W-1:MIN_LOW_W]};
        assign low_high_wide = {
          {(JOIN_W - LOW_HIGH_W) {low_high_reg[LOW_HIGH_W-1]}}, low_high_reg
        } << (B_LOW_W - MIN_LOW_W);
        assign high_low_wide = {
          {(JOIN_W - HIGH_LOW_W) {high_low_reg[HIGH_LOW_W-1]}}, high_low_reg
        } << (A_SPLIT_W - MIN_LOW_W);
        assign high_high_wide = {high_high_reg, {(BOTTOM_W - MIN_LOW_W) {1'b0}}};

        // Add the four parts in one carry chain
        assign join_sum = low_low_upper + low_high_wide + high_low_wide + high_high_wide;
        assign product_next = {join_sum, low_low_reg[MIN_LOW_W-1:0]};

      end else begin : g_three

        wire [BOTTOM_W+1:0] bottom_sum;
        reg  [BOTTOM_W-1:0] bottom_sum_reg;
        reg  [         1:0] carry_reg;
        reg  [  B_HIGH_W:0] low_high_top_reg;
        reg  [  A_HIGH_W:0] high_low_top_reg;
        reg  [   TOP_W-1:0] high_high_delay_reg;
        wire [   TOP_W-1:0] top_sum;

        // Add the parts below bit BOTTOM_W and keep the carry
        assign bottom_sum = {2'b00, low_low_reg}
                          + {2'b00, low_high_reg[A_SPLIT_W-1:0], {B_LOW_W{1'b0}}}
                          + {2'b00, high_low_reg[B_LOW_W-1:0], {A_SPLIT_W{1'b0}}};

        always @(posedge clk) begin
          bottom_sum_reg      <= bottom_sum[BOTTOM_W-1:0];
          carry_reg           <= bottom_sum[BOTTOM_W+1:BOTTOM_W];
          low_high_top_reg    <= low_high_reg[LOW_HIGH_W-1:A_SPLIT_W];
          high_low_top_reg    <= high_low_reg[HIGH_LOW_W-1:B_LOW_W];
          high_high_delay_reg <= high_high_reg;
        end

        // Add the parts above it with the carry
        // The sum is taken modulo 2^TOP_W, which holds the product.
        assign top_sum = high_high_delay_reg
                       + {{(TOP_W - B_HIGH_W - 1) {low_high_top_reg[B_HIGH_W]}}, low_high_top_reg}
                       + {{(TOP_W - A_HIGH_W - 1) {high_low_top_reg[A_HIGH_W]}}, high_low_top_reg}
                       + {{(TOP_W - 2) {1'b0}}, carry_reg};

        assign product_next = {top_sum, bottom_sum_reg};

      end

    end

    // Register the product, or hand the last sum on unregistered
    if (REGISTER_PRODUCT != 0) begin : g_product_reg
      reg [PRODUCT_W-1:0] product_reg;

      always @(posedge clk) begin
        product_reg <= product_next;
      end

      assign product = product_reg;
    end else begin : g_product_wire
      assign product = product_next;
    end
  endgenerate

endmodule
