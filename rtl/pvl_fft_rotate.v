// FFT pipeline twiddle rotation
module pvl_fft_rotate #(
    parameter HALF  = 128,
    parameter WIDTH = 19
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             s_valid,
    input  wire [      8:0] s_pos,
    input  wire [WIDTH-1:0] s_re,
    input  wire [WIDTH-1:0] s_im,
    output reg              m_valid,
    output reg  [      8:0] m_pos,
    output reg  [WIDTH-1:0] m_re,
    output reg  [WIDTH-1:0] m_im
);

  localparam HALF_W = $clog2(HALF);
  localparam SHIFT = 8 - HALF_W;
  localparam STEP_W = HALF_W + 2;
  localparam PRODUCT_W = WIDTH + 16;
  localparam SUM_W = WIDTH + 3;
  localparam DEPTH = 5;

  // Exponent from the position
  wire [HALF_W-1:0] offset;
  wire [       1:0] quarter;
  wire [STEP_W-1:0] offset_single;
  wire [STEP_W-1:0] offset_double;
  reg  [STEP_W-1:0] step;
  wire [       9:0] exponent;

  assign offset        = s_pos[HALF_W-1:0];
  assign quarter       = s_pos[HALF_W+1:HALF_W];
  assign offset_single = {2'b00, offset};
  assign offset_double = {1'b0, offset, 1'b0};

  always @(*) begin
    case (quarter)
      2'd0:    step = {STEP_W{1'b0}};
      2'd1:    step = offset_double;
      2'd2:    step = offset_single;
      default: step = offset_single + offset_double;
    endcase
  end

  assign exponent = {step, {SHIFT{1'b0}}};

  wire [15:0] cos_value;
  wire [15:0] sin_value;
  wire [15:0] cos_copy;
  wire [15:0] sin_copy;

  pvl_fft_twiddle u_twiddle (
      .clk      (clk),
      .index    (exponent),
      .cos_value(cos_value),
      .sin_value(sin_value),
      .cos_copy (cos_copy),
      .sin_copy (sin_copy)
  );

  // Valid and position pipeline
  reg     [DEPTH-1:0] valid_pipe_reg;
  reg     [      8:0] pos_pipe_reg   [0:DEPTH-1];
  integer             i;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe_reg <= {DEPTH{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[DEPTH-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        pos_pipe_reg[i] <= 9'd0;
      end
    end else begin
      pos_pipe_reg[0] <= s_pos;
      for (i = 1; i < DEPTH; i = i + 1) begin
        pos_pipe_reg[i] <= pos_pipe_reg[i-1];
      end
    end
  end

  // Align the data with the twiddle
  reg [WIDTH-1:0] re1_reg;
  reg [WIDTH-1:0] im1_reg;
  reg [WIDTH-1:0] re2_cos_reg;
  reg [WIDTH-1:0] re2_sin_reg;
  reg [WIDTH-1:0] im2_cos_reg;
  reg [WIDTH-1:0] im2_sin_reg;

  always @(posedge clk) begin
    re1_reg     <= s_re;
    im1_reg     <= s_im;
    re2_cos_reg <= re1_reg;
    im2_sin_reg <= im1_reg;
  end

  // Give each multiplier its own operand copy
  // The attribute keeps synthesis from joining the equal registers again.
  (* keep *)
  always @(posedge clk) begin
    re2_sin_reg <= re1_reg;
    im2_cos_reg <= im1_reg;
  end

  // Products, three stages
  // Products are floored to two fraction bits, and the value bounds clear the top bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] re_cos;
  wire [PRODUCT_W-1:0] im_sin;
  wire [PRODUCT_W-1:0] im_cos;
  wire [PRODUCT_W-1:0] re_sin;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    SUM_W-1:0] re_cos_term;
  wire [    SUM_W-1:0] im_sin_term;
  wire [    SUM_W-1:0] im_cos_term;
  wire [    SUM_W-1:0] re_sin_term;

  pvl_mult #(
      .A_W       (WIDTH),
      .B_W       (16),
      .SIGNED    (1),
      .STAGES    (3),
      .SPLIT_BOTH(1),
      .A_LOW_W   (10)
  ) u_re_cos (
      .clk    (clk),
      .a      (re2_cos_reg),
      .b      (cos_value),
      .product(re_cos)
  );

  pvl_mult #(
      .A_W       (WIDTH),
      .B_W       (16),
      .SIGNED    (1),
      .STAGES    (3),
      .SPLIT_BOTH(1),
      .A_LOW_W   (10)
  ) u_im_sin (
      .clk    (clk),
      .a      (im2_sin_reg),
      .b      (sin_value),
      .product(im_sin)
  );

  pvl_mult #(
      .A_W       (WIDTH),
      .B_W       (16),
      .SIGNED    (1),
      .STAGES    (3),
      .SPLIT_BOTH(1),
      .A_LOW_W   (10)
  ) u_im_cos (
      .clk    (clk),
      .a      (im2_cos_reg),
      .b      (cos_copy),
      .product(im_cos)
  );

  pvl_mult #(
      .A_W       (WIDTH),
      .B_W       (16),
      .SIGNED    (1),
      .STAGES    (3),
      .SPLIT_BOTH(1),
      .A_LOW_W   (10)
  ) u_re_sin (
      .clk    (clk),
      .a      (re2_sin_reg),
      .b      (sin_copy),
      .product(re_sin)
  );

  assign re_cos_term = re_cos[SUM_W+11:12];
  assign im_sin_term = im_sin[SUM_W+11:12];
  assign im_cos_term = im_cos[SUM_W+11:12];
  assign re_sin_term = re_sin[SUM_W+11:12];

  // Sum at two fraction bits and round
  // The rounding drops two bits, and the guard bit is a sign copy within the bounds
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] sum_re;
  wire [SUM_W-1:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_re = re_cos_term + im_sin_term + {{(SUM_W - 2) {1'b0}}, 2'd2};
  assign sum_im = im_cos_term - re_sin_term + {{(SUM_W - 2) {1'b0}}, 2'd2};

  always @(posedge clk) begin
    m_re <= sum_re[WIDTH+1:2];
    m_im <= sum_im[WIDTH+1:2];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_pos <= 9'd0;
    end else begin
      m_pos <= pos_pipe_reg[DEPTH-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= valid_pipe_reg[DEPTH-1];
    end
  end

endmodule
