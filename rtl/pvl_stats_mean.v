// Report mean fields
module pvl_stats_mean (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [28:0] s_error_total,
    input  wire [38:0] s_snr_total,
    input  wire [ 9:0] s_count,
    input  wire [10:0] s_symbols,
    output wire [15:0] m_evm_mean,
    output wire [15:0] m_snr_mean
);

  localparam integer FLOAT_W = 29;
  localparam integer LOG_W = 14;
  localparam integer FINE_W = 21;
  localparam integer WIDE_W = 23;
  localparam integer ROUND_SHIFT = 6;
  localparam integer DIFF_W = 16;
  localparam integer SCALED_W = 12;
  localparam integer SCALE_SHIFT = 16;
  localparam integer SCALE_SPLIT = 10;
  localparam integer UPPER_W = DIFF_W + 2;
  localparam integer LOWER_W = DIFF_W + 5;
  localparam integer DEPTH = 7;
  // DB_SCALE = 3083 = 3 * 2^SCALE_SPLIT + 11
  localparam [1:0] DB_SCALE_UPPER = 2'd3;
  localparam [3:0] DB_SCALE_LOWER = 4'd11;
  localparam [LOWER_W-1:0] ROUND_HALF = 1 << (SCALE_SHIFT - 1);
  // 32 octaves of the error energy unit less the rounding half of the Q.8
  // step, in Q.14 log2 units
  localparam signed [WIDE_W-1:0] EVM_OFFSET = 23'sd524256;
  localparam signed [DIFF_W-1:0] SNR_OFFSET = 16'sd1536;
  localparam [15:0] MEAN_FLOOR = 16'h8000;

  // Logarithms of the error total, symbols and count
  wire [19:0] error_base;
  wire [ 8:0] error_step;
  wire [19:0] symbols_base;
  wire [ 8:0] symbols_step;
  wire [19:0] count_fine_base;
  wire [ 8:0] count_fine_step;

  pvl_stats_log_fine u_error_log (
      .clk    (clk),
      .s_value(s_error_total),
      .m_base (error_base),
      .m_step (error_step)
  );

  pvl_stats_log_fine u_symbols_log (
      .clk    (clk),
      .s_value({{(FLOAT_W - 11) {1'b0}}, s_symbols}),
      .m_base (symbols_base),
      .m_step (symbols_step)
  );

  pvl_stats_log_fine u_count_fine_log (
      .clk    (clk),
      .s_value({{(FLOAT_W - 10) {1'b0}}, s_count}),
      .m_base (count_fine_base),
      .m_step (count_fine_step)
  );

  // Logarithms of the SNR total and count
  wire [LOG_W-1:0] snr_log;
  wire [LOG_W-1:0] count_log;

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

  reg [DEPTH:1] empty_reg;
  reg [DEPTH:1] error_zero_reg;
  reg [DEPTH:1] snr_zero_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      empty_reg <= {DEPTH{1'b1}};
    end else begin
      empty_reg <= {empty_reg[DEPTH-1:1], s_count == 10'd0};
    end
  end

  always @(posedge clk) begin
    error_zero_reg <= {error_zero_reg[DEPTH-1:1], s_error_total == {FLOAT_W{1'b0}}};
    snr_zero_reg   <= {snr_zero_reg[DEPTH-1:1], s_snr_total == 39'd0};
  end

  // Join each fine logarithm
  reg [FINE_W-1:0] error_fine_reg;
  reg [FINE_W-1:0] symbols_fine_reg;
  reg [FINE_W-1:0] count_fine_reg;

  always @(posedge clk) begin
    error_fine_reg   <= {1'b0, error_base} + {12'd0, error_step};
    symbols_fine_reg <= {1'b0, symbols_base} + {12'd0, symbols_step};
    count_fine_reg   <= {1'b0, count_fine_base} + {12'd0, count_fine_step};
  end

  // Subtract the symbols, then the count, and round to Q.8
  reg         [FINE_W-1:0] count_delay_reg;
  wire signed [WIDE_W-1:0] error_term = {2'd0, error_fine_reg};
  wire signed [WIDE_W-1:0] symbols_term = {2'd0, symbols_fine_reg};
  wire signed [WIDE_W-1:0] count_term = {2'd0, count_delay_reg};
  reg signed  [WIDE_W-1:0] evm_partial_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WIDE_W-1:0] evm_wide = evm_partial_reg - count_term;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    evm_partial_reg <= error_term - symbols_term - EVM_OFFSET;
    count_delay_reg <= count_fine_reg;
  end

  // SNR difference in Q.8 log2 units, delayed to the EVM path
  wire signed [DIFF_W-1:0] snr_term = {{(DIFF_W - LOG_W) {1'b0}}, snr_log};
  wire signed [DIFF_W-1:0] snr_count_term = {{(DIFF_W - LOG_W) {1'b0}}, count_log};
  reg signed  [DIFF_W-1:0] snr_delay_reg   [1:3];
  integer d;

  always @(posedge clk) begin
    snr_delay_reg[1] <= snr_term - snr_count_term - SNR_OFFSET;
    for (d = 2; d <= 3; d = d + 1) begin
      snr_delay_reg[d] <= snr_delay_reg[d-1];
    end
  end

  reg signed [  DIFF_W-1:0] evm_diff_reg;
  reg signed [  DIFF_W-1:0] snr_diff_reg;
  reg signed [ UPPER_W-1:0] evm_upper_reg;
  reg signed [ UPPER_W-1:0] snr_upper_reg;
  // Only the bits above the rounding point are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [ LOWER_W-1:0] evm_lower_reg;
  reg signed [ LOWER_W-1:0] snr_lower_reg;
  wire       [ UPPER_W-1:0] evm_sum;
  wire       [ UPPER_W-1:0] snr_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [SCALED_W-1:0] evm_scaled_reg;
  reg signed [SCALED_W-1:0] snr_scaled_reg;
  reg        [        15:0] evm_mean_reg;
  reg        [        15:0] snr_mean_reg;

  // Scale to quarter dB in two stages, the constant split at bit 10
  assign evm_sum = evm_upper_reg + {
    {(UPPER_W - LOWER_W + SCALE_SPLIT) {evm_lower_reg[LOWER_W-1]}}, evm_lower_reg[LOWER_W-1:SCALE_SPLIT]
  };
  assign snr_sum = snr_upper_reg + {
    {(UPPER_W - LOWER_W + SCALE_SPLIT) {snr_lower_reg[LOWER_W-1]}}, snr_lower_reg[LOWER_W-1:SCALE_SPLIT]
  };

  always @(posedge clk) begin
    evm_diff_reg   <= evm_wide[ROUND_SHIFT+:DIFF_W];
    snr_diff_reg   <= snr_delay_reg[3];
    evm_upper_reg  <= evm_diff_reg * $signed({1'b0, DB_SCALE_UPPER});
    evm_lower_reg  <= evm_diff_reg * $signed({1'b0, DB_SCALE_LOWER}) + $signed(ROUND_HALF);
    snr_upper_reg  <= snr_diff_reg * $signed({1'b0, DB_SCALE_UPPER});
    snr_lower_reg  <= snr_diff_reg * $signed({1'b0, DB_SCALE_LOWER}) + $signed(ROUND_HALF);
    evm_scaled_reg <= evm_sum[UPPER_W-1:SCALE_SHIFT-SCALE_SPLIT];
    snr_scaled_reg <= snr_sum[UPPER_W-1:SCALE_SHIFT-SCALE_SPLIT];
  end

  // Empty and zero totals
  always @(posedge clk) begin
    if (empty_reg[DEPTH]) begin
      evm_mean_reg <= 16'd0;
      snr_mean_reg <= 16'd0;
    end else begin
      evm_mean_reg <= error_zero_reg[DEPTH] ? MEAN_FLOOR : {{(16 - SCALED_W) {evm_scaled_reg[SCALED_W-1]}}, evm_scaled_reg};
      snr_mean_reg <= snr_zero_reg[DEPTH] ? MEAN_FLOOR : {{(16 - SCALED_W) {snr_scaled_reg[SCALED_W-1]}}, snr_scaled_reg};
    end
  end

  assign m_evm_mean = evm_mean_reg;
  assign m_snr_mean = snr_mean_reg;

endmodule
