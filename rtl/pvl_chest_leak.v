// Drift-leakage kernel
module pvl_chest_leak (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire [14:0] s_p_re,
    input  wire [14:0] s_p_im,
    input  wire        s_last,
    output wire [23:0] m_t_re,
    output wire [23:0] m_t_im
);

  `include "pvl_chest_leak_coeffs.vh"

  localparam SOURCE_W = 15;
  localparam LINE = 2 * LEAK_HALF + 1;
  localparam PAIR_W = SOURCE_W + 1;
  localparam COEFF_W = 13;
  localparam PRODUCT_W = PAIR_W + COEFF_W;
  localparam SPLIT_W = 7;
  localparam HIGH_PART_W = PAIR_W + COEFF_W - SPLIT_W;
  localparam LOW_PART_W = PAIR_W + SPLIT_W;
  localparam signed [LOW_PART_W-1:0] ROUND = 2048;
  localparam TAP_W = 17;
  localparam L1 = LEAK_HALF / 2;
  localparam L2 = L1 / 2;
  localparam L3 = L2 / 2;
  localparam L4 = L3 / 2;
  localparam L5 = L4 / 2;
  localparam MIRROR_COUNT = LEAK_HALF - 1;
  localparam MIRROR_W = 7;
  localparam [MIRROR_W-1:0] MIRROR_END = MIRROR_COUNT - 1;
  localparam signed [SOURCE_W-1:0] SOURCE_MIN = {1'b1, {(SOURCE_W - 1) {1'b0}}};
  localparam signed [SOURCE_W-1:0] SOURCE_MAX = {1'b0, {(SOURCE_W - 1) {1'b1}}};

  reg signed [SOURCE_W-1:0] line_re_reg[0:LINE-1];
  reg signed [SOURCE_W-1:0] line_im_reg[0:LINE-1];
  reg mirror_take_reg;
  reg mirror_use_reg;
  reg [MIRROR_W-1:0] mirror_count_reg;
  reg signed [SOURCE_W-1:0] mirror_re_reg;
  reg signed [SOURCE_W-1:0] mirror_im_reg;
  reg signed [SOURCE_W-1:0] mirror_pick_re;
  reg signed [SOURCE_W-1:0] mirror_pick_im;
  reg signed [PAIR_W-1:0] pair_re_reg[1:LEAK_HALF];
  reg signed [PAIR_W-1:0] pair_im_reg[1:LEAK_HALF];
  reg [COEFF_W-1:0] coefficient;
  reg signed [HIGH_PART_W-1:0] high_re[1:LEAK_HALF];
  reg signed [HIGH_PART_W-1:0] high_im[1:LEAK_HALF];
  reg signed [LOW_PART_W-1:0] low_re[1:LEAK_HALF];
  reg signed [LOW_PART_W-1:0] low_im[1:LEAK_HALF];
  reg signed [HIGH_PART_W-1:0] high_re_reg[1:LEAK_HALF];
  reg signed [HIGH_PART_W-1:0] high_im_reg[1:LEAK_HALF];
  reg signed [LOW_PART_W-1:0] low_re_reg[1:LEAK_HALF];
  reg signed [LOW_PART_W-1:0] low_im_reg[1:LEAK_HALF];
  // Bits below the rounding position only decide the rounding.
  // verilator lint_off UNUSEDSIGNAL
  reg signed [PRODUCT_W-1:0] product_re[1:LEAK_HALF];
  reg signed [PRODUCT_W-1:0] product_im[1:LEAK_HALF];
  // verilator lint_on UNUSEDSIGNAL
  reg signed [TAP_W-1:0] tap_re_reg[1:LEAK_HALF];
  reg signed [TAP_W-1:0] tap_im_reg[1:LEAK_HALF];
  reg signed [TAP_W:0] sum1_re_reg[0:L1-1];
  reg signed [TAP_W:0] sum1_im_reg[0:L1-1];
  reg signed [TAP_W+1:0] sum2_re_reg[0:L2-1];
  reg signed [TAP_W+1:0] sum2_im_reg[0:L2-1];
  reg signed [TAP_W+2:0] sum3_re_reg[0:L3-1];
  reg signed [TAP_W+2:0] sum3_im_reg[0:L3-1];
  reg signed [TAP_W+3:0] sum4_re_reg[0:L4-1];
  reg signed [TAP_W+3:0] sum4_im_reg[0:L4-1];
  reg signed [TAP_W+4:0] sum5_re_reg[0:L5-1];
  reg signed [TAP_W+4:0] sum5_im_reg[0:L5-1];
  reg signed [23:0] total_re_reg;
  reg signed [23:0] total_im_reg;
  integer tap;
  integer position;

  // Count the mirrored sources after the last bin
  // Bin 512 enters as the zero that follows s_last, and bins 513 to 607
  // follow it. Source 1024 - j is read at line position 2 (j - 513) and
  // registered, and enters the line as source j in the next clock.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      mirror_take_reg  <= 1'b0;
      mirror_use_reg   <= 1'b0;
      mirror_count_reg <= {MIRROR_W{1'b0}};
    end else begin
      mirror_use_reg <= mirror_take_reg;
      if (s_last) begin
        mirror_take_reg  <= 1'b1;
        mirror_count_reg <= {MIRROR_W{1'b0}};
      end else if (mirror_take_reg) begin
        if (mirror_count_reg == MIRROR_END) mirror_take_reg <= 1'b0;
        mirror_count_reg <= mirror_count_reg + 1'b1;
      end
    end
  end

  // Pick the mirrored source at line position 2 x count
  // The count stops at MIRROR_COUNT, one past MIRROR_END, so constant
  // positions up to 2 x MIRROR_COUNT cover every value it takes and the read
  // stays inside the line. Any other count picks position 0.
  always @(*) begin
    mirror_pick_re = line_re_reg[0];
    mirror_pick_im = line_im_reg[0];
    for (position = 1; position <= MIRROR_COUNT; position = position + 1) begin
      if (mirror_count_reg == position[MIRROR_W-1:0]) begin
        mirror_pick_re = line_re_reg[2*position];
        mirror_pick_im = line_im_reg[2*position];
      end
    end
  end

  // Negate the real part of the mirrored source
  always @(posedge clk) begin
    mirror_re_reg <= (mirror_pick_re == SOURCE_MIN) ? SOURCE_MAX : -mirror_pick_re;
    mirror_im_reg <= mirror_pick_im;
  end

  // Shift the sources every clock
  always @(posedge clk) begin
    line_re_reg[0] <= mirror_use_reg ? mirror_re_reg : s_p_re;
    line_im_reg[0] <= mirror_use_reg ? mirror_im_reg : s_p_im;
    for (tap = 1; tap < LINE; tap = tap + 1) begin
      line_re_reg[tap] <= line_re_reg[tap-1];
      line_im_reg[tap] <= line_im_reg[tap-1];
    end
  end

  // Pair the sources above and below the centre
  always @(posedge clk) begin
    for (tap = 1; tap <= LEAK_HALF; tap = tap + 1) begin
      pair_re_reg[tap] <= {line_re_reg[LEAK_HALF-tap][SOURCE_W-1], line_re_reg[LEAK_HALF-tap]}
                        - {line_re_reg[LEAK_HALF+tap][SOURCE_W-1], line_re_reg[LEAK_HALF+tap]};
      pair_im_reg[tap] <= {line_im_reg[LEAK_HALF-tap][SOURCE_W-1], line_im_reg[LEAK_HALF-tap]}
                        - {line_im_reg[LEAK_HALF+tap][SOURCE_W-1], line_im_reg[LEAK_HALF+tap]};
    end
  end

  // Weight each pair by the high and low bits of its coefficient apart
  // The low part carries the rounding to half an LSB of the sum, so that
  // the second clock takes a single sum.
  always @(*) begin
    for (tap = 1; tap <= LEAK_HALF; tap = tap + 1) begin
      coefficient  = leak_coefficient(tap);
      high_re[tap] = pair_re_reg[tap] * $signed({1'b0, coefficient[COEFF_W-1:SPLIT_W]});
      high_im[tap] = pair_im_reg[tap] * $signed({1'b0, coefficient[COEFF_W-1:SPLIT_W]});
      low_re[tap]  = pair_re_reg[tap] * $signed({1'b0, coefficient[SPLIT_W-1:0]}) + ROUND;
      low_im[tap]  = pair_im_reg[tap] * $signed({1'b0, coefficient[SPLIT_W-1:0]}) + ROUND;
    end
  end

  always @(posedge clk) begin
    for (tap = 1; tap <= LEAK_HALF; tap = tap + 1) begin
      high_re_reg[tap] <= high_re[tap];
      high_im_reg[tap] <= high_im[tap];
      low_re_reg[tap]  <= low_re[tap];
      low_im_reg[tap]  <= low_im[tap];
    end
  end

  // Join the parts and keep the bits above the rounding position
  always @(*) begin
    for (tap = 1; tap <= LEAK_HALF; tap = tap + 1) begin
      product_re[tap] = {high_re_reg[tap], {SPLIT_W{1'b0}}}
          + {{(PRODUCT_W - LOW_PART_W) {low_re_reg[tap][LOW_PART_W-1]}}, low_re_reg[tap]};
      product_im[tap] = {high_im_reg[tap], {SPLIT_W{1'b0}}}
          + {{(PRODUCT_W - LOW_PART_W) {low_im_reg[tap][LOW_PART_W-1]}}, low_im_reg[tap]};
    end
  end

  always @(posedge clk) begin
    for (tap = 1; tap <= LEAK_HALF; tap = tap + 1) begin
      tap_re_reg[tap] <= product_re[tap][PRODUCT_W-1:12];
      tap_im_reg[tap] <= product_im[tap][PRODUCT_W-1:12];
    end
  end

  // Add the taps in a registered tree
  always @(posedge clk) begin
    for (tap = 0; tap < L1; tap = tap + 1) begin
      sum1_re_reg[tap] <= tap_re_reg[2*tap+1] + tap_re_reg[2*tap+2];
      sum1_im_reg[tap] <= tap_im_reg[2*tap+1] + tap_im_reg[2*tap+2];
    end
    for (tap = 0; tap < L2; tap = tap + 1) begin
      sum2_re_reg[tap] <= sum1_re_reg[2*tap] + sum1_re_reg[2*tap+1];
      sum2_im_reg[tap] <= sum1_im_reg[2*tap] + sum1_im_reg[2*tap+1];
    end
    for (tap = 0; tap < L3; tap = tap + 1) begin
      sum3_re_reg[tap] <= sum2_re_reg[2*tap] + sum2_re_reg[2*tap+1];
      sum3_im_reg[tap] <= sum2_im_reg[2*tap] + sum2_im_reg[2*tap+1];
    end
    for (tap = 0; tap < L4; tap = tap + 1) begin
      sum4_re_reg[tap] <= sum3_re_reg[2*tap] + sum3_re_reg[2*tap+1];
      sum4_im_reg[tap] <= sum3_im_reg[2*tap] + sum3_im_reg[2*tap+1];
    end
    for (tap = 0; tap < L5; tap = tap + 1) begin
      sum5_re_reg[tap] <= sum4_re_reg[2*tap] + sum4_re_reg[2*tap+1];
      sum5_im_reg[tap] <= sum4_im_reg[2*tap] + sum4_im_reg[2*tap+1];
    end
    total_re_reg <= {{2{sum5_re_reg[0][TAP_W+4]}}, sum5_re_reg[0]}
                  + {{2{sum5_re_reg[1][TAP_W+4]}}, sum5_re_reg[1]}
                  + {{2{sum5_re_reg[2][TAP_W+4]}}, sum5_re_reg[2]};
    total_im_reg <= {{2{sum5_im_reg[0][TAP_W+4]}}, sum5_im_reg[0]}
                  + {{2{sum5_im_reg[1][TAP_W+4]}}, sum5_im_reg[1]}
                  + {{2{sum5_im_reg[2][TAP_W+4]}}, sum5_im_reg[2]};
  end

  assign m_t_re = total_re_reg;
  assign m_t_im = total_im_reg;

endmodule
