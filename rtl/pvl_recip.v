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

  // Stages 5 and 6: Newton step, with the last sum of the product and the
  // rounding in stage 6
  localparam NEWTON_W = SEED_W + X_W;
  // Half an output step is bit 14 of the product
  localparam HALF_BIT = 14;
  localparam SUM_W = NEWTON_W - HALF_BIT + 1;

  reg  [  SHIFT_W-1:0] shift5_reg;
  reg  [  RECIP_W-1:0] recip6_reg;
  reg  [  SHIFT_W-1:0] shift6_reg;

  // Bits below the kept fields fall away.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] product3;
  wire [ NEWTON_W-1:0] newton_product;
  wire [    SUM_W-1:0] newton_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      X_W-1:0] error4;
  wire [    RECIP_W:0] rounded;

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

  // Multiply the error by the seed
  pvl_mult #(
      .A_W             (SEED_W),
      .B_W             (X_W),
      .SIGNED          (0),
      .STAGES          (2),
      .REGISTER_PRODUCT(0)
  ) u_newton (
      .clk    (clk),
      .a      (seed4_reg),
      .b      (error4),
      .product(newton_product)
  );

  // Add half an output step, which rounds the Q1.15 result
  assign newton_sum = {1'b0, newton_product[NEWTON_W-1:HALF_BIT]} + {{(SUM_W - 1) {1'b0}}, 1'b1};
  assign rounded = newton_sum[SUM_W-1:1];

  // Bits below the kept precision
  wire unused_low_bits;
  assign unused_low_bits = ^mantissa_reg[4:0];

  always @(posedge clk) begin
    mantissa_reg <= s_value << left_shift;
    shift1_reg   <= input_shift;

    x2_reg       <= mantissa_reg[VALUE_W-1:VALUE_W-X_W];
    seed2_reg    <= recip_seed(mantissa_reg[22:15]);
    shift2_reg   <= shift1_reg;

    seed3_reg    <= seed2_reg;
    shift3_reg   <= shift2_reg;

    seed4_reg    <= seed3_reg;
    shift4_reg   <= shift3_reg;

    shift5_reg   <= shift4_reg;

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
    if (!rst_n) begin
      for (stage = 0; stage < LATENCY; stage = stage + 1) begin
        tag_pipe_reg[stage] <= {TAG_W{1'b0}};
      end
    end else begin
      tag_pipe_reg[0] <= s_tag;
      for (stage = 1; stage < LATENCY; stage = stage + 1) begin
        tag_pipe_reg[stage] <= tag_pipe_reg[stage-1];
      end
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_recip = recip6_reg;
  assign m_shift = shift6_reg;
  assign m_tag   = tag_pipe_reg[LATENCY-1];

endmodule
