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

  wire [  SHIFT_W-1:0] input_shift;
  wire [  SHIFT_W-1:0] left_shift;

  // Stage 1: normalize to [1, 2)
  reg  [  VALUE_W-1:0] mantissa_reg;
  reg  [  SHIFT_W-1:0] shift1_reg;

  // Stage 2: seed lookup
  reg  [      X_W-1:0] x2_reg;
  reg  [   SEED_W-1:0] seed2_reg;
  reg  [  SHIFT_W-1:0] shift2_reg;

  // Stages 3 and 4: x times seed
  reg  [PRODUCT_W-1:0] product3_reg;
  reg  [   SEED_W-1:0] seed3_reg;
  reg  [  SHIFT_W-1:0] shift3_reg;
  reg  [      X_W-1:0] error4_reg;
  reg  [   SEED_W-1:0] seed4_reg;
  reg  [  SHIFT_W-1:0] shift4_reg;

  // Stages 5 and 6: Newton step and rounding
  reg  [PRODUCT_W-1:0] product5_reg;
  reg  [  SHIFT_W-1:0] shift5_reg;
  reg  [  RECIP_W-1:0] recip6_reg;
  reg  [  SHIFT_W-1:0] shift6_reg;

  wire [  RECIP_W+1:0] rounded;
  wire [PRODUCT_W-1:0] product5_next;
  wire [PRODUCT_W-1:0] product3_next;

  assign input_shift = leading_one(s_value);
  assign left_shift = 5'd23 - input_shift;
  assign product3_next = {{(PRODUCT_W - X_W) {1'b0}}, x2_reg} * {{(PRODUCT_W - SEED_W) {1'b0}}, seed2_reg};
  assign product5_next = {{(PRODUCT_W - X_W) {1'b0}}, error4_reg} * {{(PRODUCT_W - SEED_W) {1'b0}}, seed4_reg};
  assign rounded = {1'b0, product5_reg[PRODUCT_W-1:14]} + 1'b1;

  // Bits below the kept precision
  wire unused_low_bits;
  assign unused_low_bits = ^{mantissa_reg[4:0], product3_reg[11:0], product5_reg[13:0], rounded[0]};

  always @(posedge clk) begin
    mantissa_reg <= s_value << left_shift;
    shift1_reg   <= input_shift;

    x2_reg       <= mantissa_reg[VALUE_W-1:VALUE_W-X_W];
    seed2_reg    <= recip_seed(mantissa_reg[22:15]);
    shift2_reg   <= shift1_reg;

    product3_reg <= product3_next;
    seed3_reg    <= seed2_reg;
    shift3_reg   <= shift2_reg;

    // Take 2 - x * seed as a one's complement, which is 2^-30 low
    error4_reg   <= ~product3_reg[PRODUCT_W-1:12];
    seed4_reg    <= seed3_reg;
    shift4_reg   <= shift3_reg;

    product5_reg <= product5_next;
    shift5_reg   <= shift4_reg;

    // Round to Q1.15 and clamp at one
    if (rounded[RECIP_W+1:1] > {1'b0, RECIP_ONE}) begin
      recip6_reg <= RECIP_ONE;
    end else begin
      recip6_reg <= rounded[RECIP_W:1];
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
