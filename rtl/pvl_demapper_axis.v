// Demapper axis slicer
module pvl_demapper_axis (
    input  wire        clk,
    input  wire [15:0] s_x,
    input  wire [15:0] s_scale,
    input  wire [ 3:0] s_fraction,
    input  wire [ 2:0] s_bits,
    output wire [ 6:0] m_level,
    output wire [21:0] m_distance_0,
    output wire [21:0] m_distance_1,
    output wire [21:0] m_distance_2,
    output wire [21:0] m_distance_3,
    output wire [21:0] m_distance_4
);

  localparam AXIS_BITS = 5;
  localparam INDEX_W = 6;
  localparam DIFF_W = 7;
  localparam MID_W = 9;
  localparam DIST_W = 18;
  localparam PRODUCT_W = 33;
  localparam LLR_DIST_W = 22;

  // Scale the coordinate
  wire signed [PRODUCT_W-1:0] product_hold;
  reg         [          3:0] fraction_d1_reg;
  reg         [          3:0] fraction_d2_reg;
  reg         [          2:0] bits_d1_reg;
  reg         [          2:0] bits_d2_reg;

  pvl_mult #(
      .A_W   (16),
      .B_W   (17),
      .STAGES(2)
  ) u_product (
      .clk    (clk),
      .a      (s_x),
      .b      ({1'b0, s_scale}),
      .product(product_hold)
  );

  always @(posedge clk) begin
    fraction_d1_reg <= s_fraction;
    fraction_d2_reg <= fraction_d1_reg;
    bits_d1_reg     <= s_bits;
    bits_d2_reg     <= bits_d1_reg;
  end

  // Round to the grid scale
  // The rounding shift drops the low bits and the sign copies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] y_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [         15:0] y_reg;
  reg         [          3:0] fraction_d3_reg;
  reg         [          2:0] bits_d3_reg;
  reg signed  [         16:0] half_level_reg;
  reg         [          3:0] level_shift_reg;
  reg         [          5:0] level_max_reg;

  assign y_rounded = (product_hold + 33'sd16384) >>> 15;

  // Form the slicer's offset, shift and top level ahead of it
  always @(posedge clk) begin
    y_reg           <= y_rounded[15:0];
    fraction_d3_reg <= fraction_d2_reg;
    bits_d3_reg     <= bits_d2_reg;
    half_level_reg  <= 17'sd1 <<< (bits_d2_reg + fraction_d2_reg);
    level_shift_reg <= fraction_d2_reg + 4'd1;
    level_max_reg   <= (6'd1 << bits_d2_reg) - 6'd1;
  end

  // Slice to the nearest level
  wire signed [       16:0] y_offset;
  wire signed [       16:0] level_raw;
  wire        [        5:0] level_max;
  reg         [INDEX_W-1:0] index_next;
  reg         [INDEX_W-1:0] index_reg;
  reg signed  [       15:0] y_d4_reg;
  reg         [        3:0] fraction_d4_reg;
  reg         [        2:0] bits_d4_reg;

  assign y_offset  = {y_reg[15], y_reg} + half_level_reg;
  assign level_raw = y_offset >>> level_shift_reg;
  assign level_max = level_max_reg;

  always @(*) begin
    if (level_raw < 17'sd0) begin
      index_next = {INDEX_W{1'b0}};
    end else if (level_raw > $signed({11'd0, level_max})) begin
      index_next = level_max;
    end else begin
      index_next = level_raw[INDEX_W-1:0];
    end
  end

  always @(posedge clk) begin
    index_reg       <= index_next;
    y_d4_reg        <= y_reg;
    fraction_d4_reg <= fraction_d3_reg;
    bits_d4_reg     <= bits_d3_reg;
  end

  // Find the opposite level of every bit
  wire signed [DIFF_W-1:0] level_top;
  reg signed  [DIFF_W-1:0] level_next;
  reg signed  [DIFF_W-1:0] level_reg;
  reg signed  [DIFF_W-1:0] diff_reg        [0:AXIS_BITS-1];
  reg signed  [ MID_W-1:0] mid_reg         [0:AXIS_BITS-1];
  reg signed  [      15:0] y_d5_reg;
  reg         [       3:0] fraction_d5_reg;

  wire        [       7:0] index_wide;
  wire        [       7:0] index_up;

  assign index_wide = {2'd0, index_reg};
  assign index_up   = {3'd0, index_reg[INDEX_W-1:1]};
  assign level_top  = $signed({1'b0, (6'd1 << bits_d4_reg)}) - 7'sd1;

  always @(*) begin
    if (bits_d4_reg == 3'd0) begin
      level_next = {DIFF_W{1'b0}};
    end else begin
      level_next = $signed({1'b0, index_reg}) * 7'sd2 - level_top;
    end
  end

  genvar l;
  generate
    for (l = 0; l < AXIS_BITS; l = l + 1) begin : g_bit
      wire        [        2:0] position;
      wire        [INDEX_W-1:0] low_mask;
      wire        [INDEX_W-1:0] high_part;
      wire        [INDEX_W-1:0] opposite;
      wire                      bit_value;
      wire signed [ DIFF_W-1:0] diff;
      wire signed [  MID_W-1:0] mid;

      // Position p = m - 1 - l, unused when l >= m
      assign position = bits_d4_reg - 3'd1 - l[2:0];
      assign low_mask = (6'd1 << position) - 6'd1;
      assign high_part = index_reg & ~((6'd2 << position) - 6'd1);
      assign opposite  = index_wide[position] ? (high_part | low_mask) : (high_part | (6'd1 << position));
      assign bit_value = index_wide[position] ^ index_up[position];
      assign diff = $signed({1'b0, index_reg}) - $signed({1'b0, opposite});
      assign mid = ($signed(
          {3'b0, index_reg}
      ) + $signed(
          {3'b0, opposite}
      )) * 9'sd2 - $signed(
          {2'b0, level_top}
      ) * 9'sd2;

      always @(posedge clk) begin
        diff_reg[l] <= bit_value ? -diff : diff;
        mid_reg[l]  <= mid;
      end
    end
  endgenerate

  always @(posedge clk) begin
    level_reg       <= level_next;
    y_d5_reg        <= y_d4_reg;
    fraction_d5_reg <= fraction_d4_reg;
  end

  // Distance to the midpoint
  reg signed [DIST_W-1:0] distance_reg[0:AXIS_BITS-1];
  reg signed [DIFF_W-1:0] diff_d6_reg[0:AXIS_BITS-1];

  integer lane;
  always @(posedge clk) begin
    for (lane = 0; lane < AXIS_BITS; lane = lane + 1) begin
      distance_reg[lane] <= $signed(
          {y_d5_reg[15], y_d5_reg, 1'b0}
      ) - ($signed(
          {{(DIST_W - MID_W) {mid_reg[lane][MID_W-1]}}, mid_reg[lane]}
      ) <<< fraction_d5_reg);
      diff_d6_reg[lane] <= diff_reg[lane];
    end
  end

  // Scale by the level difference
  // Form the product at the kept width, so its last sum is a 22-bit chain
  // and not the 25 bits of the whole product.
  reg signed [LLR_DIST_W-1:0] product_distance_reg[0:AXIS_BITS-1];
  wire signed [LLR_DIST_W-1:0] product_distance_full[0:AXIS_BITS-1];

  genvar d;
  generate
    for (d = 0; d < AXIS_BITS; d = d + 1) begin : g_distance
      assign product_distance_full[d] = diff_d6_reg[d] * distance_reg[d];
    end
  endgenerate

  always @(posedge clk) begin
    for (lane = 0; lane < AXIS_BITS; lane = lane + 1) begin
      product_distance_reg[lane] <= product_distance_full[lane];
    end
  end

  assign m_level      = level_reg;
  assign m_distance_0 = product_distance_reg[0];
  assign m_distance_1 = product_distance_reg[1];
  assign m_distance_2 = product_distance_reg[2];
  assign m_distance_3 = product_distance_reg[3];
  assign m_distance_4 = product_distance_reg[4];

endmodule
