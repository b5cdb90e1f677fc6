// FFT complex butterfly pipeline
`include "pvl_defs.vh"

module pvl_fft_pipeline (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    input  wire                     s_valid,
    input  wire [              8:0] s_pos,
    input  wire [`PVL_SAMPLE_W-1:0] s_re,
    input  wire [`PVL_SAMPLE_W-1:0] s_im,
    output wire                     m_valid,
    output wire [              8:0] m_pos,
    output wire [             20:0] m_re,
    output wire [             20:0] m_im
);

  localparam POS_W = 9;

  // Stage and rotation outputs
  wire             st1_valid;
  wire [POS_W-1:0] st1_pos;
  wire [     17:0] st1_re;
  wire [     17:0] st1_im;
  wire             st2_valid;
  wire [POS_W-1:0] st2_pos;
  wire [     18:0] st2_re;
  wire [     18:0] st2_im;
  wire             rot2_valid;
  wire [POS_W-1:0] rot2_pos;
  wire [     18:0] rot2_re;
  wire [     18:0] rot2_im;
  wire             st3_valid;
  wire [POS_W-1:0] st3_pos;
  wire [     19:0] st3_re;
  wire [     19:0] st3_im;
  wire             st4_valid;
  wire [POS_W-1:0] st4_pos;
  wire [     20:0] st4_re;
  wire [     20:0] st4_im;
  wire             rot4_valid;
  wire [POS_W-1:0] rot4_pos;
  wire [     20:0] rot4_re;
  wire [     20:0] rot4_im;
  wire             st5_valid;
  wire [POS_W-1:0] st5_pos;
  wire [     20:0] st5_re;
  wire [     20:0] st5_im;
  wire             st6_valid;
  wire [POS_W-1:0] st6_pos;
  wire [     20:0] st6_re;
  wire [     20:0] st6_im;
  wire             rot6_valid;
  wire [POS_W-1:0] rot6_pos;
  wire [     20:0] rot6_re;
  wire [     20:0] rot6_im;
  wire             st7_valid;
  wire [POS_W-1:0] st7_pos;
  wire [     20:0] st7_re;
  wire [     20:0] st7_im;
  wire             st8_valid;
  wire [POS_W-1:0] st8_pos;
  wire [     20:0] st8_re;
  wire [     20:0] st8_im;
  wire             rot8_valid;
  wire [POS_W-1:0] rot8_pos;
  wire [     20:0] rot8_re;
  wire [     20:0] rot8_im;

  pvl_fft_stage #(
      .HALF  (256),
      .IN_W  (16),
      .OUT_W (18),
      .SCALE (0),
      .ROTATE(0)
  ) u_stage1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(s_valid),
      .s_pos  (s_pos),
      .s_re   (s_re),
      .s_im   (s_im),
      .m_valid(st1_valid),
      .m_pos  (st1_pos),
      .m_re   (st1_re),
      .m_im   (st1_im)
  );

  pvl_fft_stage #(
      .HALF  (128),
      .IN_W  (18),
      .OUT_W (19),
      .SCALE (0),
      .ROTATE(1)
  ) u_stage2 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st1_valid),
      .s_pos  (st1_pos),
      .s_re   (st1_re),
      .s_im   (st1_im),
      .m_valid(st2_valid),
      .m_pos  (st2_pos),
      .m_re   (st2_re),
      .m_im   (st2_im)
  );

  pvl_fft_rotate #(
      .HALF (128),
      .WIDTH(19)
  ) u_rotate2 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st2_valid),
      .s_pos  (st2_pos),
      .s_re   (st2_re),
      .s_im   (st2_im),
      .m_valid(rot2_valid),
      .m_pos  (rot2_pos),
      .m_re   (rot2_re),
      .m_im   (rot2_im)
  );

  pvl_fft_stage #(
      .HALF  (64),
      .IN_W  (19),
      .OUT_W (20),
      .SCALE (0),
      .ROTATE(0)
  ) u_stage3 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(rot2_valid),
      .s_pos  (rot2_pos),
      .s_re   (rot2_re),
      .s_im   (rot2_im),
      .m_valid(st3_valid),
      .m_pos  (st3_pos),
      .m_re   (st3_re),
      .m_im   (st3_im)
  );

  pvl_fft_stage #(
      .HALF  (32),
      .IN_W  (20),
      .OUT_W (21),
      .SCALE (0),
      .ROTATE(1)
  ) u_stage4 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st3_valid),
      .s_pos  (st3_pos),
      .s_re   (st3_re),
      .s_im   (st3_im),
      .m_valid(st4_valid),
      .m_pos  (st4_pos),
      .m_re   (st4_re),
      .m_im   (st4_im)
  );

  pvl_fft_rotate #(
      .HALF (32),
      .WIDTH(21)
  ) u_rotate4 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st4_valid),
      .s_pos  (st4_pos),
      .s_re   (st4_re),
      .s_im   (st4_im),
      .m_valid(rot4_valid),
      .m_pos  (rot4_pos),
      .m_re   (rot4_re),
      .m_im   (rot4_im)
  );

  pvl_fft_stage #(
      .HALF  (16),
      .IN_W  (21),
      .OUT_W (21),
      .SCALE (1),
      .ROTATE(0)
  ) u_stage5 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(rot4_valid),
      .s_pos  (rot4_pos),
      .s_re   (rot4_re),
      .s_im   (rot4_im),
      .m_valid(st5_valid),
      .m_pos  (st5_pos),
      .m_re   (st5_re),
      .m_im   (st5_im)
  );

  pvl_fft_stage #(
      .HALF  (8),
      .IN_W  (21),
      .OUT_W (21),
      .SCALE (1),
      .ROTATE(1)
  ) u_stage6 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st5_valid),
      .s_pos  (st5_pos),
      .s_re   (st5_re),
      .s_im   (st5_im),
      .m_valid(st6_valid),
      .m_pos  (st6_pos),
      .m_re   (st6_re),
      .m_im   (st6_im)
  );

  pvl_fft_rotate #(
      .HALF (8),
      .WIDTH(21)
  ) u_rotate6 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st6_valid),
      .s_pos  (st6_pos),
      .s_re   (st6_re),
      .s_im   (st6_im),
      .m_valid(rot6_valid),
      .m_pos  (rot6_pos),
      .m_re   (rot6_re),
      .m_im   (rot6_im)
  );

  pvl_fft_stage #(
      .HALF  (4),
      .IN_W  (21),
      .OUT_W (21),
      .SCALE (1),
      .ROTATE(0)
  ) u_stage7 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(rot6_valid),
      .s_pos  (rot6_pos),
      .s_re   (rot6_re),
      .s_im   (rot6_im),
      .m_valid(st7_valid),
      .m_pos  (st7_pos),
      .m_re   (st7_re),
      .m_im   (st7_im)
  );

  pvl_fft_stage #(
      .HALF  (2),
      .IN_W  (21),
      .OUT_W (21),
      .SCALE (1),
      .ROTATE(1)
  ) u_stage8 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st7_valid),
      .s_pos  (st7_pos),
      .s_re   (st7_re),
      .s_im   (st7_im),
      .m_valid(st8_valid),
      .m_pos  (st8_pos),
      .m_re   (st8_re),
      .m_im   (st8_im)
  );

  pvl_fft_rotate #(
      .HALF (2),
      .WIDTH(21)
  ) u_rotate8 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st8_valid),
      .s_pos  (st8_pos),
      .s_re   (st8_re),
      .s_im   (st8_im),
      .m_valid(rot8_valid),
      .m_pos  (rot8_pos),
      .m_re   (rot8_re),
      .m_im   (rot8_im)
  );

  pvl_fft_stage #(
      .HALF  (1),
      .IN_W  (21),
      .OUT_W (21),
      .SCALE (1),
      .ROTATE(0)
  ) u_stage9 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(rot8_valid),
      .s_pos  (rot8_pos),
      .s_re   (rot8_re),
      .s_im   (rot8_im),
      .m_valid(m_valid),
      .m_pos  (m_pos),
      .m_re   (m_re),
      .m_im   (m_im)
  );

endmodule
