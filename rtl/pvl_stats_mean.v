// Report mean fields
module pvl_stats_mean (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [32:0] s_error_total,
    input  wire [38:0] s_snr_total,
    input  wire [ 9:0] s_count,
    input  wire [10:0] s_symbols,
    output wire [15:0] m_evm_mean,
    output wire [15:0] m_snr_mean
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
  localparam signed [DIFF_W-1:0] EVM_OFFSET = 16'sd3072;
  localparam signed [DIFF_W-1:0] SNR_OFFSET = 16'sd1536;
  localparam [15:0] MEAN_FLOOR = 16'h8000;

  // Logarithms of the totals
  wire [LOG_W-1:0] error_log;
  wire [LOG_W-1:0] snr_log;
  wire [LOG_W-1:0] count_log;
  wire [LOG_W-1:0] symbols_log;

  pvl_stats_log #(
      .VALUE_W(33)
  ) u_error_log (
      .clk    (clk),
      .s_value(s_error_total),
      .m_log  (error_log)
  );

  pvl_stats_log #(
      .VALUE_W(39)
  ) u_snr_log (
      .clk    (clk),
      .s_value(s_snr_total),
      .m_log  (snr_log)
  );

  pvl_stats_log #(
      .VALUE_W(10)
  ) u_count_log (
      .clk    (clk),
      .s_value(s_count),
      .m_log  (count_log)
  );

  pvl_stats_log #(
      .VALUE_W(11)
  ) u_symbols_log (
      .clk    (clk),
      .s_value(s_symbols),
      .m_log  (symbols_log)
  );

  reg [4:1] empty_reg;
  reg [4:1] error_zero_reg;
  reg [4:1] snr_zero_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      empty_reg <= 4'b1111;
    end else begin
      empty_reg <= {empty_reg[3:1], s_count == 10'd0};
    end
  end

  always @(posedge clk) begin
    error_zero_reg <= {error_zero_reg[3:1], s_error_total == 33'd0};
    snr_zero_reg   <= {snr_zero_reg[3:1], s_snr_total == 39'd0};
  end

  // Differences in Q.8 log2 units
  wire signed [  DIFF_W-1:0] error_term = {{(DIFF_W - LOG_W) {1'b0}}, error_log};
  wire signed [  DIFF_W-1:0] snr_term = {{(DIFF_W - LOG_W) {1'b0}}, snr_log};
  wire signed [  DIFF_W-1:0] count_term = {{(DIFF_W - LOG_W) {1'b0}}, count_log};
  wire signed [  DIFF_W-1:0] symbols_term = {{(DIFF_W - LOG_W) {1'b0}}, symbols_log};

  reg signed  [  DIFF_W-1:0] evm_diff_reg;
  reg signed  [  DIFF_W-1:0] snr_diff_reg;
  reg signed  [ UPPER_W-1:0] evm_upper_reg;
  reg signed  [ UPPER_W-1:0] snr_upper_reg;
  // Only the bits above the rounding point are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [ LOWER_W-1:0] evm_lower_reg;
  reg signed  [ LOWER_W-1:0] snr_lower_reg;
  wire        [ UPPER_W-1:0] evm_sum;
  wire        [ UPPER_W-1:0] snr_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [SCALED_W-1:0] evm_scaled_reg;
  reg signed  [SCALED_W-1:0] snr_scaled_reg;
  reg         [        15:0] evm_mean_reg;
  reg         [        15:0] snr_mean_reg;

  // Scale to quarter dB in two stages, the constant split at bit 10
  assign evm_sum = evm_upper_reg + {
    {(UPPER_W - LOWER_W + SCALE_SPLIT) {evm_lower_reg[LOWER_W-1]}}, evm_lower_reg[LOWER_W-1:SCALE_SPLIT]
  };
  assign snr_sum = snr_upper_reg + {
    {(UPPER_W - LOWER_W + SCALE_SPLIT) {snr_lower_reg[LOWER_W-1]}}, snr_lower_reg[LOWER_W-1:SCALE_SPLIT]
  };

  always @(posedge clk) begin
    evm_diff_reg   <= error_term - symbols_term - count_term - EVM_OFFSET;
    snr_diff_reg   <= snr_term - count_term - SNR_OFFSET;
    evm_upper_reg  <= evm_diff_reg * $signed({1'b0, DB_SCALE_UPPER});
    evm_lower_reg  <= evm_diff_reg * $signed({1'b0, DB_SCALE_LOWER}) + $signed(ROUND_HALF);
    snr_upper_reg  <= snr_diff_reg * $signed({1'b0, DB_SCALE_UPPER});
    snr_lower_reg  <= snr_diff_reg * $signed({1'b0, DB_SCALE_LOWER}) + $signed(ROUND_HALF);
    evm_scaled_reg <= evm_sum[UPPER_W-1:SCALE_SHIFT-SCALE_SPLIT];
    snr_scaled_reg <= snr_sum[UPPER_W-1:SCALE_SHIFT-SCALE_SPLIT];
  end

  // Empty and zero totals
  always @(posedge clk) begin
    if (empty_reg[4]) begin
      evm_mean_reg <= 16'd0;
      snr_mean_reg <= 16'd0;
    end else begin
      evm_mean_reg <= error_zero_reg[4] ? MEAN_FLOOR : {{(16 - SCALED_W) {evm_scaled_reg[SCALED_W-1]}}, evm_scaled_reg};
      snr_mean_reg <= snr_zero_reg[4] ? MEAN_FLOOR : {{(16 - SCALED_W) {snr_scaled_reg[SCALED_W-1]}}, snr_scaled_reg};
    end
  end

  assign m_evm_mean = evm_mean_reg;
  assign m_snr_mean = snr_mean_reg;

endmodule
