// Complex rotation by a table angle
module pvl_chest_rotate #(
    parameter IN_W = 16,
    parameter OUT_W = 16,
    parameter MULT_STAGES = 2,
    parameter RETIME = 0
) (
    input  wire             clk,
    input  wire [     15:0] s_angle,
    input  wire [ IN_W-1:0] s_re,
    input  wire [ IN_W-1:0] s_im,
    output wire [OUT_W-1:0] m_re,
    output wire [OUT_W-1:0] m_im
);

  localparam SINCOS_LAT = 2;
  localparam DELAY_LAT = SINCOS_LAT + RETIME;

  wire [15:0] sine;
  wire [15:0] cosine;
  wire [15:0] sine_in;
  wire [15:0] cosine_in;
  reg [IN_W-1:0] re_delay_reg[0:DELAY_LAT-1];
  reg [IN_W-1:0] im_delay_reg[0:DELAY_LAT-1];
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
    for (stage = 1; stage < DELAY_LAT; stage = stage + 1) begin
      re_delay_reg[stage] <= re_delay_reg[stage-1];
      im_delay_reg[stage] <= im_delay_reg[stage-1];
    end
  end

  // Register the table output once more when the products need the time
  generate
    if (RETIME != 0) begin : g_retime
      reg [15:0] sine_reg;
      reg [15:0] cosine_reg;

      always @(posedge clk) begin
        sine_reg   <= sine;
        cosine_reg <= cosine;
      end

      assign sine_in   = sine_reg;
      assign cosine_in = cosine_reg;
    end else begin : g_direct
      assign sine_in   = sine;
      assign cosine_in = cosine;
    end
  endgenerate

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
      .a     (re_delay_reg[DELAY_LAT-1]),
      .b     (cosine_in),
      .c     (im_delay_reg[DELAY_LAT-1]),
      .d     (sine_in),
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
      .a     (re_delay_reg[DELAY_LAT-1]),
      .b     (sine_in),
      .c     (im_delay_reg[DELAY_LAT-1]),
      .d     (cosine_in),
      .result(m_im)
  );

endmodule
