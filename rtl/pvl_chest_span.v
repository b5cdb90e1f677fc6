// Lag-256 slope correlator
`include "pvl_defs.vh"

module pvl_chest_span (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire                s_valid,
    input  wire [`PVL_K_W-1:0] s_k,
    input  wire [        15:0] s_re,
    input  wire [        15:0] s_im,
    input  wire                s_known,
    input  wire                s_negative,
    input  wire                s_old_negative,
    input  wire                s_last,
    output wire                ram_rd_en,
    output wire [`PVL_K_W-1:0] ram_rd_addr,
    input  wire [        31:0] ram_rd_data,
    output reg                 m_valid,
    output wire [        39:0] m_re,
    output wire [        39:0] m_im
);

  localparam [`PVL_K_W-1:0] SPAN = 9'd256;
  localparam READ_LAT = 2;
  localparam MAC_LAT = 4;
  localparam PRODUCT_W = 33;
  localparam SUM_W = 40;
  localparam DRAIN = MAC_LAT + 2;

  reg  [ READ_LAT-1:0] pair_pipe_reg;
  reg  [ READ_LAT-1:0] negative_pipe_reg;
  reg  [ READ_LAT-1:0] last_pipe_reg;
  reg  [         15:0] re_pipe_reg       [0:READ_LAT-2];
  reg  [         15:0] im_pipe_reg       [0:READ_LAT-2];
  reg  [         31:0] old_real_reg;
  reg  [         31:0] old_imag_reg;
  reg  [         15:0] re_real_reg;
  reg  [         15:0] im_real_reg;
  reg  [         15:0] re_imag_reg;
  reg  [         15:0] im_imag_reg;
  reg  [  MAC_LAT-1:0] add_pipe_reg;
  reg  [  MAC_LAT-1:0] subtract_pipe_reg;
  reg  [    DRAIN-1:0] done_pipe_reg;
  reg                  clear_reg;

  wire                 pair;
  wire [PRODUCT_W-1:0] product_re;
  wire [PRODUCT_W-1:0] product_im;

  // Read the bin 256 subcarriers back from the symbol RAM
  assign pair        = s_valid && s_known && (s_k > SPAN);
  assign ram_rd_en   = pair;
  assign ram_rd_addr = s_k - SPAN;

  always @(posedge clk) begin
    re_pipe_reg[0]    <= s_re;
    im_pipe_reg[0]    <= s_im;
    negative_pipe_reg <= {negative_pipe_reg[READ_LAT-2:0], s_negative ^ s_old_negative};
  end

  // Give each multiply-add its own copy of the operands to halve their
  // fan-out. The attribute stops synthesis from joining the copies again.
  (* keep *)
  always @(posedge clk) begin
    old_real_reg <= ram_rd_data;
    re_real_reg  <= re_pipe_reg[READ_LAT-2];
    im_real_reg  <= im_pipe_reg[READ_LAT-2];
  end

  (* keep *)
  always @(posedge clk) begin
    old_imag_reg <= ram_rd_data;
    re_imag_reg  <= re_pipe_reg[READ_LAT-2];
    im_imag_reg  <= im_pipe_reg[READ_LAT-2];
  end

  // Multiply by the conjugate of the older bin
  pvl_chest_mac2 #(
      .SUBTRACT(0),
      .SHIFT   (0),
      .OUT_W   (PRODUCT_W)
  ) u_real (
      .clk   (clk),
      .a     (re_real_reg),
      .b     (old_real_reg[31:16]),
      .c     (im_real_reg),
      .d     (old_real_reg[15:0]),
      .result(product_re)
  );

  pvl_chest_mac2 #(
      .SUBTRACT(1),
      .SHIFT   (0),
      .OUT_W   (PRODUCT_W)
  ) u_imag (
      .clk   (clk),
      .a     (im_imag_reg),
      .b     (old_imag_reg[31:16]),
      .c     (re_imag_reg),
      .d     (old_imag_reg[15:0]),
      .result(product_im)
  );

  // Track the pairs through the read and the multiplier
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_pipe_reg <= {READ_LAT{1'b0}};
      last_pipe_reg <= {READ_LAT{1'b0}};
      add_pipe_reg  <= {MAC_LAT{1'b0}};
      done_pipe_reg <= {DRAIN{1'b0}};
      clear_reg     <= 1'b1;
      m_valid       <= 1'b0;
    end else begin
      pair_pipe_reg <= {pair_pipe_reg[READ_LAT-2:0], pair};
      last_pipe_reg <= {last_pipe_reg[READ_LAT-2:0], s_valid && s_last};
      add_pipe_reg  <= {add_pipe_reg[MAC_LAT-2:0], pair_pipe_reg[READ_LAT-1]};
      done_pipe_reg <= {done_pipe_reg[DRAIN-2:0], last_pipe_reg[READ_LAT-1]};
      m_valid       <= done_pipe_reg[DRAIN-1];
      clear_reg     <= done_pipe_reg[DRAIN-1];
    end
  end

  always @(posedge clk) begin
    subtract_pipe_reg <= {subtract_pipe_reg[MAC_LAT-2:0], negative_pipe_reg[READ_LAT-1]};
  end

  // Accumulate with the training signs
  pvl_chest_acc #(
      .IN_W (PRODUCT_W),
      .OUT_W(SUM_W),
      .LOW_W(20)
  ) u_sum_re (
      .clk     (clk),
      .clear   (clear_reg),
      .add     (add_pipe_reg[MAC_LAT-1]),
      .subtract(subtract_pipe_reg[MAC_LAT-1]),
      .value   (product_re),
      .sum     (m_re)
  );

  pvl_chest_acc #(
      .IN_W (PRODUCT_W),
      .OUT_W(SUM_W),
      .LOW_W(20)
  ) u_sum_im (
      .clk     (clk),
      .clear   (clear_reg),
      .add     (add_pipe_reg[MAC_LAT-1]),
      .subtract(subtract_pipe_reg[MAC_LAT-1]),
      .value   (product_im),
      .sum     (m_im)
  );

endmodule
