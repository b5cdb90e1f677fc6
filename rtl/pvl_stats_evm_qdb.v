// Quarter-dB EVM of a subcarrier
module pvl_stats_evm_qdb (
    input  wire        clk,
    input  wire [20:0] s_reference,
    input  wire [28:0] s_sum,
    input  wire        s_zero,
    output wire [ 7:0] m_qdb
);

  localparam integer FLOAT_W = 29;
  localparam integer REF_W = 21;
  localparam integer WIDE_W = 22;
  localparam integer ROUND_SHIFT = 6;
  localparam integer DIFF_W = 16;
  localparam integer SCALE_SHIFT = 16;
  localparam integer SCALE_SPLIT = 10;
  localparam integer UPPER_W = DIFF_W + 2;
  localparam integer LOWER_W = DIFF_W + 5;
  // DB_SCALE = 3083 = 3 * 2^SCALE_SPLIT + 11
  localparam [1:0] DB_SCALE_UPPER = 2'd3;
  localparam [3:0] DB_SCALE_LOWER = 4'd11;
  localparam [LOWER_W-1:0] ROUND_HALF = 1 << (SCALE_SHIFT - 1);
  localparam [7:0] QDB_MAX = 8'd255;

  // Logarithm of the sum
  wire [19:0] sum_base;
  wire [ 8:0] sum_step;
  reg  [ 2:1] low_reg;
  reg  [ 2:1] high_reg;

  pvl_stats_log_fine u_sum_log (
      .clk    (clk),
      .s_value(s_sum),
      .m_base (sum_base),
      .m_step (sum_step)
  );

  always @(posedge clk) begin
    low_reg  <= {low_reg[1], s_zero};
    high_reg <= {high_reg[1], s_sum == {FLOAT_W{1'b0}}};
  end

  // Subtract from the reference and round to Q.8
  // The reference holds the rounding half, so the shift rounds.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WIDE_W-1:0] wide_diff = $signed(
      {{(WIDE_W - REF_W) {1'b0}}, s_reference}
  ) - $signed(
      {2'd0, sum_base}
  ) - $signed(
      {13'd0, sum_step}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [DIFF_W-1:0] s3_diff_reg;
  reg s3_low_reg;
  reg s3_high_reg;

  always @(posedge clk) begin
    s3_diff_reg <= wide_diff[ROUND_SHIFT+:DIFF_W];
    s3_low_reg  <= low_reg[2];
    s3_high_reg <= high_reg[2];
  end

  // Scale to quarter dB, two product stages
  // The constant is split at bit 10, so that each stage holds one short sum.
  reg signed [UPPER_W-1:0] s4_upper_reg;
  // Only the bits above the rounding point are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [LOWER_W-1:0] s4_lower_reg;
  wire       [UPPER_W-1:0] scaled_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                      s4_low_reg;
  reg                      s4_high_reg;

  always @(posedge clk) begin
    s4_upper_reg <= s3_diff_reg * $signed({1'b0, DB_SCALE_UPPER});
    s4_lower_reg <= s3_diff_reg * $signed({1'b0, DB_SCALE_LOWER}) + $signed(ROUND_HALF);
    s4_low_reg   <= s3_low_reg;
    s4_high_reg  <= s3_high_reg;
  end

  assign scaled_sum = s4_upper_reg + {
    {(UPPER_W - LOWER_W + SCALE_SPLIT) {s4_lower_reg[LOWER_W-1]}}, s4_lower_reg[LOWER_W-1:SCALE_SPLIT]
  };

  // Round and clamp on the bits of the sum
  wire [UPPER_W-SCALE_SHIFT+SCALE_SPLIT-1:0] scaled = scaled_sum[UPPER_W-1:SCALE_SHIFT-SCALE_SPLIT];
  wire scaled_negative = scaled[UPPER_W-SCALE_SHIFT+SCALE_SPLIT-1];
  wire scaled_over = |scaled[UPPER_W-SCALE_SHIFT+SCALE_SPLIT-2:8];
  reg [7:0] qdb_reg;

  always @(posedge clk) begin
    if (s4_low_reg) begin
      qdb_reg <= 8'd0;
    end else if (s4_high_reg) begin
      qdb_reg <= QDB_MAX;
    end else if (scaled_negative) begin
      qdb_reg <= 8'd0;
    end else if (scaled_over) begin
      qdb_reg <= QDB_MAX;
    end else begin
      qdb_reg <= scaled[7:0];
    end
  end

  assign m_qdb = qdb_reg;

endmodule
