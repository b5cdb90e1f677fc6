// DC-bias removal
`include "pvl_defs.vh"

module pvl_dc_bias (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    // Only the BIAS field of the configuration is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `PVL_CFG_W-1:0] cfg_new,
    input  wire [   `PVL_CFG_W-1:0] cfg_old,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     cfg_epoch,
    input  wire                     s_valid,
    input  wire [`PVL_SAMPLE_W-1:0] s_sample,
    input  wire                     s_first,
    input  wire                     s_last,
    input  wire [  `PVL_STAG_W-1:0] s_tag,
    output reg                      m_valid,
    output reg  [`PVL_SAMPLE_W-1:0] m_sample,
    output reg                      m_first,
    output reg                      m_last,
    output reg  [  `PVL_STAG_W-1:0] m_tag,
    output reg                      mv_valid,
    output reg  [             15:0] mv_mean,
    output reg  [             31:0] mv_var,
    output reg  [  `PVL_STAG_W-1:0] mv_tag
);

  localparam SAMPLE_W = `PVL_SAMPLE_W;
  localparam TAG_W = `PVL_STAG_W;
  localparam SUM_LO_W = 13;
  localparam SUM_HI_W = 13;
  localparam SQ_W = 31;
  localparam SQ_LO_W = 21;
  localparam SQ_HI_W = 20;
  localparam VAR_LO_W = 16;
  localparam VAR_HI_W = 15;
  localparam [SAMPLE_W-1:0] SAMPLE_MAX = 16'h7FFF;
  localparam [SAMPLE_W-1:0] SAMPLE_MIN = 16'h8000;

  // Input register
  reg                    valid1_reg;
  reg  [   SAMPLE_W-1:0] sample1_reg;
  reg                    first1_reg;
  reg                    last1_reg;
  reg  [      TAG_W-1:0] tag1_reg;

  // Bias selection stage
  reg                    valid2_reg;
  reg  [   SAMPLE_W-1:0] sample2_reg;
  reg                    first2_reg;
  reg                    last2_reg;
  reg  [      TAG_W-1:0] tag2_reg;
  reg                    use_bias2_reg;
  reg                    pass2_reg;
  reg  [   SAMPLE_W-1:0] bias2_reg;

  // Subtraction stage
  reg                    valid3_reg;
  reg  [   SAMPLE_W-1:0] sample3_reg;
  reg                    first3_reg;
  reg                    last3_reg;
  reg  [      TAG_W-1:0] tag3_reg;
  reg                    use_bias3_reg;
  reg                    pass3_reg;
  reg  [   SAMPLE_W-1:0] bias3_reg;

  wire [`PVL_TYPE_W-1:0] type1;
  wire [   SAMPLE_W-1:0] bias1;
  wire                   epoch1;

  assign type1  = tag1_reg[`PVL_STAG_TYPE];
  assign epoch1 = tag1_reg[`PVL_STAG_EPOCH];
  assign bias1  = (epoch1 == cfg_epoch) ? cfg_new[`PVL_CFG_BIAS] : cfg_old[`PVL_CFG_BIAS];

  // Register inputs
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
      valid3_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
      valid2_reg <= valid1_reg;
      valid3_reg <= valid2_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first1_reg <= 1'b0;
      last1_reg  <= 1'b0;
      tag1_reg   <= {`PVL_STAG_W{1'b0}};
      first2_reg <= 1'b0;
      last2_reg  <= 1'b0;
      tag2_reg   <= {`PVL_STAG_W{1'b0}};
      first3_reg <= 1'b0;
      last3_reg  <= 1'b0;
      tag3_reg   <= {`PVL_STAG_W{1'b0}};
    end else begin
      first1_reg <= s_first;
      last1_reg  <= s_last;
      tag1_reg   <= s_tag;
      first2_reg <= first1_reg;
      last2_reg  <= last1_reg;
      tag2_reg   <= tag1_reg;
      first3_reg <= first2_reg;
      last3_reg  <= last2_reg;
      tag3_reg   <= tag2_reg;
    end
  end

  always @(posedge clk) begin
    sample1_reg   <= s_sample;

    sample2_reg   <= sample1_reg;
    use_bias2_reg <= (type1 == `PVL_TYPE_TRAIN1);
    pass2_reg     <= (type1 == `PVL_TYPE_FLUSH);
    bias2_reg     <= bias1;

    sample3_reg   <= sample2_reg;
    use_bias3_reg <= use_bias2_reg;
    pass3_reg     <= pass2_reg;
    bias3_reg     <= bias2_reg;
  end

  // Window sum of x in two registered halves
  reg  [SUM_LO_W-1:0] sum_lo_reg;
  reg                 sum_carry_reg;
  reg  [SUM_HI_W-1:0] sum_hi_reg;
  wire [  SUM_LO_W:0] sum_lo_next;
  wire [SUM_HI_W-1:0] sum_hi_next;
  wire [SUM_HI_W-1:0] sample1_hi;

  assign sample1_hi = {
    {(SUM_HI_W - 3) {sample1_reg[SAMPLE_W-1]}}, sample1_reg[SAMPLE_W-1:SUM_LO_W]
  };
  assign sum_lo_next = (first1_reg ? {(SUM_LO_W + 1) {1'b0}} : {1'b0, sum_lo_reg})
      + {1'b0, sample1_reg[SUM_LO_W-1:0]};
  assign sum_hi_next = (first1_reg ? {SUM_HI_W{1'b0}} : sum_hi_reg + {{(SUM_HI_W - 1) {1'b0}}, sum_carry_reg})
      + sample1_hi;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_lo_reg    <= {SUM_LO_W{1'b0}};
      sum_carry_reg <= 1'b0;
      sum_hi_reg    <= {SUM_HI_W{1'b0}};
    end else if (valid1_reg) begin
      sum_lo_reg    <= sum_lo_next[SUM_LO_W-1:0];
      sum_carry_reg <= sum_lo_next[SUM_LO_W];
      sum_hi_reg    <= sum_hi_next;
    end
  end

  // Square of x, two product stages
  // The square is taken of the magnitude, held in its own register, so the
  // sign of the sample does not extend into every partial product and the
  // sample register keeps a small load.
  reg  [  SAMPLE_W-1:0] magnitude1_reg;
  wire [      SQ_W-1:0] square3;
  // The square of a 16-bit value never sets bit 31
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*SAMPLE_W-1:0] square;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    magnitude1_reg <= s_sample[SAMPLE_W-1] ? -s_sample : s_sample;
  end

  pvl_mult #(
      .A_W   (SAMPLE_W),
      .B_W   (SAMPLE_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_square (
      .clk    (clk),
      .a      (magnitude1_reg),
      .b      (magnitude1_reg),
      .product(square)
  );

  assign square3 = square[SQ_W-1:0];

  // Window sum of x^2 in two registered halves
  reg  [SQ_LO_W-1:0] square_lo_reg;
  reg                square_carry_reg;
  reg  [SQ_HI_W-1:0] square_hi_reg;
  wire [  SQ_LO_W:0] square_lo_next;
  wire [SQ_HI_W-1:0] square_hi_next;

  assign square_lo_next = (first3_reg ? {(SQ_LO_W + 1) {1'b0}} : {1'b0, square_lo_reg})
      + {1'b0, square3[SQ_LO_W-1:0]};
  assign square_hi_next = (first3_reg ? {SQ_HI_W{1'b0}}
      : square_hi_reg + {{(SQ_HI_W - 1) {1'b0}}, square_carry_reg})
      + {{(SQ_HI_W - (SQ_W - SQ_LO_W)) {1'b0}}, square3[SQ_W-1:SQ_LO_W]};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      square_lo_reg    <= {SQ_LO_W{1'b0}};
      square_carry_reg <= 1'b0;
      square_hi_reg    <= {SQ_HI_W{1'b0}};
    end else if (valid3_reg) begin
      square_lo_reg    <= square_lo_next[SQ_LO_W-1:0];
      square_carry_reg <= square_lo_next[SQ_LO_W];
      square_hi_reg    <= square_hi_next;
    end
  end

  // End of body markers
  reg             done2_reg;
  reg             done3_reg;
  reg             done4_reg;
  reg             done5_reg;
  reg             done6_reg;
  reg             done7_reg;
  reg             done8_reg;
  reg [TAG_W-1:0] done_tag_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      done2_reg <= 1'b0;
      done3_reg <= 1'b0;
      done4_reg <= 1'b0;
      done5_reg <= 1'b0;
      done6_reg <= 1'b0;
      done7_reg <= 1'b0;
      done8_reg <= 1'b0;
    end else begin
      done2_reg <= valid1_reg && last1_reg && (type1 != `PVL_TYPE_FLUSH);
      done3_reg <= done2_reg;
      done4_reg <= done3_reg;
      done5_reg <= done4_reg;
      done6_reg <= done5_reg;
      done7_reg <= done6_reg;
      done8_reg <= done7_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_tag_reg <= {`PVL_STAG_W{1'b0}};
    end else if (valid1_reg && last1_reg) begin
      done_tag_reg <= tag1_reg;
    end
  end

  // Close the sum of x and round the mean
  reg [SUM_LO_W-10:0] total_lo_reg;
  reg [SUM_HI_W-1:0] total_hi_reg;
  reg [SAMPLE_W-1:0] mean_reg;
  wire [SAMPLE_W:0] total_high;

  assign total_high = {total_hi_reg, total_lo_reg};

  always @(posedge clk) begin
    if (done2_reg) begin
      total_lo_reg <= sum_lo_reg[SUM_LO_W-1:9];
      total_hi_reg <= sum_hi_reg + {{(SUM_HI_W - 1) {1'b0}}, sum_carry_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      mean_reg <= {SAMPLE_W{1'b0}};
    end else if (done3_reg) begin
      mean_reg <= total_high[SAMPLE_W:1] + {{(SAMPLE_W - 1) {1'b0}}, total_high[0]};
    end
  end

  // Close the sum of x^2 and round it
  reg [SQ_LO_W-1:0] square_total_lo_reg;
  reg [SQ_HI_W-1:0] square_total_hi_reg;
  reg [  SQ_LO_W:0] square_round_lo_reg;
  reg [SQ_HI_W-1:0] square_round_hi_reg;
  reg [       30:0] power_reg;

  always @(posedge clk) begin
    if (done4_reg) begin
      square_total_lo_reg <= square_lo_reg;
      square_total_hi_reg <= square_hi_reg + {{(SQ_HI_W - 1) {1'b0}}, square_carry_reg};
    end
    if (done5_reg) begin
      square_round_lo_reg <= {1'b0, square_total_lo_reg} + 22'd512;
      square_round_hi_reg <= square_total_hi_reg;
    end
    if (done6_reg) begin
      power_reg <= {
        square_round_hi_reg + {{(SQ_HI_W - 1) {1'b0}}, square_round_lo_reg[SQ_LO_W]},
        square_round_lo_reg[SQ_LO_W-1:10]
      };
    end
  end

  // Square of the mean, two product stages
  // The square is taken of the magnitude one clock after the mean, which
  // still leaves it ready a clock before the subtraction uses it.
  reg  [SAMPLE_W-1:0] mean_magnitude_reg;
  wire [        30:0] mean_square6;
  // The square of a 16-bit value never sets bit 31
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        31:0] mean_square;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    mean_magnitude_reg <= mean_reg[SAMPLE_W-1] ? -mean_reg : mean_reg;
  end

  pvl_mult #(
      .A_W   (SAMPLE_W),
      .B_W   (SAMPLE_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_mean_square (
      .clk    (clk),
      .a      (mean_magnitude_reg),
      .b      (mean_magnitude_reg),
      .product(mean_square)
  );

  assign mean_square6 = mean_square[30:0];

  // Subtract in two registered halves and clamp at zero
  reg  [  VAR_LO_W:0] var_lo_reg;
  reg  [VAR_HI_W-1:0] power_hi_reg;
  reg  [VAR_HI_W-1:0] mean_square_hi_reg;
  wire [  VAR_HI_W:0] var_hi;

  always @(posedge clk) begin
    if (done7_reg) begin
      var_lo_reg <= {1'b0, power_reg[VAR_LO_W-1:0]} - {1'b0, mean_square6[VAR_LO_W-1:0]};
      power_hi_reg <= power_reg[30:VAR_LO_W];
      mean_square_hi_reg <= mean_square6[30:VAR_LO_W];
    end
  end

  assign var_hi = {1'b0, power_hi_reg} - {1'b0, mean_square_hi_reg}
      - {{VAR_HI_W{1'b0}}, var_lo_reg[VAR_LO_W]};

  // Report the window statistics
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      mv_valid <= 1'b0;
    end else begin
      mv_valid <= done8_reg;
    end
  end

  always @(posedge clk) begin
    if (done8_reg) begin
      mv_mean <= mean_reg;
      mv_var  <= var_hi[VAR_HI_W] ? 32'd0 : {1'b0, var_hi[VAR_HI_W-1:0], var_lo_reg[VAR_LO_W-1:0]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mv_tag <= {`PVL_STAG_W{1'b0}};
    end else if (done8_reg) begin
      mv_tag <= done_tag_reg;
    end
  end

  // Center the sample
  wire [SAMPLE_W-1:0] subtrahend;
  wire [  SAMPLE_W:0] difference;

  assign subtrahend = pass3_reg ? {SAMPLE_W{1'b0}} : (use_bias3_reg ? bias3_reg : mean_reg);
  assign difference = {sample3_reg[SAMPLE_W-1], sample3_reg} - {subtrahend[SAMPLE_W-1], subtrahend};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_valid <= 1'b0;
      m_first <= 1'b0;
      m_last  <= 1'b0;
    end else begin
      m_valid <= valid3_reg;
      m_first <= valid3_reg && first3_reg;
      m_last  <= valid3_reg && last3_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_tag <= {`PVL_STAG_W{1'b0}};
    end else begin
      m_tag <= tag3_reg;
    end
  end

  always @(posedge clk) begin
    case (difference[SAMPLE_W:SAMPLE_W-1])
      2'b01:   m_sample <= SAMPLE_MAX;
      2'b10:   m_sample <= SAMPLE_MIN;
      default: m_sample <= difference[SAMPLE_W-1:0];
    endcase
  end

endmodule
