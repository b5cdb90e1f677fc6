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
  reg  [47:0] add_result_reg;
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
  wire [23:0] add_b_low = add_subtract ? ~add_b[23:0] : add_b[23:0];
  wire [23:0] add_b_high = add_subtract ? ~add_b[47:24] : add_b[47:24];

  always @(posedge clk) begin
    add_low_reg <= {1'b0, add_a[23:0]} + {1'b0, add_b_low} + {24'd0, add_subtract};
    add_high_a_reg <= add_a[47:24];
    add_high_b_reg <= add_b_high;
    add_result_reg <= {
      add_high_a_reg + add_high_b_reg + {23'd0, add_low_reg[24]}, add_low_reg[23:0]
    };
  end

  assign add_result = add_result_reg;

endmodule
