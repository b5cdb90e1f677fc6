// Lag-32 slope correlator
`include "pvl_defs.vh"

module pvl_chest_slope (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire                s_valid,
    input  wire [`PVL_K_W-1:0] s_k,
    input  wire [        15:0] s_re,
    input  wire [        15:0] s_im,
    input  wire                s_known,
    input  wire                s_negative,
    input  wire                s_last,
    output reg                 m_valid,
    output wire [        39:0] m_re,
    output wire [        39:0] m_im
);

  localparam LAG = 32;
  localparam MAC_LAT = 4;
  localparam PRODUCT_W = 33;
  localparam SUM_W = 40;
  localparam ENTRY_W = 34;
  localparam DRAIN = MAC_LAT + 2;

  reg     [  ENTRY_W-1:0] line_reg          [0:LAG-1];
  reg     [         31:0] old_real_reg;
  reg     [         31:0] old_imag_reg;
  reg     [  MAC_LAT-1:0] pair_pipe_reg;
  reg     [  MAC_LAT-1:0] negative_pipe_reg;
  reg     [  MAC_LAT-1:0] last_pipe_reg;
  reg     [    DRAIN-1:0] done_pipe_reg;
  reg                     clear_reg;
  integer                 tap;

  // The bin of the oldest tap is read from its copies below.
  // verilator lint_off UNUSEDSIGNAL
  wire    [  ENTRY_W-1:0] oldest;
  // verilator lint_on UNUSEDSIGNAL
  wire                    old_known;
  wire                    old_negative;
  wire                    pair;
  wire    [PRODUCT_W-1:0] product_re;
  wire    [PRODUCT_W-1:0] product_im;

  // Delay the bins by 32 subcarriers
  always @(posedge clk) begin
    if (s_valid) begin
      line_reg[0] <= {s_known, s_negative, s_re, s_im};
      for (tap = 1; tap < LAG; tap = tap + 1) line_reg[tap] <= line_reg[tap-1];
    end
  end

  // Give each multiply-add its own copy of the oldest bin to halve its
  // fan-out. The attribute stops synthesis from joining the copies again.
  (* keep *)
  always @(posedge clk) begin
    if (s_valid) old_real_reg <= line_reg[LAG-2][31:0];
  end

  (* keep *)
  always @(posedge clk) begin
    if (s_valid) old_imag_reg <= line_reg[LAG-2][31:0];
  end

  assign oldest       = line_reg[LAG-1];
  assign old_known    = oldest[33];
  assign old_negative = oldest[32];
  assign pair         = s_valid && s_known && old_known && (s_k > LAG);

  // Multiply by the conjugate of the older bin
  pvl_chest_mac2 #(
      .SUBTRACT(0),
      .SHIFT   (0),
      .OUT_W   (PRODUCT_W)
  ) u_real (
      .clk   (clk),
      .a     (s_re),
      .b     (old_real_reg[31:16]),
      .c     (s_im),
      .d     (old_real_reg[15:0]),
      .result(product_re)
  );

  pvl_chest_mac2 #(
      .SUBTRACT(1),
      .SHIFT   (0),
      .OUT_W   (PRODUCT_W)
  ) u_imag (
      .clk   (clk),
      .a     (s_im),
      .b     (old_imag_reg[31:16]),
      .c     (s_re),
      .d     (old_imag_reg[15:0]),
      .result(product_im)
  );

  // Track the products through the multiplier
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_pipe_reg <= {MAC_LAT{1'b0}};
      last_pipe_reg <= {MAC_LAT{1'b0}};
      done_pipe_reg <= {DRAIN{1'b0}};
      clear_reg     <= 1'b1;
      m_valid       <= 1'b0;
    end else begin
      pair_pipe_reg <= {pair_pipe_reg[MAC_LAT-2:0], pair};
      last_pipe_reg <= {last_pipe_reg[MAC_LAT-2:0], s_valid && s_last};
      done_pipe_reg <= {done_pipe_reg[DRAIN-2:0], last_pipe_reg[MAC_LAT-1]};
      m_valid       <= done_pipe_reg[DRAIN-1];
      clear_reg     <= done_pipe_reg[DRAIN-1];
    end
  end

  always @(posedge clk) begin
    negative_pipe_reg <= {negative_pipe_reg[MAC_LAT-2:0], s_negative ^ old_negative};
  end

  // Accumulate with the training signs
  pvl_chest_acc #(
      .IN_W (PRODUCT_W),
      .OUT_W(SUM_W),
      .LOW_W(20)
  ) u_sum_re (
      .clk     (clk),
      .clear   (clear_reg),
      .add     (pair_pipe_reg[MAC_LAT-1]),
      .subtract(negative_pipe_reg[MAC_LAT-1]),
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
      .add     (pair_pipe_reg[MAC_LAT-1]),
      .subtract(negative_pipe_reg[MAC_LAT-1]),
      .value   (product_im),
      .sum     (m_im)
  );

endmodule
