// Detection training cross-correlation
`include "pvl_defs.vh"

module pvl_detect_xcorr #(
    parameter ACO_BUILD = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         flush,
    // Shared buses of which this unit reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [`PVL_CFG_W-1:0] cfg_new,
    input  wire        [`PVL_CFG_W-1:0] cfg_old,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         cfg_epoch,
    input  wire                         s_valid,
    input  wire signed [           7:0] s_sample,
    input  wire                         s_epoch,
    output wire                         m_valid,
    output wire                         m_mark,
    output wire        [          13:0] m_magnitude
);

  `include "pvl_detect_signs.vh"

  localparam integer LATENCY = 10;
  localparam integer PATTERN_LEN = 128;
  localparam integer GROUPS1 = 32;
  localparam integer GROUPS2 = 8;
  localparam integer GROUPS3 = 2;
  localparam integer ENERGY_W = 21;
  localparam integer MAG_W = 14;
  localparam [PATTERN_LEN-1:0] SIGNS = ACO_BUILD ? DETECT_SIGNS_ACO : DETECT_SIGNS_DCO;

  integer k;
  integer t;

  // Stage valid and epoch
  reg [LATENCY:1] valid_reg;
  reg [5:1] epoch_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-1:1], s_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 5'd0;
    end else begin
      epoch_reg <= {epoch_reg[4:1], s_epoch};
    end
  end

  // Sample history, newest first
  reg signed [7:0] history_reg[0:PATTERN_LEN];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (k = 0; k <= PATTERN_LEN; k = k + 1) begin
        history_reg[k] <= 8'sd0;
      end
    end else if (s_valid) begin
      history_reg[0] <= s_sample;
      for (k = 1; k <= PATTERN_LEN; k = k + 1) begin
        history_reg[k] <= history_reg[k-1];
      end
    end
  end

  // Signed terms in groups of four
  reg signed [9:0] group1_reg [0:GROUPS1-1];
  reg signed [9:0] group1_next[0:GROUPS1-1];
  reg signed [7:0] term;

  always @(*) begin
    for (k = 0; k < GROUPS1; k = k + 1) begin
      group1_next[k] = 10'sd0;
      for (t = 4 * k; t < 4 * k + 4; t = t + 1) begin
        term = SIGNS[t] ? history_reg[PATTERN_LEN-1-t] : -history_reg[PATTERN_LEN-1-t];
        group1_next[k] = group1_next[k] + {{2{term[7]}}, term};
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < GROUPS1; k = k + 1) begin
      group1_reg[k] <= group1_next[k];
    end
  end

  // Adder tree
  reg signed [11:0] group2_reg[0:GROUPS2-1];
  reg signed [13:0] group3_reg[0:GROUPS3-1];
  reg signed [14:0] correlation_reg;

  always @(posedge clk) begin
    for (k = 0; k < GROUPS2; k = k + 1) begin
      group2_reg[k] <= {{2{group1_reg[4*k][9]}}, group1_reg[4*k]} +
          {{2{group1_reg[4*k+1][9]}}, group1_reg[4*k+1]} +
          {{2{group1_reg[4*k+2][9]}}, group1_reg[4*k+2]} +
          {{2{group1_reg[4*k+3][9]}}, group1_reg[4*k+3]};
    end
    for (k = 0; k < GROUPS3; k = k + 1) begin
      group3_reg[k] <= {{2{group2_reg[4*k][11]}}, group2_reg[4*k]} +
          {{2{group2_reg[4*k+1][11]}}, group2_reg[4*k+1]} +
          {{2{group2_reg[4*k+2][11]}}, group2_reg[4*k+2]} +
          {{2{group2_reg[4*k+3][11]}}, group2_reg[4*k+3]};
    end
    correlation_reg <= {group3_reg[0][13], group3_reg[0]} + {group3_reg[1][13], group3_reg[1]};
  end

  // Window energy
  reg signed [15:0] square_new_reg;
  reg signed [15:0] square_old_reg;
  reg signed [16:0] square_delta_reg;
  reg [ENERGY_W-1:0] energy_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ENERGY_W-1:0] energy_hold_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    square_new_reg <= history_reg[0] * history_reg[0];
    square_old_reg <= history_reg[PATTERN_LEN] * history_reg[PATTERN_LEN];
    square_delta_reg <= {square_new_reg[15], square_new_reg} - {square_old_reg[15], square_old_reg};
    energy_hold_reg <= energy_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      energy_reg <= {ENERGY_W{1'b0}};
    end else if (valid_reg[3]) begin
      energy_reg <= energy_reg + {{(ENERGY_W - 17) {square_delta_reg[16]}}, square_delta_reg};
    end
  end

  // Magnitude and scaled energy
  reg [MAG_W-1:0] magnitude_reg[6:10];
  reg [15:0] energy_scaled_reg;
  reg energy_zero6_reg;
  reg [9:6] positive_reg;
  // The magnitude is at most 128 x 127, so it fits 14 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] correlation_abs = correlation_reg[14] ? -correlation_reg : correlation_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    magnitude_reg[6]  <= correlation_abs[MAG_W-1:0];
    positive_reg      <= {positive_reg[8:6], !correlation_reg[14] && correlation_reg != 15'sd0};
    energy_scaled_reg <= energy_hold_reg[ENERGY_W-1:5];
    for (k = 7; k <= 10; k = k + 1) begin
      magnitude_reg[k] <= magnitude_reg[k-1];
    end
  end

  // Square and scale, two stages
  reg [15:0] level_reg;

  always @(posedge clk) begin
    level_reg <= (epoch_reg[5] == cfg_epoch) ? cfg_new[`PVL_CFG_XCORR_THRESH] : cfg_old[`PVL_CFG_XCORR_THRESH];
  end
  wire [2*MAG_W-1:0] mag_square;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] limit;
  /* verilator lint_on UNUSEDSIGNAL */
  reg energy_zero7_reg;
  reg energy_zero8_reg;
  reg energy_zero9_reg;

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(0),
      .STAGES(2)
  ) u_limit (
      .clk    (clk),
      .a      (energy_scaled_reg),
      .b      (level_reg),
      .product(limit)
  );

  pvl_mult #(
      .A_W   (MAG_W),
      .B_W   (MAG_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_mag_square (
      .clk    (clk),
      .a      (magnitude_reg[6]),
      .b      (magnitude_reg[6]),
      .product(mag_square)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      energy_zero6_reg <= 1'b0;
      energy_zero7_reg <= 1'b0;
      energy_zero8_reg <= 1'b0;
      energy_zero9_reg <= 1'b0;
    end else begin
      energy_zero6_reg <= (energy_hold_reg[ENERGY_W-1:5] == 16'd0);
      energy_zero7_reg <= energy_zero6_reg;
      energy_zero8_reg <= energy_zero7_reg;
      energy_zero9_reg <= energy_zero8_reg;
    end
  end

  // Compare in two halves
  wire [2*MAG_W-1:0] limit_shifted = limit[31:4];
  reg above_high_reg;
  reg equal_high_reg;
  reg above_low_reg;
  reg mark_reg;

  always @(posedge clk) begin
    above_high_reg <= mag_square[2*MAG_W-1:MAG_W] > limit_shifted[2*MAG_W-1:MAG_W];
    equal_high_reg <= mag_square[2*MAG_W-1:MAG_W] == limit_shifted[2*MAG_W-1:MAG_W];
    above_low_reg <= mag_square[MAG_W-1:0] >= limit_shifted[MAG_W-1:0];
    mark_reg       <= !energy_zero9_reg && positive_reg[9] && (above_high_reg || (equal_high_reg && above_low_reg));
  end

  assign m_valid     = valid_reg[LATENCY];
  assign m_mark      = mark_reg;
  assign m_magnitude = magnitude_reg[LATENCY];

endmodule
