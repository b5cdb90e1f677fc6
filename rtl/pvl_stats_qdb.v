// Quarter-dB ratio of two values
module pvl_stats_qdb #(
    parameter integer        NUM_W  = 24,
    parameter integer        DEN_W  = 24,
    parameter signed  [15:0] OFFSET = 16'sd0,
    parameter integer        FLOAT  = 0
) (
    input  wire             clk,
    input  wire [NUM_W-1:0] s_num,
    input  wire [DEN_W-1:0] s_den,
    input  wire             s_zero,
    output wire [      7:0] m_qdb
);

  localparam integer LOG_W = 14;
  localparam integer DIFF_W = 16;
  localparam integer SCALED_W = 12;
  localparam integer SCALE_SHIFT = 16;
  localparam integer SCALE_SPLIT = 10;
  localparam integer UPPER_W = DIFF_W + 2;
  localparam integer LOWER_W = DIFF_W + 5;
  // DB_SCALE = 3083 = 3 * 2^SCALE_SPLIT + 11
  localparam [1:0] DB_SCALE_UPPER = 2'd3;
  localparam [3:0] DB_SCALE_LOWER = 4'd11;
  localparam [LOWER_W-1:0] ROUND_HALF = 1 << (SCALE_SHIFT - 1);
  localparam [7:0] QDB_MAX = 8'd255;

  // Logarithms of both values
  wire [LOG_W-1:0] num_log;
  wire [LOG_W-1:0] den_log;
  reg              s1_low_reg;
  reg              s1_high_reg;

  pvl_stats_log #(
      .VALUE_W(NUM_W),
      .FLOAT  (FLOAT)
  ) u_num_log (
      .clk    (clk),
      .s_value(s_num),
      .m_log  (num_log)
  );

  pvl_stats_log #(
      .VALUE_W(DEN_W)
  ) u_den_log (
      .clk    (clk),
      .s_value(s_den),
      .m_log  (den_log)
  );

  always @(posedge clk) begin
    s1_low_reg  <= s_zero || s_num == {NUM_W{1'b0}};
    s1_high_reg <= s_den == {DEN_W{1'b0}};
  end

  // Take the log difference in Q.8 log2 units
  wire signed [DIFF_W-1:0] num_diff = {{(DIFF_W - LOG_W) {1'b0}}, num_log};
  wire signed [DIFF_W-1:0] den_diff = {{(DIFF_W - LOG_W) {1'b0}}, den_log};
  reg signed  [DIFF_W-1:0] s2_diff_reg;
  reg                      s2_low_reg;
  reg                      s2_high_reg;

  always @(posedge clk) begin
    s2_diff_reg <= num_diff - den_diff + OFFSET;
    s2_low_reg  <= s1_low_reg;
    s2_high_reg <= s1_high_reg;
  end

  // Scale to quarter dB, two product stages
  // The constant is split at bit 10, so that each stage holds one short sum.
  // The rounding half joins the lower part.
  reg signed [ UPPER_W-1:0] s3_upper_reg;
  // Only the bits above the rounding point are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [ LOWER_W-1:0] s3_lower_reg;
  wire       [ UPPER_W-1:0] s4_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [SCALED_W-1:0] s4_scaled_reg;
  reg                       s3_low_reg;
  reg                       s3_high_reg;
  reg                       s4_low_reg;
  reg                       s4_high_reg;

  assign s4_sum = s3_upper_reg + {
    {(UPPER_W - LOWER_W + SCALE_SPLIT) {s3_lower_reg[LOWER_W-1]}}, s3_lower_reg[LOWER_W-1:SCALE_SPLIT]
  };

  always @(posedge clk) begin
    s3_upper_reg <= s2_diff_reg * $signed({1'b0, DB_SCALE_UPPER});
    s3_lower_reg <= s2_diff_reg * $signed({1'b0, DB_SCALE_LOWER}) + $signed(ROUND_HALF);
    s3_low_reg <= s2_low_reg;
    s3_high_reg <= s2_high_reg;
    s4_scaled_reg <= s4_sum[UPPER_W-1:SCALE_SHIFT-SCALE_SPLIT];
    s4_low_reg <= s3_low_reg;
    s4_high_reg <= s3_high_reg;
  end

  // Round and clamp
  wire signed [SCALED_W-1:0] scaled = s4_scaled_reg;
  reg [7:0] qdb_reg;

  always @(posedge clk) begin
    if (s4_low_reg) begin
      qdb_reg <= 8'd0;
    end else if (s4_high_reg) begin
      qdb_reg <= QDB_MAX;
    end else if (scaled < 0) begin
      qdb_reg <= 8'd0;
    end else if (scaled > $signed({4'd0, QDB_MAX})) begin
      qdb_reg <= QDB_MAX;
    end else begin
      qdb_reg <= scaled[7:0];
    end
  end

  assign m_qdb = qdb_reg;

endmodule
