// FFT real-input split stage
module pvl_fft_split #(
    parameter SIDE_W = 12
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              flush,
    input  wire              s_valid,
    input  wire [       8:0] s_k,
    input  wire [      17:0] s_a_re,
    input  wire [      17:0] s_a_im,
    input  wire [      17:0] s_b_re,
    input  wire [      17:0] s_b_im,
    input  wire [SIDE_W-1:0] s_side,
    output reg               m_valid,
    output reg  [      20:0] m_re,
    output reg  [      20:0] m_im,
    output reg  [SIDE_W-1:0] m_side
);

  localparam PAIR_W = 19;
  localparam PRODUCT_W = 35;
  localparam TERM_W = 23;
  localparam TURN_W = 24;
  localparam OUT_SUM_W = 24;
  localparam DEPTH = 6;

  // Valid and sideband pipeline
  reg [DEPTH-1:0] valid_pipe_reg;
  reg [SIDE_W-1:0] side_pipe_reg[0:DEPTH-1];
  integer i;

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
        side_pipe_reg[i] <= {SIDE_W{1'b0}};
      end
    end else begin
      side_pipe_reg[0] <= s_side;
      for (i = 1; i < DEPTH; i = i + 1) begin
        side_pipe_reg[i] <= side_pipe_reg[i-1];
      end
    end
  end

  // Twiddle of bin k
  wire [15:0] cos_value;
  wire [15:0] sin_value;
  wire [15:0] cos_copy;
  wire [15:0] sin_copy;

  pvl_fft_twiddle u_twiddle (
      .clk      (clk),
      .index    ({1'b0, s_k}),
      .cos_value(cos_value),
      .sin_value(sin_value),
      .cos_copy (cos_copy),
      .sin_copy (sin_copy)
  );

  // Sum and difference of the pair
  reg  [PAIR_W-1:0] sum_re1_reg;
  reg  [PAIR_W-1:0] sum_im1_reg;
  reg  [PAIR_W-1:0] diff_re1_reg;
  reg  [PAIR_W-1:0] diff_im1_reg;
  reg  [PAIR_W-1:0] sum_re2_reg;
  reg  [PAIR_W-1:0] sum_im2_reg;
  reg  [PAIR_W-1:0] diff_re2_cos_reg;
  reg  [PAIR_W-1:0] diff_re2_sin_reg;
  reg  [PAIR_W-1:0] diff_im2_cos_reg;
  reg  [PAIR_W-1:0] diff_im2_sin_reg;

  wire [PAIR_W-1:0] a_re;
  wire [PAIR_W-1:0] a_im;
  wire [PAIR_W-1:0] b_re;
  wire [PAIR_W-1:0] b_im;

  assign a_re = {s_a_re[17], s_a_re};
  assign a_im = {s_a_im[17], s_a_im};
  assign b_re = {s_b_re[17], s_b_re};
  assign b_im = {s_b_im[17], s_b_im};

  always @(posedge clk) begin
    sum_re1_reg <= a_re + b_re;
    sum_im1_reg <= a_im - b_im;
    diff_re1_reg <= a_re - b_re;
    diff_im1_reg <= a_im + b_im;
    sum_re2_reg <= sum_re1_reg;
    sum_im2_reg <= sum_im1_reg;
    diff_re2_cos_reg <= diff_re1_reg;
    diff_im2_sin_reg <= diff_im1_reg;
  end

  // Give each multiplier its own operand copy
  // The attribute keeps synthesis from joining the equal registers again.
  (* keep *)
  always @(posedge clk) begin
    diff_re2_sin_reg <= diff_re1_reg;
    diff_im2_cos_reg <= diff_im1_reg;
  end

  // Products, three stages because the operands are 19 by 16 bits
  wire [PRODUCT_W-1:0] re_cos;
  wire [PRODUCT_W-1:0] im_sin;
  wire [PRODUCT_W-1:0] im_cos;
  wire [PRODUCT_W-1:0] re_sin;
  reg  [   PAIR_W-1:0] sum_re3_reg;
  reg  [   PAIR_W-1:0] sum_im3_reg;
  reg  [   PAIR_W-1:0] sum_re4_reg;
  reg  [   PAIR_W-1:0] sum_im4_reg;
  reg  [   PAIR_W-1:0] sum_re5_reg;
  reg  [   PAIR_W-1:0] sum_im5_reg;
  reg  [   PAIR_W-1:0] sum_re6_reg;
  reg  [   PAIR_W-1:0] sum_im6_reg;

  pvl_mult #(
      .A_W       (PAIR_W),
      .B_W       (16),
      .SIGNED    (1),
      .STAGES    (3),
      .SPLIT_BOTH(1),
      .A_LOW_W   (10)
  ) u_re_cos (
      .clk    (clk),
      .a      (diff_re2_cos_reg),
      .b      (cos_value),
      .product(re_cos)
  );

  pvl_mult #(
      .A_W       (PAIR_W),
      .B_W       (16),
      .SIGNED    (1),
      .STAGES    (3),
      .SPLIT_BOTH(1),
      .A_LOW_W   (10)
  ) u_im_sin (
      .clk    (clk),
      .a      (diff_im2_sin_reg),
      .b      (sin_value),
      .product(im_sin)
  );

  pvl_mult #(
      .A_W       (PAIR_W),
      .B_W       (16),
      .SIGNED    (1),
      .STAGES    (3),
      .SPLIT_BOTH(1),
      .A_LOW_W   (10)
  ) u_im_cos (
      .clk    (clk),
      .a      (diff_im2_cos_reg),
      .b      (cos_copy),
      .product(im_cos)
  );

  pvl_mult #(
      .A_W       (PAIR_W),
      .B_W       (16),
      .SIGNED    (1),
      .STAGES    (3),
      .SPLIT_BOTH(1),
      .A_LOW_W   (10)
  ) u_re_sin (
      .clk    (clk),
      .a      (diff_re2_sin_reg),
      .b      (sin_copy),
      .product(re_sin)
  );

  always @(posedge clk) begin
    sum_re3_reg <= sum_re2_reg;
    sum_im3_reg <= sum_im2_reg;
    sum_re4_reg <= sum_re3_reg;
    sum_im4_reg <= sum_im3_reg;
    sum_re5_reg <= sum_re4_reg;
    sum_im5_reg <= sum_im4_reg;
    sum_re6_reg <= sum_re5_reg;
    sum_im6_reg <= sum_im5_reg;
  end

  // Rotated difference at two fraction bits
  reg  [TURN_W-1:0] turn_re6_reg;
  reg  [TURN_W-1:0] turn_im6_reg;
  wire [TURN_W-1:0] re_cos_term;
  wire [TURN_W-1:0] im_sin_term;
  wire [TURN_W-1:0] im_cos_term;
  wire [TURN_W-1:0] re_sin_term;

  assign re_cos_term = {re_cos[PRODUCT_W-1], re_cos[TERM_W+11:12]};
  assign im_sin_term = {im_sin[PRODUCT_W-1], im_sin[TERM_W+11:12]};
  assign im_cos_term = {im_cos[PRODUCT_W-1], im_cos[TERM_W+11:12]};
  assign re_sin_term = {re_sin[PRODUCT_W-1], re_sin[TERM_W+11:12]};

  always @(posedge clk) begin
    turn_re6_reg <= re_cos_term + im_sin_term;
    turn_im6_reg <= im_cos_term - re_sin_term;
  end

  // Combine, round and saturate
  // Bits 2:0 are shifted out by the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUT_SUM_W-1:0] out_re;
  wire [OUT_SUM_W-1:0] out_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_SUM_W-1:0] four_sum_re;
  wire [OUT_SUM_W-1:0] four_sum_im;
  wire [OUT_SUM_W-4:0] shifted_re;
  wire [OUT_SUM_W-4:0] shifted_im;

  assign four_sum_re = {{(OUT_SUM_W - PAIR_W - 2) {sum_re6_reg[PAIR_W-1]}}, sum_re6_reg, 2'b00};
  assign four_sum_im = {{(OUT_SUM_W - PAIR_W - 2) {sum_im6_reg[PAIR_W-1]}}, sum_im6_reg, 2'b00};
  assign out_re = four_sum_re + turn_im6_reg + {{(OUT_SUM_W - 3) {1'b0}}, 3'd4};
  assign out_im = four_sum_im - turn_re6_reg + {{(OUT_SUM_W - 3) {1'b0}}, 3'd4};
  assign shifted_re = out_re[OUT_SUM_W-1:3];
  assign shifted_im = out_im[OUT_SUM_W-1:3];

  always @(posedge clk) begin
    m_re <= shifted_re;
    m_im <= shifted_im;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_side <= {SIDE_W{1'b0}};
    end else begin
      m_side <= side_pipe_reg[DEPTH-1];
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
