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
  reg [IN_W-1:0] re_delay_reg[0:DELAY_LAT-2];
  reg [IN_W-1:0] im_delay_reg[0:DELAY_LAT-2];
  reg [IN_W-1:0] re_real_reg;
  reg [IN_W-1:0] im_real_reg;
  reg [IN_W-1:0] re_imag_reg;
  reg [IN_W-1:0] im_imag_reg;
  wire [15:0] sine_real;
  wire [15:0] cosine_real;
  wire [15:0] sine_imag;
  wire [15:0] cosine_imag;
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
    for (stage = 1; stage < DELAY_LAT - 1; stage = stage + 1) begin
      re_delay_reg[stage] <= re_delay_reg[stage-1];
      im_delay_reg[stage] <= im_delay_reg[stage-1];
    end
  end

  // Give each multiply-add its own copy of the value to halve its fan-out.
  // The attribute stops synthesis from joining the copies again.
  (* keep *)
  always @(posedge clk) begin
    re_real_reg <= re_delay_reg[DELAY_LAT-2];
    im_real_reg <= im_delay_reg[DELAY_LAT-2];
  end

  (* keep *)
  always @(posedge clk) begin
    re_imag_reg <= re_delay_reg[DELAY_LAT-2];
    im_imag_reg <= im_delay_reg[DELAY_LAT-2];
  end

  // Register the table output once more when the products need the time,
  // with a copy for each multiply-add
  generate
    if (RETIME != 0) begin : g_retime
      reg [15:0] sine_real_reg;
      reg [15:0] cosine_real_reg;
      reg [15:0] sine_imag_reg;
      reg [15:0] cosine_imag_reg;

      (* keep *)
      always @(posedge clk) begin
        sine_real_reg   <= sine;
        cosine_real_reg <= cosine;
      end

      (* keep *)
      always @(posedge clk) begin
        sine_imag_reg   <= sine;
        cosine_imag_reg <= cosine;
      end

      assign sine_real   = sine_real_reg;
      assign cosine_real = cosine_real_reg;
      assign sine_imag   = sine_imag_reg;
      assign cosine_imag = cosine_imag_reg;
    end else begin : g_direct
      assign sine_real   = sine;
      assign cosine_real = cosine;
      assign sine_imag   = sine;
      assign cosine_imag = cosine;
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
      .a     (re_real_reg),
      .b     (cosine_real),
      .c     (im_real_reg),
      .d     (sine_real),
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
      .a     (re_imag_reg),
      .b     (sine_imag),
      .c     (im_imag_reg),
      .d     (cosine_imag),
      .result(m_im)
  );

endmodule
