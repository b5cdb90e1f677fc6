// Pipelined vectoring CORDIC
`include "pvl_defs.vh"

module pvl_cordic #(
    parameter TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    input  wire [     15:0] s_x,
    input  wire [     15:0] s_y,
    input  wire [TAG_W-1:0] s_tag,
    output wire             m_valid,
    output wire [     15:0] m_angle,
    output wire [     16:0] m_magnitude,
    output wire [TAG_W-1:0] m_tag
);

  localparam INPUT_W = 16;
  localparam SHIFT_W = 4;
  localparam GUARD_BITS = 5;
  localparam XY_W = INPUT_W + 2 + GUARD_BITS;
  localparam ANGLE_GUARD_BITS = 5;
  localparam ANGLE_W = 22;
  localparam ITERATIONS = 16;
  localparam MAGNITUDE_ITERATIONS = 14;
  localparam MAGNITUDE_X_W = XY_W - 1;
  localparam GAIN_W = 16;
  localparam MAG_PRODUCT_W = MAGNITUDE_X_W + GAIN_W;
  localparam MAGNITUDE_W = 17;
  localparam LATENCY = `PVL_CORDIC_LAT;

  // Inverse gain of 14 iterations, unsigned Q0.16
  localparam [GAIN_W-1:0] INVERSE_GAIN = 16'd39797;
  localparam signed [ANGLE_W-1:0] QUARTER_TURN = 22'sd524288;

  // Rotation angles atan(2^-i) in units of pi / 2^20
  function automatic signed [ANGLE_W-1:0] arctangent;
    input integer stage_number;
    begin
      case (stage_number)
        0: arctangent = 22'sd262144;
        1: arctangent = 22'sd154753;
        2: arctangent = 22'sd81767;
        3: arctangent = 22'sd41506;
        4: arctangent = 22'sd20834;
        5: arctangent = 22'sd10427;
        6: arctangent = 22'sd5215;
        7: arctangent = 22'sd2608;
        8: arctangent = 22'sd1304;
        9: arctangent = 22'sd652;
        10: arctangent = 22'sd326;
        11: arctangent = 22'sd163;
        12: arctangent = 22'sd81;
        13: arctangent = 22'sd41;
        14: arctangent = 22'sd20;
        15: arctangent = 22'sd10;
        default: arctangent = 22'sd0;
      endcase
    end
  endfunction

  // Count redundant sign bits
  function automatic [SHIFT_W-1:0] sign_bits;
    input [INPUT_W-1:0] value;
    integer bit_index;
    reg run;
    begin
      sign_bits = {SHIFT_W{1'b0}};
      run = 1'b1;
      for (bit_index = INPUT_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
        if (run && (value[bit_index] == value[INPUT_W-1])) begin
          sign_bits = sign_bits + 1'b1;
        end else begin
          run = 1'b0;
        end
      end
    end
  endfunction

  // Count the common sign bits of both inputs
  wire [SHIFT_W-1:0] x_sign_bits;
  wire [SHIFT_W-1:0] y_sign_bits;
  reg  [SHIFT_W-1:0] normal_shift_reg;
  reg  [INPUT_W-1:0] x_input_reg;
  reg  [INPUT_W-1:0] y_input_reg;

  assign x_sign_bits = sign_bits(s_x);
  assign y_sign_bits = sign_bits(s_y);

  always @(posedge clk) begin
    normal_shift_reg <= (x_sign_bits < y_sign_bits) ? x_sign_bits : y_sign_bits;
    x_input_reg      <= s_x;
    y_input_reg      <= s_y;
  end

  // Normalize both inputs by their common sign bits
  wire signed [INPUT_W-1:0] x_normal;
  wire signed [INPUT_W-1:0] y_normal;
  wire signed [  INPUT_W:0] x_wide;
  wire signed [  INPUT_W:0] y_wide;
  reg signed  [  INPUT_W:0] x_rotated;
  reg signed  [  INPUT_W:0] y_rotated;
  reg signed  [ANGLE_W-1:0] z_rotated;

  assign x_normal = x_input_reg << normal_shift_reg;
  assign y_normal = y_input_reg << normal_shift_reg;
  assign x_wide   = {x_normal[INPUT_W-1], x_normal};
  assign y_wide   = {y_normal[INPUT_W-1], y_normal};

  // Rotate the left half-plane by a quarter turn
  always @(*) begin
    if (!x_normal[INPUT_W-1]) begin
      x_rotated = x_wide;
      y_rotated = y_wide;
      z_rotated = {ANGLE_W{1'b0}};
    end else if (!y_normal[INPUT_W-1]) begin
      x_rotated = y_wide;
      y_rotated = -x_wide;
      z_rotated = QUARTER_TURN;
    end else begin
      x_rotated = -y_wide;
      y_rotated = x_wide;
      z_rotated = -QUARTER_TURN;
    end
  end

  // Iteration pipeline, entry 0 is the first stage
  reg signed [XY_W-1:0] x_reg[0:ITERATIONS];
  reg signed [XY_W-1:0] y_reg[0:ITERATIONS];
  reg signed [ANGLE_W-1:0] z_reg[0:ITERATIONS];
  reg [SHIFT_W-1:0] shift_reg[0:ITERATIONS];
  integer iteration;

  always @(posedge clk) begin
    x_reg[0] <= {x_rotated[INPUT_W], x_rotated, {GUARD_BITS{1'b0}}};
    y_reg[0] <= {y_rotated[INPUT_W], y_rotated, {GUARD_BITS{1'b0}}};
    z_reg[0] <= z_rotated;
    shift_reg[0] <= normal_shift_reg;

    for (iteration = 0; iteration < ITERATIONS; iteration = iteration + 1) begin
      if (!y_reg[iteration][XY_W-1]) begin
        x_reg[iteration+1] <= x_reg[iteration] + (y_reg[iteration] >>> iteration);
        y_reg[iteration+1] <= y_reg[iteration] - (x_reg[iteration] >>> iteration);
        z_reg[iteration+1] <= z_reg[iteration] + arctangent(iteration);
      end else begin
        x_reg[iteration+1] <= x_reg[iteration] - (y_reg[iteration] >>> iteration);
        y_reg[iteration+1] <= y_reg[iteration] + (x_reg[iteration] >>> iteration);
        z_reg[iteration+1] <= z_reg[iteration] - arctangent(iteration);
      end
    end

    for (iteration = 1; iteration <= ITERATIONS; iteration = iteration + 1) begin
      shift_reg[iteration] <= shift_reg[iteration-1];
    end
  end

  // Remove the gain from x after 14 iterations
  // P = X14 * INVERSE_GAIN is formed as three partial products of at most 24
  // bits. The rounding of ((P >> (20 + s)) + 1) >> 1 is taken as
  // (P + 2^(20 + s)) >> (21 + s), which is the same value.
  localparam PART_LOW_W = 8;
  localparam PART_MID_W = 7;
  localparam PART_HIGH_W = MAGNITUDE_X_W - PART_LOW_W - PART_MID_W;
  localparam MID_SHIFT = PART_LOW_W;
  localparam HIGH_SHIFT = PART_LOW_W + PART_MID_W;
  localparam LOW_PRODUCT_W = PART_LOW_W + GAIN_W;
  localparam MID_PRODUCT_W = PART_MID_W + GAIN_W;
  localparam HIGH_PRODUCT_W = PART_HIGH_W + GAIN_W;
  localparam SCALE_SHIFT = 20;
  localparam LOWER_SUM_W = SCALE_SHIFT + 2;
  localparam UPPER_W = MAG_PRODUCT_W - SCALE_SHIFT;

  wire [MAGNITUDE_X_W-1:0] magnitude_x;
  reg [LOW_PRODUCT_W-1:0] low_product_reg;
  reg [MID_PRODUCT_W-1:0] mid_product_reg;
  reg [HIGH_PRODUCT_W-1:0] high_product_reg;
  wire [LOWER_SUM_W-1:0] lower_sum;
  reg [1:0] lower_carry_reg;
  reg [LOW_PRODUCT_W-SCALE_SHIFT-1:0] low_upper_reg;
  reg [MID_PRODUCT_W+MID_SHIFT-SCALE_SHIFT-1:0] mid_upper_reg;
  reg [HIGH_PRODUCT_W+HIGH_SHIFT-SCALE_SHIFT-1:0] high_upper_reg;
  wire [UPPER_W-1:0] upper_round;
  wire [UPPER_W-1:0] upper_sum;
  wire [UPPER_W-1:0] mag_scaled;
  reg [MAGNITUDE_W-1:0] magnitude_reg;
  reg signed [INPUT_W-1:0] angle_reg;
  wire signed [ANGLE_W-1:0] angle_rounded;

  assign magnitude_x   = x_reg[MAGNITUDE_ITERATIONS][MAGNITUDE_X_W-1:0];
  assign angle_rounded = z_reg[ITERATIONS] + (22'sd1 <<< (ANGLE_GUARD_BITS - 1));

  // Form the partial products
  always @(posedge clk) begin
    low_product_reg  <= magnitude_x[PART_LOW_W-1:0] * INVERSE_GAIN;
    mid_product_reg  <= magnitude_x[HIGH_SHIFT-1:MID_SHIFT] * INVERSE_GAIN;
    high_product_reg <= magnitude_x[MAGNITUDE_X_W-1:HIGH_SHIFT] * INVERSE_GAIN;
  end

  // Add the bits below 2^20 and keep the carry
  assign lower_sum = {2'b00, low_product_reg[SCALE_SHIFT-1:0]}
                   + {2'b00, mid_product_reg[SCALE_SHIFT-MID_SHIFT-1:0], {MID_SHIFT{1'b0}}}
                   + {2'b00, high_product_reg[SCALE_SHIFT-HIGH_SHIFT-1:0], {HIGH_SHIFT{1'b0}}};

  always @(posedge clk) begin
    lower_carry_reg <= lower_sum[LOWER_SUM_W-1:SCALE_SHIFT];
    low_upper_reg   <= low_product_reg[LOW_PRODUCT_W-1:SCALE_SHIFT];
    mid_upper_reg   <= mid_product_reg[MID_PRODUCT_W-1:SCALE_SHIFT-MID_SHIFT];
    high_upper_reg  <= high_product_reg[HIGH_PRODUCT_W-1:SCALE_SHIFT-HIGH_SHIFT];
  end

  // Add the bits from 2^20 up with the carry and the rounding bit
  // The sum stays below 2^18 for every 22-bit X14.
  assign upper_round = {{(UPPER_W - 1) {1'b0}}, 1'b1} << shift_reg[ITERATIONS];
  assign upper_sum = {{(UPPER_W - LOW_PRODUCT_W + SCALE_SHIFT) {1'b0}}, low_upper_reg}
                   + {{(UPPER_W - MID_PRODUCT_W - MID_SHIFT + SCALE_SHIFT) {1'b0}}, mid_upper_reg}
                   + high_upper_reg
                   + {{(UPPER_W - 2) {1'b0}}, lower_carry_reg}
                   + upper_round;
  assign mag_scaled = upper_sum >> shift_reg[ITERATIONS];

  // Bits outside the rounded results
  wire unused_round_bits;
  assign unused_round_bits = ^{lower_sum[SCALE_SHIFT-1:0], mag_scaled[0], angle_rounded[ANGLE_W-1],
                               angle_rounded[ANGLE_GUARD_BITS-1:0]};

  always @(posedge clk) begin
    magnitude_reg <= mag_scaled[MAGNITUDE_W:1];
    angle_reg <= angle_rounded[ANGLE_GUARD_BITS+INPUT_W-1:ANGLE_GUARD_BITS];
  end

  // Valid and tag delay line
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [TAG_W-1:0] tag_pipe_reg[0:LATENCY-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < LATENCY; stage = stage + 1) begin
        tag_pipe_reg[stage] <= {TAG_W{1'b0}};
      end
    end else begin
      tag_pipe_reg[0] <= s_tag;
      for (stage = 1; stage < LATENCY; stage = stage + 1) begin
        tag_pipe_reg[stage] <= tag_pipe_reg[stage-1];
      end
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_angle = angle_reg;
  assign m_magnitude = magnitude_reg;
  assign m_tag = tag_pipe_reg[LATENCY-1];

endmodule
