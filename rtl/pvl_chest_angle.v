// Angle of a wide complex value
`include "pvl_defs.vh"

module pvl_chest_angle #(
    parameter IN_W = 40
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            s_valid,
    input  wire [IN_W-1:0] s_re,
    input  wire [IN_W-1:0] s_im,
    output reg             m_valid,
    output reg  [    15:0] m_angle
);

  localparam LENGTH_W = 7;
  localparam CORDIC_W = 16;

  reg                        stage1_valid_reg;
  reg signed  [    IN_W-1:0] re1_reg;
  reg signed  [    IN_W-1:0] im1_reg;
  reg         [    IN_W-1:0] magnitude1_reg;
  reg                        stage2_valid_reg;
  reg signed  [    IN_W-1:0] re2_reg;
  reg signed  [    IN_W-1:0] im2_reg;
  reg         [LENGTH_W-1:0] shift2_reg;
  reg                        zero2_reg;
  reg                        stage3_valid_reg;
  reg         [CORDIC_W-1:0] x3_reg;
  reg         [CORDIC_W-1:0] y3_reg;
  reg                        zero3_reg;

  wire        [    IN_W-1:0] ones_re;
  wire        [    IN_W-1:0] ones_im;
  wire        [LENGTH_W-1:0] length;
  // After the shift the value fits the CORDIC width.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [    IN_W-1:0] re_shifted;
  wire signed [    IN_W-1:0] im_shifted;
  wire        [        16:0] cordic_magnitude;
  // verilator lint_on UNUSEDSIGNAL
  wire                       cordic_valid;
  wire        [        15:0] cordic_angle;
  wire                       cordic_zero;

  // Form the one's-complement magnitudes
  assign ones_re = s_re ^ {IN_W{s_re[IN_W-1]}};
  assign ones_im = s_im ^ {IN_W{s_im[IN_W-1]}};

  always @(posedge clk) begin
    re1_reg        <= s_re;
    im1_reg        <= s_im;
    magnitude1_reg <= ones_re | ones_im;
  end

  // Find the leading one
  function [LENGTH_W-1:0] bit_length;
    input [IN_W-1:0] value;
    integer position;
    begin
      bit_length = {LENGTH_W{1'b0}};
      for (position = 0; position < IN_W; position = position + 1)
      if (value[position]) bit_length = position[LENGTH_W-1:0] + 1'b1;
    end
  endfunction

  assign length = bit_length(magnitude1_reg);

  always @(posedge clk) begin
    re2_reg    <= re1_reg;
    im2_reg    <= im1_reg;
    shift2_reg <= (length > CORDIC_W - 1) ? length - (CORDIC_W - 1) : {LENGTH_W{1'b0}};
    zero2_reg  <= (re1_reg == {IN_W{1'b0}}) && (im1_reg == {IN_W{1'b0}});
  end

  // Shift to the CORDIC width
  assign re_shifted = re2_reg >>> shift2_reg;
  assign im_shifted = im2_reg >>> shift2_reg;

  always @(posedge clk) begin
    x3_reg    <= re_shifted[CORDIC_W-1:0];
    y3_reg    <= im_shifted[CORDIC_W-1:0];
    zero3_reg <= zero2_reg;
  end

  // Valid pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
      stage3_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= s_valid;
      stage2_valid_reg <= stage1_valid_reg;
      stage3_valid_reg <= stage2_valid_reg;
    end
  end

  pvl_cordic #(
      .TAG_W(1)
  ) u_cordic (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (stage3_valid_reg),
      .s_x        (x3_reg),
      .s_y        (y3_reg),
      .s_tag      (zero3_reg),
      .m_valid    (cordic_valid),
      .m_angle    (cordic_angle),
      .m_magnitude(cordic_magnitude),
      .m_tag      (cordic_zero)
  );

  // Force zero for a zero input
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= cordic_valid;
    end
  end

  always @(posedge clk) begin
    m_angle <= cordic_zero ? 16'd0 : cordic_angle;
  end

endmodule
