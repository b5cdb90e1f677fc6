// Equalizer clip arithmetic
`include "pvl_defs.vh"

module pvl_eq_clip_arith (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [27:0] mul_a,
    input  wire [17:0] mul_b,
    input  wire [47:0] add_a,
    input  wire [47:0] add_b,
    input  wire        add_subtract,
    input  wire [23:0] recip_in,
    output wire [45:0] product,
    output wire [47:0] add_result,
    output wire [15:0] recip,
    output wire [ 4:0] recip_shift
);

  reg  [24:0] add_low_reg;
  reg  [23:0] add_high_a_reg;
  reg  [23:0] add_high_b_reg;
  reg         subtract_reg;
  reg  [47:0] add_result_reg;
  wire [47:0] add_sum;
  // The engine waits a fixed time for each result.
  // verilator lint_off UNUSEDSIGNAL
  wire        recip_valid;
  wire        recip_tag;
  // verilator lint_on UNUSEDSIGNAL

  pvl_mult #(
      .A_W   (28),
      .B_W   (18),
      .SIGNED(0),
      .STAGES(3)
  ) u_mult (
      .clk    (clk),
      .a      (mul_a),
      .b      (mul_b),
      .product(product)
  );

  pvl_recip #(
      .TAG_W(1)
  ) u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(1'b1),
      .s_value(recip_in),
      .s_tag  (1'b0),
      .m_valid(recip_valid),
      .m_recip(recip),
      .m_shift(recip_shift),
      .m_tag  (recip_tag)
  );

  // Add or subtract in two 24-bit halves
  // A difference is formed as ~(~a + b), so the low half takes no carry-in
  // and its chain stays at 24 bits.
  wire [47:0] add_a_sense = add_subtract ? ~add_a : add_a;

  always @(posedge clk) begin
    add_low_reg <= {1'b0, add_a_sense[23:0]} + {1'b0, add_b[23:0]};
    add_high_a_reg <= add_a_sense[47:24];
    add_high_b_reg <= add_b[47:24];
    subtract_reg <= add_subtract;
  end

  // Add the high halves with the carry and restore the sense
  assign add_sum = {add_high_a_reg + add_high_b_reg + {23'd0, add_low_reg[24]}, add_low_reg[23:0]};

  always @(posedge clk) begin
    add_result_reg <= subtract_reg ? ~add_sum : add_sum;
  end

  assign add_result = add_result_reg;

endmodule
