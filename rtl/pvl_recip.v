// Pipelined reciprocal
`include "pvl_defs.vh"

module pvl_recip #(
    parameter TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    input  wire [     23:0] s_value,
    input  wire [TAG_W-1:0] s_tag,
    output wire             m_valid,
    output wire [     15:0] m_recip,
    output wire [      4:0] m_shift,
    output wire [TAG_W-1:0] m_tag
);

  localparam VALUE_W = 24;
  localparam SHIFT_W = 5;
  localparam X_W = 19;
  localparam SEED_W = 12;
  localparam PRODUCT_W = 31;
  localparam RECIP_W = 16;
  localparam LATENCY = `PVL_RECIP_LAT;
  localparam [RECIP_W-1:0] RECIP_ONE = 16'h8000;

  `include "pvl_recip_table.vh"

  // Find the leading one
  function automatic [SHIFT_W-1:0] leading_one;
    input [VALUE_W-1:0] value;
    integer bit_index;
    begin
      leading_one = {SHIFT_W{1'b0}};
      for (bit_index = 0; bit_index < VALUE_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_one = bit_index[SHIFT_W-1:0];
        end
      end
    end
  endfunction

  wire [SHIFT_W-1:0] input_shift;
  wire [SHIFT_W-1:0] left_shift;

  // Stage 1: normalize to [1, 2)
  reg  [VALUE_W-1:0] mantissa_reg;
  reg  [SHIFT_W-1:0] shift1_reg;

  // Stage 2: seed lookup
  reg  [    X_W-1:0] x2_reg;
  reg  [ SEED_W-1:0] seed2_reg;
  reg  [SHIFT_W-1:0] shift2_reg;

  // Stages 3 and 4: x times seed
  reg  [ SEED_W-1:0] seed3_reg;
  reg  [SHIFT_W-1:0] shift3_reg;
  reg  [ SEED_W-1:0] seed4_reg;
  reg  [SHIFT_W-1:0] shift4_reg;

  // Stages 5 and 6: Newton step, split at bit SPLIT_W of the error
  localparam SPLIT_W = 9;
  localparam HIGH_W = X_W - SPLIT_W;
  localparam LOW_PRODUCT_W = SEED_W + SPLIT_W;
  localparam HIGH_PRODUCT_W = SEED_W + HIGH_W;
  localparam SUM_W = HIGH_PRODUCT_W + 1;
  // Half an output step, which is bit 14 of the product
  localparam [SUM_W-1:0] ROUND_HALF = 1 << (14 - SPLIT_W);

  reg  [LOW_PRODUCT_W-SPLIT_W-1:0] low_top5_reg;
  reg  [       HIGH_PRODUCT_W-1:0] high_part5_reg;
  reg  [              SHIFT_W-1:0] shift5_reg;
  reg  [              RECIP_W-1:0] recip6_reg;
  reg  [              SHIFT_W-1:0] shift6_reg;

  // Bits below the kept fields fall away.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            PRODUCT_W-1:0] product3;
  wire [        LOW_PRODUCT_W-1:0] low_product5;
  wire [                SUM_W-1:0] newton_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                  X_W-1:0] error4;
  wire [                RECIP_W:0] rounded;

  assign input_shift = leading_one(s_value);
  assign left_shift  = 5'd23 - input_shift;

  pvl_mult #(
      .A_W   (X_W),
      .B_W   (SEED_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_x_seed (
      .clk    (clk),
      .a      (x2_reg),
      .b      (seed2_reg),
      .product(product3)
  );

  // Take 2 - x * seed as a one's complement, which is 2^-30 low
  assign error4 = ~product3[PRODUCT_W-1:12];

  // Multiply the error by the seed in two parts
  assign low_product5 = seed4_reg * error4[SPLIT_W-1:0];

  // Add the parts with half an output step, which rounds the Q1.15 result
  assign newton_sum = {1'b0, high_part5_reg} + {{(SUM_W - LOW_PRODUCT_W + SPLIT_W) {1'b0}}, low_top5_reg}
      + ROUND_HALF;
  assign rounded = newton_sum[SUM_W-1:15-SPLIT_W];

  // Bits below the kept precision
  wire unused_low_bits;
  assign unused_low_bits = ^mantissa_reg[4:0];

  always @(posedge clk) begin
    mantissa_reg   <= s_value << left_shift;
    shift1_reg     <= input_shift;

    x2_reg         <= mantissa_reg[VALUE_W-1:VALUE_W-X_W];
    seed2_reg      <= recip_seed(mantissa_reg[22:15]);
    shift2_reg     <= shift1_reg;

    seed3_reg      <= seed2_reg;
    shift3_reg     <= shift2_reg;

    seed4_reg      <= seed3_reg;
    shift4_reg     <= shift3_reg;

    low_top5_reg   <= low_product5[LOW_PRODUCT_W-1:SPLIT_W];
    high_part5_reg <= seed4_reg * error4[X_W-1:SPLIT_W];
    shift5_reg     <= shift4_reg;

    // Clamp at one
    if (rounded > {1'b0, RECIP_ONE}) begin
      recip6_reg <= RECIP_ONE;
    end else begin
      recip6_reg <= rounded[RECIP_W-1:0];
    end
    shift6_reg <= shift5_reg;
  end

  // Valid and tag delay line
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [  TAG_W-1:0] tag_pipe_reg   [0:LATENCY-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    tag_pipe_reg[0] <= s_tag;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      tag_pipe_reg[stage] <= tag_pipe_reg[stage-1];
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_recip = recip6_reg;
  assign m_shift = shift6_reg;
  assign m_tag   = tag_pipe_reg[LATENCY-1];

endmodule
