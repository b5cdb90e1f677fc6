// Demapper LLR weight
`include "pvl_defs.vh"

module pvl_demapper_weight #(
    parameter COPIES = 10
) (
    input  wire                 clk,
    input  wire [         15:0] s_snr,
    input  wire [         15:0] s_scale,
    input  wire [         15:0] s_mantissa,
    input  wire [          5:0] s_exponent,
    output wire [COPIES*16-1:0] m_weights,
    output wire [          4:0] m_shift
);

  localparam WEIGHT_W = 32;
  localparam SIGNIFICAND_W = `PVL_SNR_FRAC_W + 1;
  localparam EXP_W = 5;
  localparam PRODUCT_W = SIGNIFICAND_W + 16;
  localparam SPLIT = SIGNIFICAND_W / 2;
  localparam PART_W = PRODUCT_W - SPLIT;
  localparam signed [7:0] SHIFT_LIMIT = 8'sd38;
  localparam signed [7:0] SHIFT_FLOOR = 8'sd8;
  localparam signed [7:0] SHIFT_BASE = 8'sd6;
  localparam [4:0] SHIFT_LANE_MAX = 5'd30;
  localparam [15:0] WEIGHT_MAX = 16'hFFFF;

  wire [        EXP_W-1:0] snr_exponent;
  wire [SIGNIFICAND_W-1:0] significand;

  assign snr_exponent = s_snr[`PVL_SNR_EXP];
  assign significand  = (snr_exponent == {EXP_W{1'b0}}) ? {SIGNIFICAND_W{1'b0}} : {1'b1, s_snr[`PVL_SNR_FRAC]};

  // Multiply the significand by the LLR scale
  // The operands are registered first, because the scale comes through the
  // configuration select. The product then takes two stages, and the
  // leading-zero count shares a stage with the shift.
  reg     [SIGNIFICAND_W-1:0] significand_reg;
  reg     [             15:0] scale_reg;
  reg     [       PART_W-1:0] low_part_reg;
  reg     [       PART_W-1:0] high_part_reg;
  reg     [    PRODUCT_W-1:0] product_reg;
  reg     [        EXP_W-1:0] exponent_pipe_reg[1:5];

  integer                     e;
  always @(posedge clk) begin
    significand_reg <= significand;
    scale_reg <= s_scale;
    low_part_reg <= significand_reg[SPLIT-1:0] * scale_reg;
    high_part_reg <= significand_reg[SIGNIFICAND_W-1:SPLIT] * scale_reg;
    product_reg <= {
      high_part_reg + {{SPLIT{1'b0}}, low_part_reg[PART_W-1:SPLIT]}, low_part_reg[SPLIT-1:0]
    };
    exponent_pipe_reg[1] <= snr_exponent;
    for (e = 2; e <= 5; e = e + 1) begin
      exponent_pipe_reg[e] <= exponent_pipe_reg[e-1];
    end
  end

  // Count the leading zeros
  wire [WEIGHT_W-1:0] product_wide;
  reg  [         4:0] zeros_next;

  assign product_wide = {{(WEIGHT_W - PRODUCT_W) {1'b0}}, product_reg};

  integer z;
  always @(*) begin
    zeros_next = 5'd0;
    for (z = 0; z < WEIGHT_W; z = z + 1) begin
      if (product_wide[z]) begin
        zeros_next = 5'd31 - z[4:0];
      end
    end
  end

  // Normalize to a 16-bit mantissa
  // The normalization keeps the top half only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WEIGHT_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        15:0] normalized_reg;
  reg  [        15:0] normalized_d5_reg;
  reg  [         4:0] zeros_d4_reg;
  reg  [         4:0] zeros_d5_reg;

  assign shifted = product_wide << zeros_next;

  always @(posedge clk) begin
    normalized_reg    <= shifted[WEIGHT_W-1-:16];
    normalized_d5_reg <= normalized_reg;
    zeros_d4_reg      <= zeros_next;
    zeros_d5_reg      <= zeros_d4_reg;
  end

  // Apply the constellation factor
  // The weight keeps the top half of the product.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [31:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [15:0] weight_reg   [9:11];
  reg         [ 4:0] shift_reg    [6:12];
  reg                saturate_reg [ 6:8];
  wire signed [ 7:0] shift_total;
  wire        [ 4:0] shift_offset;
  wire        [ 4:0] shift_lane;
  wire               shift_low;

  pvl_mult #(
      .A_W       (16),
      .B_W       (16),
      .A_SIGNED  (0),
      .B_SIGNED  (0),
      .STAGES    (3),
      .SPLIT_BOTH(1),
      .A_LOW_W   (8)
  ) u_scaled (
      .clk    (clk),
      .a      (normalized_d5_reg),
      .b      (s_mantissa),
      .product(scaled)
  );

  // Clamp the shift, since below the floor every nonzero distance saturates
  assign shift_total = $signed(
      {3'b000, zeros_d5_reg}
  ) + $signed(
      {2'b00, s_exponent}
  ) - $signed(
      {3'b000, exponent_pipe_reg[5]}
  ) - SHIFT_BASE;
  assign shift_low = shift_total < SHIFT_FLOOR;
  assign shift_offset = shift_total[4:0] - SHIFT_FLOOR[4:0];
  assign shift_lane = (shift_total > SHIFT_LIMIT) ? SHIFT_LANE_MAX : shift_low ? 5'd0 : shift_offset;

  integer w;
  always @(posedge clk) begin
    saturate_reg[6] <= shift_low;
    saturate_reg[7] <= saturate_reg[6];
    saturate_reg[8] <= saturate_reg[7];
    weight_reg[9]   <= (saturate_reg[8] && scaled[31:16] != 16'd0) ? WEIGHT_MAX : scaled[31:16];
    weight_reg[10]  <= weight_reg[9];
    weight_reg[11]  <= weight_reg[10];
    shift_reg[6]    <= shift_lane;
    for (w = 7; w <= 12; w = w + 1) begin
      shift_reg[w] <= shift_reg[w-1];
    end
  end

  // Register one weight per lane
  // Every lane multiplies by the weight, so each gets its own copy to keep the
  // load off the first products. The attribute keeps synthesis from joining
  // the equal copies again.
  genvar c;
  generate
    for (c = 0; c < COPIES; c = c + 1) begin : g_copy
      reg [15:0] copy_reg;

      (* keep *)
      always @(posedge clk) begin
        copy_reg <= weight_reg[11];
      end

      assign m_weights[c*16+:16] = copy_reg;
    end
  endgenerate

  assign m_shift = shift_reg[12];

endmodule
