// Report mean fields
module pvl_stats_mean (
    input  wire        clk,
    input  wire [32:0] s_error_total,
    input  wire [38:0] s_snr_total,
    input  wire [ 9:0] s_count,
    input  wire [10:0] s_symbols,
    output wire [15:0] m_evm_mean,
    output wire [15:0] m_snr_mean
);

  localparam integer LOG_W = 14;
  localparam integer DIFF_W = 16;
  localparam integer PRODUCT_W = 28;
  localparam integer SCALED_W = 12;
  localparam integer SCALE_SHIFT = 16;
  localparam [11:0] DB_SCALE = 12'd3083;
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
    empty_reg      <= {empty_reg[3:1], s_count == 10'd0};
    error_zero_reg <= {error_zero_reg[3:1], s_error_total == 33'd0};
    snr_zero_reg   <= {snr_zero_reg[3:1], s_snr_total == 39'd0};
  end

  // Differences in Q.8 log2 units
  wire signed [   DIFF_W-1:0] error_term = {{(DIFF_W - LOG_W) {1'b0}}, error_log};
  wire signed [   DIFF_W-1:0] snr_term = {{(DIFF_W - LOG_W) {1'b0}}, snr_log};
  wire signed [   DIFF_W-1:0] count_term = {{(DIFF_W - LOG_W) {1'b0}}, count_log};
  wire signed [   DIFF_W-1:0] symbols_term = {{(DIFF_W - LOG_W) {1'b0}}, symbols_log};

  reg signed  [   DIFF_W-1:0] evm_diff_reg;
  reg signed  [   DIFF_W-1:0] snr_diff_reg;
  reg signed  [PRODUCT_W-1:0] evm_product_reg;
  reg signed  [PRODUCT_W-1:0] snr_product_reg;
  reg signed  [ SCALED_W-1:0] evm_scaled_reg;
  reg signed  [ SCALED_W-1:0] snr_scaled_reg;
  reg         [         15:0] evm_mean_reg;
  reg         [         15:0] snr_mean_reg;

  always @(posedge clk) begin
    evm_diff_reg <= error_term - symbols_term - count_term - EVM_OFFSET;
    snr_diff_reg <= snr_term - count_term - SNR_OFFSET;
    evm_product_reg <= evm_diff_reg * $signed({1'b0, DB_SCALE});
    snr_product_reg <= snr_diff_reg * $signed({1'b0, DB_SCALE});
    evm_scaled_reg  <= evm_product_reg[PRODUCT_W-1:SCALE_SHIFT] +
        {{(SCALED_W - 1) {1'b0}}, evm_product_reg[SCALE_SHIFT-1]};
    snr_scaled_reg <= snr_product_reg[PRODUCT_W-1:SCALE_SHIFT] +
        {{(SCALED_W - 1) {1'b0}}, snr_product_reg[SCALE_SHIFT-1]};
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
