// Complex rotation by a table angle
module pvl_chest_rotate #(
    parameter IN_W = 16,
    parameter OUT_W = 16,
    parameter MULT_STAGES = 2
) (
    input  wire             clk,
    input  wire [     15:0] s_angle,
    input  wire [ IN_W-1:0] s_re,
    input  wire [ IN_W-1:0] s_im,
    output wire [OUT_W-1:0] m_re,
    output wire [OUT_W-1:0] m_im
);

  localparam SINCOS_LAT = 2;

  wire [15:0] sine;
  wire [15:0] cosine;
  reg [IN_W-1:0] re_delay_reg[0:SINCOS_LAT-1];
  reg [IN_W-1:0] im_delay_reg[0:SINCOS_LAT-1];
  integer stage;

  pvl_sincos u_sincos (
      .clk  (clk),
      .angle(s_angle),
      .sin  (sine),
      .cos  (cosine)
  );

  // Align the value with the table output
  always @(posedge clk) begin
    re_delay_reg[0] <= s_re;
    im_delay_reg[0] <= s_im;
    for (stage = 1; stage < SINCOS_LAT; stage = stage + 1) begin
      re_delay_reg[stage] <= re_delay_reg[stage-1];
      im_delay_reg[stage] <= im_delay_reg[stage-1];
    end
  end

  // Multiply by cos + j sin
  pvl_chest_mac2 #(
      .A_W        (IN_W),
      .B_W        (16),
      .SUBTRACT   (1),
      .SHIFT      (14),
      .OUT_W      (OUT_W),
      .MULT_STAGES(MULT_STAGES)
  ) u_real (
      .clk   (clk),
      .a     (re_delay_reg[SINCOS_LAT-1]),
      .b     (cosine),
      .c     (im_delay_reg[SINCOS_LAT-1]),
      .d     (sine),
      .result(m_re)
  );

  pvl_chest_mac2 #(
      .A_W        (IN_W),
      .B_W        (16),
      .SUBTRACT   (0),
      .SHIFT      (14),
      .OUT_W      (OUT_W),
      .MULT_STAGES(MULT_STAGES)
  ) u_imag (
      .clk   (clk),
      .a     (re_delay_reg[SINCOS_LAT-1]),
      .b     (sine),
      .c     (im_delay_reg[SINCOS_LAT-1]),
      .d     (cosine),
      .result(m_im)
  );

endmodule
