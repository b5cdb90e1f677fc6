// Demapper LLR scaling lane
module pvl_demapper_lane (
    input  wire        clk,
    input  wire [15:0] s_weight,
    input  wire [ 4:0] s_shift,
    input  wire [21:0] s_distance,
    output wire [ 7:0] m_llr
);

  localparam PART_W = 27;
  localparam SPLIT = 11;
  localparam LOW_SUM_W = 13;
  localparam HIGH_W = PART_W - LOW_SUM_W;
  localparam PRODUCT_W = 38;
  localparam SHIFTED_W = PRODUCT_W - 7;
  localparam CLAMP_W = 9;
  localparam signed [7:0] LLR_MAX = 8'sd127;
  localparam signed [7:0] LLR_MIN = -8'sd127;

  // Form the two partial products
  // The product is one bit wider than its range.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  PART_W:0] high_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [PART_W-1:0] high_reg;
  reg         [PART_W-1:0] low_reg;
  reg         [       4:0] shift_d1_reg;

  assign high_full = $signed({1'b0, s_weight}) * $signed(s_distance[21:SPLIT]);

  always @(posedge clk) begin
    high_reg     <= high_full[PART_W-1:0];
    low_reg      <= s_weight * s_distance[SPLIT-1:0];
    shift_d1_reg <= s_shift;
  end

  // Add the low half
  wire [  LOW_SUM_W:0] low_sum;
  reg  [LOW_SUM_W-1:0] low_sum_reg;
  reg                  carry_reg;
  reg  [   HIGH_W-1:0] high_top_reg;
  reg  [          2:0] low_top_reg;
  reg  [    SPLIT-1:0] low_bits_reg;
  reg  [          4:0] shift_d2_reg;

  assign low_sum = {1'b0, high_reg[LOW_SUM_W-1:0]} + {1'b0, low_reg[SPLIT+LOW_SUM_W-1:SPLIT]};

  always @(posedge clk) begin
    low_sum_reg  <= low_sum[LOW_SUM_W-1:0];
    carry_reg    <= low_sum[LOW_SUM_W];
    high_top_reg <= high_reg[PART_W-1:LOW_SUM_W];
    low_top_reg  <= low_reg[PART_W-1:SPLIT+LOW_SUM_W];
    low_bits_reg <= low_reg[SPLIT-1:0];
    shift_d2_reg <= shift_d1_reg;
  end

  // Add the high half
  wire [   HIGH_W-1:0] high_sum;
  // The low bits are below the smallest shift.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [PRODUCT_W-1:0] product_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [          4:0] shift_d3_reg;

  assign high_sum = high_top_reg + {{(HIGH_W - 3) {1'b0}}, low_top_reg} + {{(HIGH_W - 1) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    product_reg  <= {high_sum, low_sum_reg, low_bits_reg};
    shift_d3_reg <= shift_d2_reg;
  end

  // Shift by whole bytes
  wire signed [SHIFTED_W-1:0] product_scaled;
  reg signed  [SHIFTED_W-1:0] coarse_reg;
  reg         [          2:0] fine_shift_reg;

  assign product_scaled = $signed(product_reg[PRODUCT_W-1:7]);

  always @(posedge clk) begin
    coarse_reg     <= product_scaled >>> {shift_d3_reg[4:3], 3'b000};
    fine_shift_reg <= shift_d3_reg[2:0];
  end

  // Shift by bits and clamp
  wire signed [SHIFTED_W-1:0] fine;
  wire                        in_range;
  reg signed  [  CLAMP_W-1:0] clamped_reg;

  assign fine = coarse_reg >>> fine_shift_reg;
  assign in_range = (fine[SHIFTED_W-1:CLAMP_W-1] == {(SHIFTED_W - CLAMP_W + 1) {1'b0}})
                  || (fine[SHIFTED_W-1:CLAMP_W-1] == {(SHIFTED_W - CLAMP_W + 1) {1'b1}});

  always @(posedge clk) begin
    if (in_range) begin
      clamped_reg <= fine[CLAMP_W-1:0];
    end else if (fine[SHIFTED_W-1]) begin
      clamped_reg <= {1'b1, {(CLAMP_W - 1) {1'b0}}};
    end else begin
      clamped_reg <= {1'b0, {(CLAMP_W - 1) {1'b1}}};
    end
  end

  // Round half up and saturate
  // Bit 0 is the half that the rounding drops.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  CLAMP_W:0] rounded_twice;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [CLAMP_W-1:0] rounded;
  reg signed  [        7:0] llr_reg;

  assign rounded_twice = {clamped_reg[CLAMP_W-1], clamped_reg} + 10'sd1;
  assign rounded       = rounded_twice[CLAMP_W:1];

  always @(posedge clk) begin
    if (rounded > $signed({{(CLAMP_W - 8) {1'b0}}, LLR_MAX})) begin
      llr_reg <= LLR_MAX;
    end else if (rounded < $signed({{(CLAMP_W - 8) {1'b1}}, LLR_MIN})) begin
      llr_reg <= LLR_MIN;
    end else begin
      llr_reg <= rounded[7:0];
    end
  end

  assign m_llr = llr_reg;

endmodule
