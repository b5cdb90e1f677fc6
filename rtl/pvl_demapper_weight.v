// Demapper LLR weight
module pvl_demapper_weight (
    input  wire        clk,
    input  wire [15:0] s_snr,
    input  wire [15:0] s_scale,
    input  wire [15:0] s_mantissa,
    input  wire [ 5:0] s_exponent,
    output wire [15:0] m_weight,
    output wire [ 4:0] m_shift
);

  localparam WEIGHT_W = 32;
  localparam [6:0] SHIFT_LIMIT = 7'd38;
  localparam [6:0] SHIFT_BASE = 7'd19;
  localparam [4:0] SHIFT_FLOOR = 5'd8;
  localparam [4:0] SHIFT_LANE_MAX = 5'd30;

  // Multiply SNR by the LLR scale
  reg [WEIGHT_W-1:0] product_reg;
  reg [WEIGHT_W-1:0] product_hold_reg;
  reg [WEIGHT_W-1:0] product_d3_reg;

  always @(posedge clk) begin
    product_reg      <= s_snr * s_scale;
    product_hold_reg <= product_reg;
    product_d3_reg   <= product_hold_reg;
  end

  // Count the leading zeros
  reg [4:0] zeros_next;
  reg [4:0] zeros_reg;

  integer z;
  always @(*) begin
    zeros_next = 5'd0;
    for (z = 0; z < WEIGHT_W; z = z + 1) begin
      if (product_hold_reg[z]) begin
        zeros_next = 5'd31 - z[4:0];
      end
    end
  end

  always @(posedge clk) begin
    zeros_reg <= zeros_next;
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

  assign shifted = product_d3_reg << zeros_reg;

  always @(posedge clk) begin
    normalized_reg    <= shifted[WEIGHT_W-1-:16];
    normalized_d5_reg <= normalized_reg;
    zeros_d4_reg      <= zeros_reg;
    zeros_d5_reg      <= zeros_d4_reg;
  end

  // Apply the constellation factor
  // The weight keeps the top half of the product.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [31:0] scaled_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [15:0] scaled_hold_reg;
  reg  [15:0] weight_reg      [8:12];
  reg  [ 4:0] shift_reg       [6:12];
  wire [ 6:0] shift_total;
  wire [ 4:0] shift_offset;
  wire [ 4:0] shift_lane;

  assign shift_total  = {2'b00, zeros_d5_reg} + {1'b0, s_exponent} - SHIFT_BASE;
  assign shift_offset = shift_total[4:0] - SHIFT_FLOOR;
  assign shift_lane   = (shift_total > SHIFT_LIMIT) ? SHIFT_LANE_MAX : shift_offset;

  integer w;
  always @(posedge clk) begin
    scaled_reg      <= normalized_d5_reg * s_mantissa;
    scaled_hold_reg <= scaled_reg[31:16];
    weight_reg[8]   <= scaled_hold_reg;
    shift_reg[6]    <= shift_lane;
    for (w = 7; w <= 12; w = w + 1) begin
      shift_reg[w] <= shift_reg[w-1];
    end
    for (w = 9; w <= 12; w = w + 1) begin
      weight_reg[w] <= weight_reg[w-1];
    end
  end

  assign m_weight = weight_reg[12];
  assign m_shift  = shift_reg[12];

endmodule
