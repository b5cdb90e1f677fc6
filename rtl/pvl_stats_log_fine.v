// Interpolated logarithm of a statistics float
module pvl_stats_log_fine (
    input  wire        clk,
    input  wire [28:0] s_value,
    output wire [19:0] m_base,
    output wire [ 8:0] m_step
);

  localparam integer EXP_W = 6;
  localparam integer MANT_W = 23;
  localparam integer POS_W = 6;
  localparam integer INDEX_W = 6;
  localparam integer STEP_W = 9;
  localparam integer PRODUCT_W = STEP_W + INDEX_W;
  localparam [POS_W-1:0] TOP_BIT = 6'd22;

  `include "pvl_stats_log_table.vh"

  function [POS_W-1:0] leading_one;
    input [MANT_W-1:0] value;
    integer i;
    begin
      leading_one = {POS_W{1'b0}};
      for (i = 0; i < MANT_W; i = i + 1) begin
        if (value[i]) leading_one = i[POS_W-1:0];
      end
    end
  endfunction

  // Normalize the mantissa
  wire [  EXP_W-1:0] exponent = s_value[MANT_W+:EXP_W];
  wire [ MANT_W-1:0] mantissa = s_value[MANT_W-1:0];
  wire [  POS_W-1:0] one_position = leading_one(mantissa);
  // Only the twelve bits below the leading one are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ MANT_W-1:0] normal = mantissa << (TOP_BIT - one_position);
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [  POS_W-1:0] position_reg;
  reg  [INDEX_W-1:0] index_reg;
  reg  [INDEX_W-1:0] offset_reg;

  always @(posedge clk) begin
    position_reg <= exponent + one_position;
    index_reg    <= normal[MANT_W-2-:INDEX_W];
    offset_reg   <= normal[MANT_W-2-INDEX_W-:INDEX_W];
  end

  // Look up the segment and interpolate
  // The product keeps only the bits above 2^-6 of the step.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] step_product = log_step_entry(index_reg) * offset_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   POS_W+13:0] base_reg;
  reg  [   STEP_W-1:0] step_reg;

  always @(posedge clk) begin
    base_reg <= {position_reg, log_base_entry(index_reg)};
    step_reg <= step_product[PRODUCT_W-1:INDEX_W];
  end

  assign m_base = base_reg;
  assign m_step = step_reg;

endmodule
