// Statistics float adder
module pvl_stats_fadd (
    input  wire [28:0] s_a,
    input  wire [28:0] s_b,
    output wire [28:0] m_sum
);

  localparam integer EXP_W = 6;
  localparam integer MANT_W = 23;

  wire [ EXP_W-1:0] exp_a = s_a[MANT_W+:EXP_W];
  wire [ EXP_W-1:0] exp_b = s_b[MANT_W+:EXP_W];
  wire [MANT_W-1:0] mant_a = s_a[MANT_W-1:0];
  wire [MANT_W-1:0] mant_b = s_b[MANT_W-1:0];

  // Align the smaller operand
  wire              a_larger = exp_a >= exp_b;
  wire [ EXP_W-1:0] exp_big = a_larger ? exp_a : exp_b;
  wire [MANT_W-1:0] mant_big = a_larger ? mant_a : mant_b;
  wire [MANT_W-1:0] mant_small = a_larger ? mant_b : mant_a;
  wire [ EXP_W-1:0] shift = a_larger ? exp_a - exp_b : exp_b - exp_a;
  wire [MANT_W-1:0] aligned = mant_small >> shift;

  // Add and renormalize by one place
  wire [  MANT_W:0] total = {1'b0, mant_big} + {1'b0, aligned};

  assign m_sum = total[MANT_W] ? {exp_big + 1'b1, total[MANT_W:1]} : {exp_big, total[MANT_W-1:0]};

endmodule
