// Sine and cosine table
module pvl_sincos (
    input  wire        clk,
    input  wire [15:0] angle,
    output wire [15:0] sin,
    output wire [15:0] cos
);

  localparam INDEX_W = 10;
  localparam FINE_W = 5;
  localparam ENTRY_W = 17;
  localparam SLOPE_W = 11;
  localparam SUM_W = 26;
  localparam OUT_W = 16;
  localparam [INDEX_W-1:0] QUARTER_INDEX = 10'd512;
  localparam STEP_W = FINE_W + SLOPE_W;
  localparam HIGH_W = SUM_W - 8;
  localparam [HIGH_W-1:0] ROUND_HIGH = 18'd2;
  localparam [1:0] QUADRANT_FIRST = 2'd0;
  localparam [1:0] QUADRANT_SECOND = 2'd1;
  localparam [1:0] QUADRANT_THIRD = 2'd2;

  `include "pvl_sincos_table.vh"

  // Split the angle into quadrant, coarse index and fine step
  wire [        1:0] quadrant;
  wire [INDEX_W-1:0] coarse;
  wire [INDEX_W-1:0] mirror;
  wire [ FINE_W-1:0] fine;

  assign quadrant = angle[15:14];
  assign coarse = {1'b0, angle[13:5]};
  assign mirror = QUARTER_INDEX - coarse;
  assign fine = angle[4:0];

  // Stage 1: table reads
  reg [ENTRY_W-1:0] sine_reg;
  reg [ENTRY_W-1:0] cosine_reg;
  reg [SLOPE_W-1:0] sine_slope_reg;
  reg [SLOPE_W-1:0] cosine_slope_reg;
  reg [ FINE_W-1:0] fine_reg;
  reg [        1:0] quadrant_reg;

  always @(posedge clk) begin
    sine_reg         <= sine_entry(coarse);
    cosine_reg       <= sine_entry(mirror);
    sine_slope_reg   <= slope_entry(coarse);
    cosine_slope_reg <= slope_entry(mirror);
    fine_reg         <= fine;
    quadrant_reg     <= quadrant;
  end

  // Stage 2: first-order correction, rounding and quadrant
  wire [ SUM_W-1:0] sine_sum;
  wire [ SUM_W-1:0] cosine_sum;
  wire [ OUT_W-1:0] sine_quarter;
  wire [ OUT_W-1:0] cosine_quarter;
  reg  [ OUT_W-1:0] sin_reg;
  reg  [ OUT_W-1:0] cos_reg;

  // Add the step above its low byte, which the table value leaves clear, so
  // the carry chain stays 18 bits long. The cosine borrows when the byte is
  // not zero.
  wire [STEP_W-1:0] sine_step;
  wire [STEP_W-1:0] cosine_step;
  wire [HIGH_W-1:0] sine_high;
  wire [HIGH_W-1:0] cosine_high;

  assign sine_step = fine_reg * cosine_slope_reg;
  assign cosine_step = fine_reg * sine_slope_reg;
  assign sine_high = {1'b0, sine_reg} + {{(HIGH_W - 8) {1'b0}}, sine_step[STEP_W-1:8]} + ROUND_HIGH;
  assign cosine_high = {1'b0, cosine_reg} + ROUND_HIGH
      - {{(HIGH_W - 8) {1'b0}}, cosine_step[STEP_W-1:8]} - {{(HIGH_W - 1) {1'b0}}, |cosine_step[7:0]};
  assign sine_sum = {sine_high, sine_step[7:0]};
  assign cosine_sum = {cosine_high, 8'd0 - cosine_step[7:0]};
  assign sine_quarter = sine_sum[OUT_W+9:10];
  assign cosine_quarter = cosine_sum[OUT_W+9:10];

  // Bits below the output precision
  wire unused_fraction_bits;
  assign unused_fraction_bits = ^{sine_sum[9:0], cosine_sum[9:0]};

  always @(posedge clk) begin
    case (quadrant_reg)
      QUADRANT_FIRST: begin
        sin_reg <= sine_quarter;
        cos_reg <= cosine_quarter;
      end
      QUADRANT_SECOND: begin
        sin_reg <= cosine_quarter;
        cos_reg <= -sine_quarter;
      end
      QUADRANT_THIRD: begin
        sin_reg <= -sine_quarter;
        cos_reg <= -cosine_quarter;
      end
      default: begin
        sin_reg <= -cosine_quarter;
        cos_reg <= sine_quarter;
      end
    endcase
  end

  assign sin = sin_reg;
  assign cos = cos_reg;

endmodule
