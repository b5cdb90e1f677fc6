// Demapper LLR scaling lane
module pvl_demapper_lane (
    input  wire        clk,
    input  wire [15:0] s_weight,
    input  wire [ 4:0] s_shift,
    input  wire [21:0] s_distance,
    output wire [ 7:0] m_llr
);

  localparam PRODUCT_W = 38;
  localparam SHIFTED_W = PRODUCT_W - 7;
  localparam CLAMP_W = 9;
  localparam signed [7:0] LLR_MAX = 8'sd127;
  localparam signed [7:0] LLR_MIN = -8'sd127;

  // Multiply the distance by the weight
  // The low bits are below the smallest shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [          4:0] shift_d1_reg;
  reg  [          4:0] shift_d2_reg;
  reg  [          4:0] shift_d3_reg;

  pvl_mult #(
      .A_W       (16),
      .B_W       (22),
      .A_SIGNED  (0),
      .B_SIGNED  (1),
      .STAGES    (3),
      .SPLIT_BOTH(1),
      .A_LOW_W   (8)
  ) u_product (
      .clk    (clk),
      .a      (s_weight),
      .b      (s_distance),
      .product(product)
  );

  always @(posedge clk) begin
    shift_d1_reg <= s_shift;
    shift_d2_reg <= shift_d1_reg;
    shift_d3_reg <= shift_d2_reg;
  end

  // Shift by whole bytes
  wire signed [SHIFTED_W-1:0] product_scaled;
  reg signed  [SHIFTED_W-1:0] coarse_reg;
  reg         [          2:0] fine_shift_reg;

  assign product_scaled = $signed(product[PRODUCT_W-1:7]);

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
