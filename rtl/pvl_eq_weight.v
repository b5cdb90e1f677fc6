// Equalizer weight and effective channel
`include "pvl_defs.vh"

module pvl_eq_weight (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  flush,
    input  wire                  pg_valid,
    input  wire [          15:0] pg_gain_re,
    input  wire [          15:0] pg_gain_im,
    input  wire [          15:0] pg_slope,
    input  wire                  s_valid,
    input  wire                  s_first,
    input  wire [          15:0] s_bulk,
    input  wire [`PVL_BIN_W-1:0] s_h_re,
    input  wire [`PVL_BIN_W-1:0] s_h_im,
    input  wire [          15:0] s_ratio,
    // Subcarrier index, one clock after the bin
    input  wire [  `PVL_K_W-1:0] bin_k,
    output wire [          15:0] m_channel_re,
    output wire [          15:0] m_channel_im
);

  localparam PHASE_W = 27;
  localparam ROTATE_LAT = 6;

  // Stage timing, in clocks after the bin arrives
  localparam AT_ROTATE = 4;
  localparam AT_CHANNEL = AT_ROTATE + ROTATE_LAT;
  localparam WIDE_LAT = 3;
  localparam AT_WIDE = AT_CHANNEL + WIDE_LAT;
  localparam WIDE_W = 24;
  localparam PRODUCT_W = 16 + WIDE_W;

  // Pilot values of the symbol
  reg        [         15:0] pending_gain_re_reg;
  reg        [         15:0] pending_gain_im_reg;
  reg        [         15:0] pending_slope_reg;
  reg        [         15:0] active_gain_re_reg;
  reg        [         15:0] active_gain_im_reg;
  reg        [         15:0] active_slope_reg;

  // Pipeline
  reg        [         31:0] h_pipe_reg            [   0:AT_WIDE-2];
  reg        [         31:0] gain_pipe_reg         [ 0:AT_ROTATE-1];
  reg        [         15:0] ratio_pipe_reg        [0:AT_CHANNEL-2];
  reg signed [         16:0] timing_reg;
  reg signed [  PHASE_W-1:0] phase_product_reg;
  // The angle wraps modulo 2^16, so the high product bits are not used.
  // verilator lint_off UNUSEDSIGNAL
  reg signed [  PHASE_W-1:0] phase_hold_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg        [         15:0] phase_reg;

  wire                       use_pending;
  wire       [         15:0] gain_re;
  wire       [         15:0] gain_im;
  wire       [         15:0] slope;
  wire       [         15:0] weight_re;
  wire       [         15:0] weight_im;
  wire       [  PRODUCT_W:0] channel_a_re;
  wire       [  PRODUCT_W:0] channel_b_re;
  wire       [  PRODUCT_W:0] channel_a_im;
  wire       [  PRODUCT_W:0] channel_b_im;
  // The rounding bits of the angle are not used.
  // verilator lint_off UNUSEDSIGNAL
  wire       [         23:0] phase_rounded;
  // The weight products keep bits 29 to 6, and the channel products are sign-extended.
  wire       [         32:0] wide_product_re;
  wire       [         32:0] wide_product_im;
  wire       [PRODUCT_W-1:0] product_rr;
  wire       [PRODUCT_W-1:0] product_ii;
  wire       [PRODUCT_W-1:0] product_ri;
  wire       [PRODUCT_W-1:0] product_ir;
  // verilator lint_on UNUSEDSIGNAL

  // One copy of each multiplier operand per multiplier, kept apart in
  // synthesis to halve the fan-out of the operand registers
  (* keep *)reg        [         15:0] ratio_re_reg;
  (* keep *)reg        [         15:0] ratio_im_reg;
  (* keep *)reg        [         15:0] h_re_rr_reg;
  (* keep *)reg        [         15:0] h_re_ri_reg;
  (* keep *)reg        [         15:0] h_im_ii_reg;
  (* keep *)reg        [         15:0] h_im_ir_reg;
  (* keep *)reg        [   WIDE_W-1:0] wide_re_rr_reg;
  (* keep *)reg        [   WIDE_W-1:0] wide_re_ir_reg;
  (* keep *)reg        [   WIDE_W-1:0] wide_im_ii_reg;
  (* keep *)reg        [   WIDE_W-1:0] wide_im_ri_reg;

  reg        [          1:0] channel_carry_re_reg;
  reg        [          1:0] channel_carry_im_reg;
  reg        [         18:0] channel_high_a_re_reg;
  reg        [         18:0] channel_high_b_re_reg;
  reg        [         18:0] channel_high_a_im_reg;
  reg        [         18:0] channel_high_b_im_reg;
  reg        [         15:0] channel_re_reg;
  reg        [         15:0] channel_im_reg;
  integer                    stage;

  // Take the pilot values at the first bin of a symbol
  assign use_pending = s_valid && s_first;
  assign gain_re     = use_pending ? pending_gain_re_reg : active_gain_re_reg;
  assign gain_im     = use_pending ? pending_gain_im_reg : active_gain_im_reg;
  assign slope       = use_pending ? pending_slope_reg : active_slope_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pending_gain_re_reg <= 16'd0;
      pending_gain_im_reg <= 16'd0;
      pending_slope_reg   <= 16'd0;
      active_gain_re_reg  <= 16'd0;
      active_gain_im_reg  <= 16'd0;
      active_slope_reg    <= 16'd0;
    end else begin
      if (pg_valid) begin
        pending_gain_re_reg <= pg_gain_re;
        pending_gain_im_reg <= pg_gain_im;
        pending_slope_reg   <= pg_slope;
      end
      if (use_pending) begin
        active_gain_re_reg <= pending_gain_re_reg;
        active_gain_im_reg <= pending_gain_im_reg;
        active_slope_reg   <= pending_slope_reg;
      end
    end
  end

  // Timing angle from the pilot slope and the bulk fraction
  always @(posedge clk) begin
    timing_reg        <= $signed({slope[15], slope}) + $signed({s_bulk[15], s_bulk});
    phase_product_reg <= $signed({1'b0, bin_k}) * timing_reg;
    phase_hold_reg    <= phase_product_reg;
    phase_reg         <= phase_rounded[23:8];
  end

  assign phase_rounded = 24'd128 - phase_hold_reg[23:0];

  always @(posedge clk) begin
    gain_pipe_reg[0]  <= {gain_re, gain_im};
    ratio_pipe_reg[0] <= s_ratio;
    h_pipe_reg[0]     <= {s_h_re, s_h_im};
    for (stage = 1; stage < AT_ROTATE; stage = stage + 1) begin
      gain_pipe_reg[stage] <= gain_pipe_reg[stage-1];
    end
    for (stage = 1; stage < AT_CHANNEL - 1; stage = stage + 1) begin
      ratio_pipe_reg[stage] <= ratio_pipe_reg[stage-1];
    end
    for (stage = 1; stage < AT_WIDE - 1; stage = stage + 1) begin
      h_pipe_reg[stage] <= h_pipe_reg[stage-1];
    end
  end

  // Split the last stages into the operand copies
  always @(posedge clk) begin
    ratio_re_reg <= ratio_pipe_reg[AT_CHANNEL-2];
    ratio_im_reg <= ratio_pipe_reg[AT_CHANNEL-2];
    h_re_rr_reg  <= h_pipe_reg[AT_WIDE-2][31:16];
    h_re_ri_reg  <= h_pipe_reg[AT_WIDE-2][31:16];
    h_im_ii_reg  <= h_pipe_reg[AT_WIDE-2][15:0];
    h_im_ir_reg  <= h_pipe_reg[AT_WIDE-2][15:0];
  end

  // Rotate the common gain by the timing angle
  pvl_chest_rotate u_weight (
      .clk    (clk),
      .s_angle(phase_reg),
      .s_re   (gain_pipe_reg[AT_ROTATE-1][31:16]),
      .s_im   (gain_pipe_reg[AT_ROTATE-1][15:0]),
      .m_re   (weight_re),
      .m_im   (weight_im)
  );

  // Scale the weight by the Bussgang ratio, keeping 22 fraction bits
  pvl_mult #(
      .A_W   (16),
      .B_W   (17),
      .SIGNED(1),
      .STAGES(2)
  ) u_wide_re (
      .clk    (clk),
      .a      (weight_re),
      .b      ({1'b0, ratio_re_reg}),
      .product(wide_product_re)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (17),
      .SIGNED(1),
      .STAGES(2)
  ) u_wide_im (
      .clk    (clk),
      .a      (weight_im),
      .b      ({1'b0, ratio_im_reg}),
      .product(wide_product_im)
  );

  // Saturate a Q4.28 product to Q2.22, dropping six fraction bits
  // verilator lint_off UNUSEDSIGNAL
  function [WIDE_W-1:0] wide_sat;
    input [32:0] value;
    begin
      if (!value[32] && value[31:29] != 3'b000) wide_sat = {1'b0, {(WIDE_W - 1) {1'b1}}};
      else if (value[32] && value[31:29] != 3'b111) wide_sat = {1'b1, {(WIDE_W - 1) {1'b0}}};
      else wide_sat = value[29:6];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    wide_re_rr_reg <= wide_sat(wide_product_re);
    wide_re_ir_reg <= wide_sat(wide_product_re);
    wide_im_ii_reg <= wide_sat(wide_product_im);
    wide_im_ri_reg <= wide_sat(wide_product_im);
  end

  // Effective channel, rounded once from the products
  pvl_mult #(
      .A_W   (16),
      .B_W   (WIDE_W),
      .SIGNED(1),
      .STAGES(3)
  ) u_channel_rr (
      .clk    (clk),
      .a      (h_re_rr_reg),
      .b      (wide_re_rr_reg),
      .product(product_rr)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (WIDE_W),
      .SIGNED(1),
      .STAGES(3)
  ) u_channel_ii (
      .clk    (clk),
      .a      (h_im_ii_reg),
      .b      (wide_im_ii_reg),
      .product(product_ii)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (WIDE_W),
      .SIGNED(1),
      .STAGES(3)
  ) u_channel_ri (
      .clk    (clk),
      .a      (h_re_ri_reg),
      .b      (wide_im_ri_reg),
      .product(product_ri)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (WIDE_W),
      .SIGNED(1),
      .STAGES(3)
  ) u_channel_ir (
      .clk    (clk),
      .a      (h_im_ir_reg),
      .b      (wide_re_ir_reg),
      .product(product_ir)
  );

  // Add the rounding bit with the low 22 bits, then the high parts with the carry
  // The low sums only carry into the high parts.
  // verilator lint_off UNUSEDSIGNAL
  wire [23:0] channel_low_re;
  wire [23:0] channel_low_im;
  // verilator lint_on UNUSEDSIGNAL

  assign channel_a_re   = {product_rr[PRODUCT_W-1], product_rr};
  assign channel_b_re   = ~{product_ii[PRODUCT_W-1], product_ii};
  assign channel_a_im   = {product_ri[PRODUCT_W-1], product_ri};
  assign channel_b_im   = {product_ir[PRODUCT_W-1], product_ir};

  assign channel_low_re = {2'b00, channel_a_re[21:0]} + {2'b00, channel_b_re[21:0]} + 24'h200001;
  assign channel_low_im = {2'b00, channel_a_im[21:0]} + {2'b00, channel_b_im[21:0]} + 24'h200000;

  always @(posedge clk) begin
    channel_carry_re_reg <= channel_low_re[23:22];
    channel_carry_im_reg <= channel_low_im[23:22];
    channel_high_a_re_reg <= channel_a_re[PRODUCT_W:22];
    channel_high_b_re_reg <= channel_b_re[PRODUCT_W:22];
    channel_high_a_im_reg <= channel_a_im[PRODUCT_W:22];
    channel_high_b_im_reg <= channel_b_im[PRODUCT_W:22];
    channel_re_reg <= sat16_of19(
        channel_high_a_re_reg + channel_high_b_re_reg + {17'd0, channel_carry_re_reg}
    );
    channel_im_reg <= sat16_of19(
        channel_high_a_im_reg + channel_high_b_im_reg + {17'd0, channel_carry_im_reg}
    );
  end

  function [15:0] sat16_of19;
    input [18:0] value;
    begin
      if (!value[18] && value[17:15] != 3'b000) sat16_of19 = 16'h7FFF;
      else if (value[18] && value[17:15] != 3'b111) sat16_of19 = 16'h8000;
      else sat16_of19 = value[15:0];
    end
  endfunction

  assign m_channel_re = channel_re_reg;
  assign m_channel_im = channel_im_reg;

endmodule
