// Statistics mean scan
`include "pvl_defs.vh"

module pvl_stats_scan #(
    parameter ACO_BUILD = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    input  wire                     start,
    output wire                     busy,
    output wire                     m_rd_valid,
    output wire [     `PVL_K_W-1:0] m_rd_k,
    input  wire                     s_rd_touched,
    input  wire [             28:0] s_rd_sum,
    input  wire [             15:0] s_rd_snr,
    input  wire [`PVL_SYMNUM_W-1:0] symbols,
    output wire                     mean_valid,
    output wire [             15:0] evm_mean,
    output wire [             15:0] snr_mean
);

  localparam integer SCAN_W = 10;
  localparam [SCAN_W-1:0] SCAN_END = 10'd512;
  localparam [3:0] SCAN_TAIL = 4'd12;
  localparam integer FLOAT_W = 29;
  localparam integer SNR_FIXED_W = 30;
  localparam integer SNR_HIGH_W = 23;
  localparam [4:0] SNR_POINT = 5'd13;

  reg scan_busy_reg;
  reg [SCAN_W-1:0] scan_k_reg;
  reg [3:0] scan_tail_reg;
  reg [2:1] scan_valid_reg;
  reg [2:1] scan_skip_reg;
  reg [FLOAT_W-1:0] error_total_reg;
  reg [15:0] snr_low_reg;
  reg [SNR_HIGH_W-1:0] snr_high_reg;
  reg snr_carry_reg;
  reg [9:0] scan_count_reg;
  wire scan_issue = scan_busy_reg && scan_k_reg != SCAN_END;

  // Register each read word
  // The mean fields settle one clock before the beat takes them, which
  // leaves room for this stage.
  reg scan_take_reg;
  reg [FLOAT_W-1:0] scan_sum_reg;
  reg [SNR_FIXED_W-1:0] snr_fixed_reg;
  wire scan_take = scan_take_reg;
  wire [SNR_FIXED_W-1:0] snr_fixed = snr_fixed_reg;
  wire [16:0] snr_low_sum = {1'b0, snr_low_reg} + {1'b0, snr_fixed[15:0]};

  // Add the error float
  wire [FLOAT_W-1:0] error_total_next;

  pvl_stats_fadd u_error_add (
      .s_a  (error_total_reg),
      .s_b  (scan_sum_reg),
      .m_sum(error_total_next)
  );

  // Turn the SNR float into 2^-6 units
  function [SNR_FIXED_W-1:0] snr_fixed_of;
    input [15:0] snr;
    reg [SNR_FIXED_W-1:0] significand;
    begin
      significand = {{(SNR_FIXED_W - `PVL_SNR_FRAC_W - 1) {1'b0}}, 1'b1, snr[`PVL_SNR_FRAC]};
      if (snr[`PVL_SNR_EXP] == 5'd0) snr_fixed_of = {SNR_FIXED_W{1'b0}};
      else if (snr[`PVL_SNR_EXP] >= SNR_POINT)
        snr_fixed_of = significand << (snr[`PVL_SNR_EXP] - SNR_POINT);
      else snr_fixed_of = significand >> (SNR_POINT - snr[`PVL_SNR_EXP]);
    end
  endfunction

  pvl_stats_mean u_mean (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_error_total(error_total_reg),
      .s_snr_total  ({snr_high_reg, snr_low_reg}),
      .s_count      (scan_count_reg),
      .s_symbols    (symbols),
      .m_evm_mean   (evm_mean),
      .m_snr_mean   (snr_mean)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_take_reg <= 1'b0;
    end else begin
      scan_take_reg <= scan_valid_reg[2] && s_rd_touched && !scan_skip_reg[2];
    end
  end

  always @(posedge clk) begin
    scan_sum_reg  <= s_rd_sum;
    snr_fixed_reg <= snr_fixed_of(s_rd_snr);
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      scan_busy_reg  <= 1'b0;
      scan_valid_reg <= 2'b00;
    end else begin
      scan_valid_reg <= {scan_valid_reg[1], scan_issue};
      if (start) begin
        scan_busy_reg <= 1'b1;
      end else if (scan_busy_reg && scan_tail_reg == SCAN_TAIL) begin
        scan_busy_reg <= 1'b0;
      end
    end
  end

  // Count the scanned entries
  always @(posedge clk) begin
    if (!rst_n || start) begin
      scan_count_reg <= 10'd0;
    end else if (scan_take) begin
      scan_count_reg <= scan_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    scan_skip_reg <= {scan_skip_reg[1], ACO_BUILD != 0 && !scan_k_reg[0]};
    if (start) begin
      scan_k_reg      <= {SCAN_W{1'b0}};
      scan_tail_reg   <= 4'd0;
      error_total_reg <= {FLOAT_W{1'b0}};
      snr_low_reg     <= 16'd0;
      snr_high_reg    <= {SNR_HIGH_W{1'b0}};
      snr_carry_reg   <= 1'b0;
    end else begin
      if (scan_issue) begin
        scan_k_reg <= scan_k_reg + 1'b1;
      end else begin
        scan_tail_reg <= scan_tail_reg + 1'b1;
      end

      // Add the SNR in two halves, the carry one clock later
      snr_carry_reg <= scan_take && snr_low_sum[16];
      snr_high_reg <= snr_high_reg + {{(SNR_HIGH_W - SNR_FIXED_W + 16) {1'b0}}, scan_take ? snr_fixed[SNR_FIXED_W-1:16] : 14'd0} +
          {{(SNR_HIGH_W - 1) {1'b0}}, snr_carry_reg};
      if (scan_take) begin
        error_total_reg <= error_total_next;
        snr_low_reg     <= snr_low_sum[15:0];
      end
    end
  end


  assign busy       = scan_busy_reg;
  assign m_rd_valid = scan_issue;
  assign m_rd_k     = scan_k_reg[`PVL_K_W-1:0];
  assign mean_valid = scan_busy_reg && scan_tail_reg == SCAN_TAIL;

endmodule
