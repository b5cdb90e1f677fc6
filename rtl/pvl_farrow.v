// Cubic Farrow interpolator
`include "pvl_defs.vh"

module pvl_farrow (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       s_valid,
    input  wire [9*`PVL_SAMPLE_W-1:0] s_taps,
    input  wire [               23:0] s_rate,
    input  wire [                9:0] s_position,
    output wire                       m_valid,
    output wire [  `PVL_SAMPLE_W-1:0] m_sample
);

  `include "pvl_farrow_coeffs.vh"

  localparam integer LATENCY = 16;
  localparam integer HALF_TAPS = 4;
  localparam integer PRE_W = `PVL_SAMPLE_W + 1;
  localparam integer PRODUCT_W = PRE_W + 16;
  localparam integer WIDE_W = 20;
  localparam integer NARROW_W = 18;
  localparam integer U_W = 16;
  localparam integer RATE_W = 24;
  localparam integer OFFSET_W = 12;
  localparam integer OFFSET_LOW_W = 6;
  localparam integer U_LOW_PRODUCT_W = OFFSET_LOW_W + 1 + RATE_W;
  localparam integer U_HIGH_PRODUCT_W = OFFSET_W - OFFSET_LOW_W + RATE_W;
  localparam integer U_ROUND_W = 24;
  localparam [OFFSET_LOW_W+1:0] U_FRACTION_HALF = 1 << (OFFSET_LOW_W - 1);
  localparam signed [U_W-1:0] U_MAX = 16'sd32767;
  localparam integer SHIFT1 = FARROW_FRAC1 - 5;
  localparam integer SHIFT2 = FARROW_FRAC2 - 5;
  localparam integer SHIFT3 = FARROW_FRAC3 - 5;
  // Products keep only the bits above each rounding point.
  localparam integer TOP1_W = PRODUCT_W - SHIFT1;
  localparam integer TOP2_W = PRODUCT_W - SHIFT2;
  localparam integer TOP3_W = PRODUCT_W - SHIFT3;
  localparam signed [TOP1_W-1:0] ONE_TOP1 = 1;
  localparam signed [TOP2_W-1:0] ONE_TOP2 = 1;
  localparam signed [TOP3_W-1:0] ONE_TOP3 = 1;
  localparam signed [U_ROUND_W-1:0] U_HIGH = 32767;
  localparam signed [U_ROUND_W-1:0] U_LOW = -32767;

  integer t;

  // Valid pipeline
  reg [LATENCY-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
    end
  end

  assign m_valid = valid_reg[LATENCY-1];

  // Split the tap window
  wire signed [`PVL_SAMPLE_W-1:0] tap_x[-HALF_TAPS:HALF_TAPS];

  genvar g;
  generate
    for (g = -HALF_TAPS; g <= HALF_TAPS; g = g + 1) begin : g_tap
      assign tap_x[g] = s_taps[(HALF_TAPS-g)*`PVL_SAMPLE_W+:`PVL_SAMPLE_W];
    end
  endgenerate

  // Pre-adders and rate product
  reg signed [PRE_W-1:0] diff_reg[1:HALF_TAPS];
  reg signed [PRE_W-1:0] sum_reg[1:HALF_TAPS];
  reg signed [`PVL_SAMPLE_W-1:0] center_reg[1:14];
  // Form 2p - 1023 by wiring alone, so no adder sits in front of the rate product
  wire signed [OFFSET_W-1:0] position_offset = {
    ~s_position[9], ~s_position[9], s_position[8:0], 1'b1
  };

  // Rate product, split on the offset so that each part is 6 bits by the rate
  /* verilator lint_off UNUSEDSIGNAL */
  wire [U_LOW_PRODUCT_W-1:0] u_low_product;
  wire [OFFSET_LOW_W+1:0] u_fraction;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [U_HIGH_PRODUCT_W-1:0] u_high_product;
  reg signed [U_HIGH_PRODUCT_W-OFFSET_LOW_W-1:0] u_high_top_reg;
  reg signed [U_LOW_PRODUCT_W-2*OFFSET_LOW_W-1:0] u_low_top_reg;
  reg [1:0] u_carry_reg;

  pvl_mult #(
      .A_W   (OFFSET_LOW_W + 1),
      .B_W   (RATE_W),
      .STAGES(2)
  ) u_rate_low_product (
      .clk    (clk),
      .a      ({1'b0, position_offset[OFFSET_LOW_W-1:0]}),
      .b      (s_rate),
      .product(u_low_product)
  );

  pvl_mult #(
      .A_W   (OFFSET_W - OFFSET_LOW_W),
      .B_W   (RATE_W),
      .STAGES(2)
  ) u_rate_high_product (
      .clk    (clk),
      .a      (position_offset[OFFSET_W-1:OFFSET_LOW_W]),
      .b      (s_rate),
      .product(u_high_product)
  );

  // Round at bit 11 of the whole product. The parts overlap in bits 6 to 11,
  // whose sum with the rounding half carries 0, 1 or 2 into bit 12.
  assign u_fraction = {2'b00, u_high_product[OFFSET_LOW_W-1:0]}
      + {2'b00, u_low_product[2*OFFSET_LOW_W-1:OFFSET_LOW_W]}
      + U_FRACTION_HALF;

  always @(posedge clk) begin
    u_high_top_reg <= u_high_product[U_HIGH_PRODUCT_W-1:OFFSET_LOW_W];
    u_low_top_reg  <= u_low_product[U_LOW_PRODUCT_W-1:2*OFFSET_LOW_W];
    u_carry_reg    <= u_fraction[OFFSET_LOW_W+1:OFFSET_LOW_W];
  end

  always @(posedge clk) begin
    for (t = 1; t <= HALF_TAPS; t = t + 1) begin
      diff_reg[t] <= tap_x[t] - tap_x[-t];
      sum_reg[t]  <= tap_x[t] + tap_x[-t];
    end
    center_reg[1] <= tap_x[0];
    for (t = 2; t <= 14; t = t + 1) begin
      center_reg[t] <= center_reg[t-1];
    end
  end

  // Subfilter products, two stages
  wire signed [15:0] coef1[1:HALF_TAPS];
  wire signed [15:0] coef2[0:HALF_TAPS];
  wire signed [15:0] coef3[1:HALF_TAPS];

  assign coef1[1] = FARROW_C1_1;
  assign coef1[2] = FARROW_C1_2;
  assign coef1[3] = FARROW_C1_3;
  assign coef1[4] = FARROW_C1_4;
  assign coef2[0] = FARROW_C2_0;
  assign coef2[1] = FARROW_C2_1;
  assign coef2[2] = FARROW_C2_2;
  assign coef2[3] = FARROW_C2_3;
  assign coef2[4] = FARROW_C2_4;
  assign coef3[1] = FARROW_C3_1;
  assign coef3[2] = FARROW_C3_2;
  assign coef3[3] = FARROW_C3_3;
  assign coef3[4] = FARROW_C3_4;

  // Product bits below each rounding point fall away.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] p1_product[1:HALF_TAPS];
  wire [PRODUCT_W-1:0] p2_product[0:HALF_TAPS];
  wire [PRODUCT_W-1:0] p3_product[1:HALF_TAPS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PRE_W-1:0] center_extended = {center_reg[1][`PVL_SAMPLE_W-1], center_reg[1]};

  wire signed [TOP1_W-1:0] p1_stage2[1:HALF_TAPS];
  wire signed [TOP2_W-1:0] p2_stage2[0:HALF_TAPS];
  wire signed [TOP3_W-1:0] p3_stage2[1:HALF_TAPS];

  pvl_mult #(
      .A_W   (16),
      .B_W   (PRE_W),
      .STAGES(2)
  ) u_p2_center_product (
      .clk    (clk),
      .a      (coef2[0]),
      .b      (center_extended),
      .product(p2_product[0])
  );

  assign p2_stage2[0] = p2_product[0][PRODUCT_W-1:SHIFT2];

  generate
    for (g = 1; g <= HALF_TAPS; g = g + 1) begin : g_product
      pvl_mult #(
          .A_W   (16),
          .B_W   (PRE_W),
          .STAGES(2)
      ) u_p1_product (
          .clk    (clk),
          .a      (coef1[g]),
          .b      (diff_reg[g]),
          .product(p1_product[g])
      );

      pvl_mult #(
          .A_W   (16),
          .B_W   (PRE_W),
          .STAGES(2)
      ) u_p2_product (
          .clk    (clk),
          .a      (coef2[g]),
          .b      (sum_reg[g]),
          .product(p2_product[g])
      );

      pvl_mult #(
          .A_W   (16),
          .B_W   (PRE_W),
          .STAGES(2)
      ) u_p3_product (
          .clk    (clk),
          .a      (coef3[g]),
          .b      (diff_reg[g]),
          .product(p3_product[g])
      );

      assign p1_stage2[g] = p1_product[g][PRODUCT_W-1:SHIFT1];
      assign p2_stage2[g] = p2_product[g][PRODUCT_W-1:SHIFT2];
      assign p3_stage2[g] = p3_product[g][PRODUCT_W-1:SHIFT3];
    end
  endgenerate

  // Round products to 1/16 sample
  reg signed [WIDE_W-1:0] r1_reg[1:HALF_TAPS];
  reg signed [NARROW_W-1:0] r2_reg[0:HALF_TAPS];
  reg signed [NARROW_W-1:0] r3_reg[1:HALF_TAPS];
  reg signed [U_ROUND_W-1:0] u_round_reg;
  reg signed [U_W-1:0] u_reg[5:12];

  wire signed [TOP1_W-1:0] p1_rounded[1:HALF_TAPS];
  wire signed [TOP2_W-1:0] p2_rounded[0:HALF_TAPS];
  wire signed [TOP3_W-1:0] p3_rounded[1:HALF_TAPS];

  wire signed [WIDE_W-1:0] p1_wide[1:HALF_TAPS];
  wire signed [NARROW_W-1:0] p2_wide[0:HALF_TAPS];
  wire signed [NARROW_W-1:0] p3_wide[1:HALF_TAPS];

  generate
    for (g = 0; g <= HALF_TAPS; g = g + 1) begin : g_round
      assign p2_rounded[g] = (p2_stage2[g] + ONE_TOP2) >>> 1;
      assign p2_wide[g] = {{(NARROW_W - TOP2_W) {p2_rounded[g][TOP2_W-1]}}, p2_rounded[g]};
      if (g > 0) begin : g_odd
        assign p1_rounded[g] = (p1_stage2[g] + ONE_TOP1) >>> 1;
        assign p3_rounded[g] = (p3_stage2[g] + ONE_TOP3) >>> 1;
        assign p3_wide[g] = {{(NARROW_W - TOP3_W) {p3_rounded[g][TOP3_W-1]}}, p3_rounded[g]};
        if (WIDE_W > TOP1_W) begin : g_extend
          assign p1_wide[g] = {{(WIDE_W - TOP1_W) {p1_rounded[g][TOP1_W-1]}}, p1_rounded[g]};
        end else begin : g_exact
          assign p1_wide[g] = p1_rounded[g];
        end
      end
    end
  endgenerate

  // Join the rate product parts. The rate product stays below 2^22 in
  // magnitude, so the result fits 24 bits.
  wire signed [U_ROUND_W-1:0] u_rounded = u_high_top_reg
      + {{(U_ROUND_W - U_LOW_PRODUCT_W + 2 * OFFSET_LOW_W) {u_low_top_reg[U_LOW_PRODUCT_W-2*OFFSET_LOW_W-1]}}, u_low_top_reg}
      + {{(U_ROUND_W - 2) {1'b0}}, u_carry_reg};

  always @(posedge clk) begin
    for (t = 1; t <= HALF_TAPS; t = t + 1) begin
      r1_reg[t] <= p1_wide[t];
      r3_reg[t] <= p3_wide[t];
    end
    for (t = 0; t <= HALF_TAPS; t = t + 1) begin
      r2_reg[t] <= p2_wide[t];
    end
    u_round_reg <= u_rounded;
  end

  // Clamp the offset to Q1.15
  always @(posedge clk) begin
    if (u_round_reg > U_HIGH) begin
      u_reg[5] <= U_MAX;
    end else if (u_round_reg < U_LOW) begin
      u_reg[5] <= -U_MAX;
    end else begin
      u_reg[5] <= u_round_reg[U_W-1:0];
    end
    for (t = 6; t <= 12; t = t + 1) begin
      u_reg[t] <= u_reg[t-1];
    end
  end

  // Sum subfilter outputs
  reg signed [WIDE_W-1:0] v1_part_reg[0:1];
  reg signed [NARROW_W-1:0] v2_part_reg[0:2];
  reg signed [NARROW_W-1:0] v3_part_reg[0:1];
  reg signed [WIDE_W-1:0] v1_reg[6:11];
  reg signed [NARROW_W-1:0] v2_reg[6:8];
  reg signed [NARROW_W-1:0] v3_reg;

  always @(posedge clk) begin
    v1_part_reg[0] <= r1_reg[1] + r1_reg[2];
    v1_part_reg[1] <= r1_reg[3] + r1_reg[4];
    v2_part_reg[0] <= r2_reg[0] + r2_reg[1];
    v2_part_reg[1] <= r2_reg[2] + r2_reg[3];
    v2_part_reg[2] <= r2_reg[4];
    v3_part_reg[0] <= r3_reg[1] + r3_reg[2];
    v3_part_reg[1] <= r3_reg[3] + r3_reg[4];

    v1_reg[6] <= v1_part_reg[0] + v1_part_reg[1];
    v2_reg[6] <= v2_part_reg[0] + v2_part_reg[1] + v2_part_reg[2];
    v3_reg <= v3_part_reg[0] + v3_part_reg[1];
    for (t = 7; t <= 11; t = t + 1) begin
      v1_reg[t] <= v1_reg[t-1];
    end
    for (t = 7; t <= 8; t = t + 1) begin
      v2_reg[t] <= v2_reg[t-1];
    end
  end

  // Horner steps. The offset is cut into two bytes, so that each product is
  // 8 bits by the subfilter width, and the two products are joined in the
  // Horner sum. The bits of both below the rounding point give one carry.
  localparam integer BYTE_W = 8;
  localparam integer HIGH_BYTE_W = U_W - BYTE_W;
  localparam integer H2_SUM_W = U_W + NARROW_W - 13;
  localparam integer H1_SUM_W = WIDE_W + 2;
  localparam integer Y_SUM_W = `PVL_SAMPLE_W + 4;
  localparam integer M3_SHIFT = 14;
  localparam integer M2_SHIFT = 14;
  localparam integer M1_SHIFT = 18;
  localparam integer NARROW_LOW_W = BYTE_W + 1 + NARROW_W;
  localparam integer NARROW_HIGH_W = HIGH_BYTE_W + NARROW_W;
  localparam integer WIDE_LOW_W = BYTE_W + 1 + WIDE_W;
  localparam integer WIDE_HIGH_W = HIGH_BYTE_W + WIDE_W;

  // Horner step on subfilter 3
  reg signed [NARROW_W-1:0] h2_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NARROW_LOW_W-1:0] m3_low_product;
  wire [H2_SUM_W-1:0] h2_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NARROW_HIGH_W-1:0] m3_high_product;
  wire [M3_SHIFT-BYTE_W:0] m3_fraction;
  wire signed [NARROW_LOW_W-M3_SHIFT-1:0] m3_low_top = m3_low_product[NARROW_LOW_W-1:M3_SHIFT];
  wire signed [NARROW_HIGH_W-M3_SHIFT+BYTE_W-1:0] m3_high_top =
      m3_high_product[NARROW_HIGH_W-1:M3_SHIFT-BYTE_W];

  pvl_mult #(
      .A_W   (BYTE_W + 1),
      .B_W   (NARROW_W),
      .STAGES(2)
  ) u_m3_low_product (
      .clk    (clk),
      .a      ({1'b0, u_reg[6][BYTE_W-1:0]}),
      .b      (v3_reg),
      .product(m3_low_product)
  );

  pvl_mult #(
      .A_W   (HIGH_BYTE_W),
      .B_W   (NARROW_W),
      .STAGES(2)
  ) u_m3_high_product (
      .clk    (clk),
      .a      (u_reg[6][U_W-1:BYTE_W]),
      .b      (v3_reg),
      .product(m3_high_product)
  );

  // Carry the bits below the rounding point, then join the products with
  // the rounding half as the low bit of the doubled term
  assign m3_fraction = {1'b0, m3_low_product[M3_SHIFT-1:BYTE_W]}
      + {1'b0, m3_high_product[M3_SHIFT-BYTE_W-1:0]};
  assign h2_sum = {{(H2_SUM_W - 1 - NARROW_W) {v2_reg[8][NARROW_W-1]}}, v2_reg[8], 1'b1}
      + {{(H2_SUM_W - NARROW_HIGH_W + M3_SHIFT - BYTE_W) {m3_high_top[NARROW_HIGH_W-M3_SHIFT+BYTE_W-1]}}, m3_high_top}
      + {{(H2_SUM_W - NARROW_LOW_W + M3_SHIFT) {m3_low_top[NARROW_LOW_W-M3_SHIFT-1]}}, m3_low_top}
      + {{(H2_SUM_W - 1) {1'b0}}, m3_fraction[M3_SHIFT-BYTE_W]};

  // The halved sums are wider than their proven range, so the top bits are
  // sign copies and only the low part is kept.
  always @(posedge clk) begin
    h2_reg <= h2_sum[NARROW_W:1];
  end

  // Horner step on subfilter 2
  reg signed [WIDE_W-1:0] h1_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NARROW_LOW_W-1:0] m2_low_product;
  wire [H1_SUM_W-1:0] h1_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NARROW_HIGH_W-1:0] m2_high_product;
  wire [M2_SHIFT-BYTE_W:0] m2_fraction;
  wire signed [NARROW_LOW_W-M2_SHIFT-1:0] m2_low_top = m2_low_product[NARROW_LOW_W-1:M2_SHIFT];
  wire signed [NARROW_HIGH_W-M2_SHIFT+BYTE_W-1:0] m2_high_top =
      m2_high_product[NARROW_HIGH_W-1:M2_SHIFT-BYTE_W];

  pvl_mult #(
      .A_W   (BYTE_W + 1),
      .B_W   (NARROW_W),
      .STAGES(2)
  ) u_m2_low_product (
      .clk    (clk),
      .a      ({1'b0, u_reg[9][BYTE_W-1:0]}),
      .b      (h2_reg),
      .product(m2_low_product)
  );

  pvl_mult #(
      .A_W   (HIGH_BYTE_W),
      .B_W   (NARROW_W),
      .STAGES(2)
  ) u_m2_high_product (
      .clk    (clk),
      .a      (u_reg[9][U_W-1:BYTE_W]),
      .b      (h2_reg),
      .product(m2_high_product)
  );

  assign m2_fraction = {1'b0, m2_low_product[M2_SHIFT-1:BYTE_W]}
      + {1'b0, m2_high_product[M2_SHIFT-BYTE_W-1:0]};
  assign h1_sum = {{(H1_SUM_W - 1 - WIDE_W) {v1_reg[11][WIDE_W-1]}}, v1_reg[11], 1'b1}
      + {{(H1_SUM_W - NARROW_HIGH_W + M2_SHIFT - BYTE_W) {m2_high_top[NARROW_HIGH_W-M2_SHIFT+BYTE_W-1]}}, m2_high_top}
      + {{(H1_SUM_W - NARROW_LOW_W + M2_SHIFT) {m2_low_top[NARROW_LOW_W-M2_SHIFT-1]}}, m2_low_top}
      + {{(H1_SUM_W - 1) {1'b0}}, m2_fraction[M2_SHIFT-BYTE_W]};

  always @(posedge clk) begin
    h1_reg <= h1_sum[WIDE_W:1];
  end

  // Horner step on subfilter 1
  localparam signed [Y_SUM_W-2:0] SAMPLE_MAX = 32767;
  localparam signed [Y_SUM_W-2:0] SAMPLE_MIN = -32768;
  reg signed [Y_SUM_W-2:0] y_sum_reg;
  reg signed [`PVL_SAMPLE_W-1:0] y_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_LOW_W-1:0] m1_low_product;
  wire [Y_SUM_W-1:0] y_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WIDE_HIGH_W-1:0] m1_high_product;
  wire [M1_SHIFT-BYTE_W:0] m1_fraction;
  wire signed [WIDE_LOW_W-M1_SHIFT-1:0] m1_low_top = m1_low_product[WIDE_LOW_W-1:M1_SHIFT];
  wire signed [WIDE_HIGH_W-M1_SHIFT+BYTE_W-1:0] m1_high_top =
      m1_high_product[WIDE_HIGH_W-1:M1_SHIFT-BYTE_W];

  pvl_mult #(
      .A_W   (BYTE_W + 1),
      .B_W   (WIDE_W),
      .STAGES(2)
  ) u_m1_low_product (
      .clk    (clk),
      .a      ({1'b0, u_reg[12][BYTE_W-1:0]}),
      .b      (h1_reg),
      .product(m1_low_product)
  );

  pvl_mult #(
      .A_W   (HIGH_BYTE_W),
      .B_W   (WIDE_W),
      .STAGES(2)
  ) u_m1_high_product (
      .clk    (clk),
      .a      (u_reg[12][U_W-1:BYTE_W]),
      .b      (h1_reg),
      .product(m1_high_product)
  );

  assign m1_fraction = {1'b0, m1_low_product[M1_SHIFT-1:BYTE_W]}
      + {1'b0, m1_high_product[M1_SHIFT-BYTE_W-1:0]};
  assign y_sum = {{(Y_SUM_W - 1 - `PVL_SAMPLE_W) {center_reg[14][`PVL_SAMPLE_W-1]}}, center_reg[14], 1'b1}
      + {{(Y_SUM_W - WIDE_HIGH_W + M1_SHIFT - BYTE_W) {m1_high_top[WIDE_HIGH_W-M1_SHIFT+BYTE_W-1]}}, m1_high_top}
      + {{(Y_SUM_W - WIDE_LOW_W + M1_SHIFT) {m1_low_top[WIDE_LOW_W-M1_SHIFT-1]}}, m1_low_top}
      + {{(Y_SUM_W - 1) {1'b0}}, m1_fraction[M1_SHIFT-BYTE_W]};

  always @(posedge clk) begin
    y_sum_reg <= y_sum[Y_SUM_W-1:1];
  end

  // Saturate the output
  always @(posedge clk) begin
    if (y_sum_reg > SAMPLE_MAX) begin
      y_reg <= SAMPLE_MAX[`PVL_SAMPLE_W-1:0];
    end else if (y_sum_reg < SAMPLE_MIN) begin
      y_reg <= SAMPLE_MIN[`PVL_SAMPLE_W-1:0];
    end else begin
      y_reg <= y_sum_reg[`PVL_SAMPLE_W-1:0];
    end
  end

  assign m_sample = y_reg;

endmodule
