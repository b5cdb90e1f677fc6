// Equalizer with the clipping-aware SNR
`include "pvl_defs.vh"

module pvl_equalizer #(
    parameter ACO_BUILD = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire [ `PVL_CFG_W-1:0] cfg_new,
    input  wire [ `PVL_CFG_W-1:0] cfg_old,
    input  wire                   cfg_epoch,
    input  wire                   mv_valid,
    // The clip unit needs the variance only, since the mean is removed before the FFT.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [           15:0] mv_mean,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [           31:0] mv_var,
    input  wire [`PVL_STAG_W-1:0] mv_tag,
    input  wire                   s_valid,
    input  wire [   `PVL_K_W-1:0] s_k,
    input  wire [ `PVL_BIN_W-1:0] s_y_re,
    input  wire [ `PVL_BIN_W-1:0] s_y_im,
    input  wire [ `PVL_BIN_W-1:0] s_h_re,
    input  wire [ `PVL_BIN_W-1:0] s_h_im,
    input  wire [           15:0] s_noise,
    input  wire                   s_first,
    input  wire                   s_last,
    input  wire [`PVL_STAG_W-1:0] s_tag,
    input  wire                   pg_valid,
    input  wire [           15:0] pg_gain_re,
    input  wire [           15:0] pg_gain_im,
    input  wire [           15:0] pg_slope,
    input  wire [           23:0] sco_rate,
    output reg                    m_valid,
    output reg  [   `PVL_K_W-1:0] m_k,
    output reg  [           15:0] m_re,
    output reg  [           15:0] m_im,
    output reg  [           15:0] m_snr,
    output reg                    m_first,
    output reg                    m_last,
    output reg  [`PVL_STAG_W-1:0] m_tag,
    output wire                   clip_valid,
    output wire [           15:0] clip_ratio,
    output wire [`PVL_STAG_W-1:0] clip_tag
);

  localparam LATENCY = 48;
  localparam META_W = `PVL_K_W + 2 + `PVL_STAG_W;
  localparam PHASE_W = 27;
  localparam MAC_LAT = 4;
  localparam ROTATE_LAT = 6;
  localparam RECIP_LAT = `PVL_RECIP_LAT;
  localparam LENGTH_W = 5;

  // Stage timing, in clocks after the bin arrives
  localparam AT_ROTATE = 4;
  localparam AT_CHANNEL = AT_ROTATE + ROTATE_LAT;
  localparam WIDE_LAT = 3;
  localparam AT_WIDE = AT_CHANNEL + WIDE_LAT;
  localparam CHANNEL_LAT = 5;
  localparam AT_SCALE = AT_WIDE + CHANNEL_LAT;
  localparam WIDE_W = 24;
  localparam PRODUCT_W = 16 + WIDE_W;
  localparam AT_POWER = AT_SCALE + 2;
  localparam AT_RECIP = AT_POWER + MAC_LAT;
  localparam AT_OUTPUT = AT_RECIP + RECIP_LAT;
  localparam AT_INVERSE = AT_OUTPUT;
  localparam AT_POINT = AT_INVERSE + MAC_LAT;
  localparam AT_NOISE = 5;
  localparam AT_ALIGN = AT_OUTPUT + 2;
  localparam AT_SUM = AT_ALIGN + 1;
  localparam AT_NORMAL = AT_SUM + 2;
  localparam AT_INVERT = AT_NORMAL + 2;
  localparam AT_FLOAT = AT_INVERT + RECIP_LAT;
  localparam SNR_DELAY = LATENCY - 1 - AT_FLOAT;
  localparam POINT_DELAY = LATENCY - AT_POINT - 6;
  localparam INVERSE_W = 36;
  localparam HALF_W = INVERSE_W / 2;
  localparam [15:0] RATIO_ONE = 16'd16384;
  localparam AT_RATE = 4;
  localparam AT_TERM = AT_SUM - 4;
  localparam RATE_SQUARE_W = 18;
  localparam TERM_W = 26;

  `include "pvl_eq_interp_table.vh"

  // Pilot values of the symbol
  reg        [                15:0] pending_gain_re_reg;
  reg        [                15:0] pending_gain_im_reg;
  reg        [                15:0] pending_slope_reg;
  reg        [                15:0] active_gain_re_reg;
  reg        [                15:0] active_gain_im_reg;
  reg        [                15:0] active_slope_reg;

  // Pipeline
  reg        [         LATENCY-1:0] valid_pipe_reg;
  reg        [          META_W-1:0] meta_pipe_reg         [          0:LATENCY-1];
  reg        [                31:0] y_pipe_reg            [         0:AT_POINT-1];
  reg        [                31:0] h_pipe_reg            [          0:AT_WIDE-1];
  reg        [                31:0] gain_pipe_reg         [        0:AT_ROTATE-1];
  reg        [                15:0] ratio_pipe_reg        [       0:AT_CHANNEL-1];
  reg        [                15:0] noise_reg;
  reg signed [                16:0] timing_reg;
  reg        [        `PVL_K_W-1:0] k_reg;
  reg signed [         PHASE_W-1:0] phase_product_reg;
  // The angle wraps modulo 2^16, so the high product bits are not used.
  // verilator lint_off UNUSEDSIGNAL
  reg signed [         PHASE_W-1:0] phase_hold_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg        [                15:0] phase_reg;
  reg        [                15:0] heff_re_reg;
  reg        [                15:0] heff_im_reg;
  reg        [                15:0] magnitude_reg;
  reg        [                15:0] scaled_re_reg;
  reg        [                15:0] scaled_im_reg;
  reg        [  LATENCY-2:AT_SCALE] zero_pipe_reg;
  reg        [        LENGTH_W-1:0] scale_pipe_reg        [ AT_SCALE+1:AT_OUTPUT];
  reg        [                31:0] scaled_pipe_reg       [AT_POWER:AT_INVERSE-1];
  reg signed [                 5:0] shift_pipe_reg        [        0:MAC_LAT*2-1];
  reg        [                31:0] point_pipe_reg        [      0:POINT_DELAY-1];
  reg        [                17:0] eq_half_re_reg;
  reg        [                17:0] eq_half_im_reg;
  reg        [                15:0] snr_pipe_reg          [        0:SNR_DELAY-1];

  // Clip slots, one per symbol parity
  reg        [                15:0] slot_ratio_reg        [                  0:1];
  reg        [       INVERSE_W-1:0] slot_kq_reg           [                  0:1];
  reg        [         LATENCY-1:0] slot_pipe_reg;
  reg        [         LATENCY-1:0] data_pipe_reg;

  // Interpolation term
  reg        [                23:0] rate_reg;
  reg        [   RATE_SQUARE_W-1:0] rate_slot_reg         [                  0:1];
  reg        [         AT_RATE-1:0] rate_first_pipe_reg;
  reg        [                23:0] interp_table_reg;
  reg        [   RATE_SQUARE_W-1:0] interp_rate_reg;

  // Estimation term
  reg                               mmse_reg;
  reg        [                 2:0] smooth_reg;
  reg        [                15:0] noise_d2_reg;
  reg        [                15:0] noise_d3_reg;
  reg        [                15:0] noise_d4_reg;
  reg        [                15:0] window_recip_reg;
  reg        [                16:0] noise_total_reg;
  reg        [                16:0] noise_pipe_reg        [ AT_NOISE+1:AT_OUTPUT];

  // Inverse SNR
  reg signed [                 6:0] align_shift_reg       [ AT_OUTPUT+1:AT_ALIGN];
  reg        [       INVERSE_W-1:0] aligned_reg;
  reg        [          HALF_W-1:0] sum_high_a_reg;
  reg        [          HALF_W-1:0] sum_high_b_reg;
  reg        [          HALF_W+1:0] sum_low_reg;
  reg        [   TERM_W-HALF_W-1:0] sum_high_c_reg;
  reg        [       INVERSE_W-1:0] inverse_snr_reg;
  reg        [       INVERSE_W-1:0] inverse_hold_reg;
  reg        [                 3:0] trim_reg;
  reg        [                 3:0] trim_hold_reg;
  reg        [                23:0] inverse_trim_reg;
  reg        [AT_FLOAT:AT_NORMAL+1] infinite_pipe_reg;
  reg        [                 3:0] trim_pipe_reg         [ AT_INVERT+1:AT_FLOAT];

  wire       [                15:0] bulk;
  wire                              use_pending;
  wire       [                15:0] gain_re;
  wire       [                15:0] gain_im;
  wire       [                15:0] slope;
  wire       [                15:0] weight_re;
  wire       [                15:0] weight_im;
  wire       [                15:0] channel_re;
  wire       [                15:0] channel_im;
  wire       [         PRODUCT_W:0] channel_a_re;
  wire       [         PRODUCT_W:0] channel_b_re;
  wire       [         PRODUCT_W:0] channel_a_im;
  wire       [         PRODUCT_W:0] channel_b_im;
  wire       [                23:0] power;
  wire       [                16:0] inverse_re;
  wire       [                16:0] inverse_im;
  wire       [                33:0] point_re;
  wire       [                33:0] point_im;
  // The pipeline has a fixed timing, so the valid and tag outputs of the
  // reciprocals and the rounding bits of the angle are not used.
  // verilator lint_off UNUSEDSIGNAL
  wire                              recip_valid;
  wire                              recip_tag;
  wire                              snr_recip_valid;
  wire                              snr_recip_tag;
  wire       [                23:0] phase_rounded;
  // The weight products keep bits 29 to 6, and the channel products are sign-extended.
  wire       [                32:0] wide_product_re;
  wire       [                32:0] wide_product_im;
  wire       [       PRODUCT_W-1:0] product_rr;
  wire       [       PRODUCT_W-1:0] product_ii;
  wire       [       PRODUCT_W-1:0] product_ri;
  wire       [       PRODUCT_W-1:0] product_ir;
  // verilator lint_on UNUSEDSIGNAL
  wire       [                15:0] recip;
  wire       [                 4:0] recip_shift;
  wire       [                15:0] snr_recip;
  wire       [                 4:0] snr_shift;
  // The rounding keeps the product from bit 15 up.
  // verilator lint_off UNUSEDSIGNAL
  wire       [                31:0] window_product;
  wire       [      `PVL_CFG_W-1:0] cfg_bin;
  // verilator lint_on UNUSEDSIGNAL
  wire       [                32:0] noise_product;
  wire       [                15:0] ratio;
  wire                              data_bin;
  wire       [                23:0] rate_magnitude;
  // The squared rate keeps bits 35 to 18, and the term the product from bit 16 up.
  // verilator lint_off UNUSEDSIGNAL
  wire       [                47:0] rate_square;
  wire       [                41:0] interp_product;
  // verilator lint_on UNUSEDSIGNAL
  wire       [          TERM_W-1:0] interp_term;
  // Only the parity of the symbol number selects a slot.
  // verilator lint_off UNUSEDSIGNAL
  wire       [   `PVL_SYMNUM_W-1:0] bin_symbol;
  wire       [   `PVL_SYMNUM_W-1:0] clip_symbol;
  // verilator lint_on UNUSEDSIGNAL
  wire                              bin_parity;
  wire                              clip_parity;
  wire                              eq_clip_valid;
  wire       [                15:0] eq_clip_ratio;
  wire       [       INVERSE_W-1:0] eq_clip_kq;
  wire       [     `PVL_STAG_W-1:0] eq_clip_tag;
  reg        [          WIDE_W-1:0] wide_re_reg;
  reg        [          WIDE_W-1:0] wide_im_reg;
  reg        [                 1:0] channel_carry_re_reg;
  reg        [                 1:0] channel_carry_im_reg;
  reg        [                18:0] channel_high_a_re_reg;
  reg        [                18:0] channel_high_b_re_reg;
  reg        [                18:0] channel_high_a_im_reg;
  reg        [                18:0] channel_high_b_im_reg;
  reg        [                15:0] channel_re_reg;
  reg        [                15:0] channel_im_reg;
  wire       [          META_W-1:0] meta_out;
  wire                              even_bin;
  integer                           stage;

  // Take the pilot values at the first bin of a symbol
  assign bulk        = s_tag[`PVL_STAG_BULK];
  assign use_pending = s_valid && s_first;
  assign gain_re     = use_pending ? pending_gain_re_reg : active_gain_re_reg;
  assign gain_im     = use_pending ? pending_gain_im_reg : active_gain_im_reg;
  assign slope       = use_pending ? pending_slope_reg : active_slope_reg;

  // Read the ratio of a DATA bin from its symbol's slot
  assign bin_symbol  = s_tag[`PVL_STAG_SYMBOL];
  assign clip_symbol = eq_clip_tag[`PVL_STAG_SYMBOL];
  assign bin_parity  = bin_symbol[0];
  assign clip_parity = clip_symbol[0];
  assign data_bin    = s_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA;
  assign ratio       = data_bin ? slot_ratio_reg[bin_parity] : RATIO_ONE;
  assign cfg_bin     = (s_tag[`PVL_STAG_EPOCH] == cfg_epoch) ? cfg_new : cfg_old;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_ratio_reg[0] <= RATIO_ONE;
      slot_ratio_reg[1] <= RATIO_ONE;
      slot_kq_reg[0]    <= {INVERSE_W{1'b0}};
      slot_kq_reg[1]    <= {INVERSE_W{1'b0}};
    end else if (eq_clip_valid && eq_clip_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA) begin
      slot_ratio_reg[clip_parity] <= eq_clip_ratio;
      slot_kq_reg[clip_parity]    <= eq_clip_kq;
    end
  end

  // Square the rate at a DATA symbol's first bin
  assign rate_magnitude = sco_rate[23] ? (~sco_rate + 24'd1) : sco_rate;

  always @(posedge clk) begin
    rate_reg <= (data_bin && s_first && cfg_bin[`PVL_CFG_MMSE_EN] && cfg_bin[`PVL_CFG_SCO_EN]) ?
        rate_magnitude : 24'd0;
    if (!rst_n || flush) begin
      rate_first_pipe_reg <= {AT_RATE{1'b0}};
    end else begin
      rate_first_pipe_reg <= {rate_first_pipe_reg[AT_RATE-2:0], s_valid && data_bin && s_first};
    end
  end

  pvl_mult #(
      .A_W   (24),
      .B_W   (24),
      .SIGNED(0),
      .STAGES(3)
  ) u_rate_square (
      .clk    (clk),
      .a      (rate_reg),
      .b      (rate_reg),
      .product(rate_square)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rate_slot_reg[0] <= {RATE_SQUARE_W{1'b0}};
      rate_slot_reg[1] <= {RATE_SQUARE_W{1'b0}};
    end else if (rate_first_pipe_reg[AT_RATE-1]) begin
      rate_slot_reg[slot_pipe_reg[AT_RATE-1]] <= (rate_square[47:36] != 12'd0) ? {RATE_SQUARE_W{1'b1}} :
          rate_square[35:18];
    end
  end

  // Look up the interpolation error of the subcarrier
  always @(posedge clk) begin
    interp_table_reg <= interp_error(meta_pipe_reg[AT_TERM-1][META_W-1:META_W-`PVL_K_W]);
    interp_rate_reg  <= data_pipe_reg[AT_TERM-1] ? rate_slot_reg[slot_pipe_reg[AT_TERM-1]] :
        {RATE_SQUARE_W{1'b0}};
  end

  pvl_mult #(
      .A_W   (24),
      .B_W   (RATE_SQUARE_W),
      .SIGNED(0),
      .STAGES(3)
  ) u_interp (
      .clk    (clk),
      .a      (interp_table_reg),
      .b      (interp_rate_reg),
      .product(interp_product)
  );

  assign interp_term = interp_product[41:16];

  always @(posedge clk) begin
    slot_pipe_reg <= {slot_pipe_reg[LATENCY-2:0], bin_parity};
    data_pipe_reg <= {data_pipe_reg[LATENCY-2:0], data_bin};
  end

  // Compute the clip terms once per symbol
  pvl_eq_clip #(
      .ACO_BUILD(ACO_BUILD)
  ) u_clip (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .cfg_new  (cfg_new),
      .cfg_old  (cfg_old),
      .cfg_epoch(cfg_epoch),
      .mv_valid (mv_valid),
      .mv_var   (mv_var),
      .mv_tag   (mv_tag),
      .s_valid  (s_valid),
      .s_k      (s_k),
      .s_h_re   (s_h_re),
      .s_h_im   (s_h_im),
      .s_noise  (s_noise),
      .s_last   (s_last),
      .s_tag    (s_tag),
      .m_valid  (eq_clip_valid),
      .m_ratio  (eq_clip_ratio),
      .m_kq     (eq_clip_kq),
      .m_tag    (eq_clip_tag)
  );

  assign clip_valid = eq_clip_valid;
  assign clip_ratio = eq_clip_ratio;
  assign clip_tag   = eq_clip_tag;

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

  // Valid and sideband pipeline
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
      m_valid        <= 1'b0;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
      m_valid        <= valid_pipe_reg[LATENCY-2];
    end
  end

  always @(posedge clk) begin
    meta_pipe_reg[0] <= {s_k, s_first, s_last, s_tag};
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      meta_pipe_reg[stage] <= meta_pipe_reg[stage-1];
    end
  end

  // Timing angle from the pilot slope and the bulk fraction
  always @(posedge clk) begin
    k_reg             <= s_k;
    timing_reg        <= $signed({slope[15], slope}) + $signed({bulk[15], bulk});
    noise_reg         <= s_noise;
    phase_product_reg <= $signed({1'b0, k_reg}) * timing_reg;
    phase_hold_reg    <= phase_product_reg;
    phase_reg         <= phase_rounded[23:8];
  end

  assign phase_rounded = 24'd128 - phase_hold_reg[23:0];

  always @(posedge clk) begin
    gain_pipe_reg[0]  <= {gain_re, gain_im};
    ratio_pipe_reg[0] <= ratio;
    h_pipe_reg[0]     <= {s_h_re, s_h_im};
    y_pipe_reg[0]     <= {s_y_re, s_y_im};
    for (stage = 1; stage < AT_ROTATE; stage = stage + 1) begin
      gain_pipe_reg[stage] <= gain_pipe_reg[stage-1];
    end
    for (stage = 1; stage < AT_CHANNEL; stage = stage + 1) begin
      ratio_pipe_reg[stage] <= ratio_pipe_reg[stage-1];
    end
    for (stage = 1; stage < AT_WIDE; stage = stage + 1) begin
      h_pipe_reg[stage] <= h_pipe_reg[stage-1];
    end
    for (stage = 1; stage < AT_POINT; stage = stage + 1) begin
      y_pipe_reg[stage] <= y_pipe_reg[stage-1];
    end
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
      .b      ({1'b0, ratio_pipe_reg[AT_CHANNEL-1]}),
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
      .b      ({1'b0, ratio_pipe_reg[AT_CHANNEL-1]}),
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
    wide_re_reg <= wide_sat(wide_product_re);
    wide_im_reg <= wide_sat(wide_product_im);
  end

  // Effective channel, rounded once from the products
  pvl_mult #(
      .A_W   (16),
      .B_W   (WIDE_W),
      .SIGNED(1),
      .STAGES(3)
  ) u_channel_rr (
      .clk    (clk),
      .a      (h_pipe_reg[AT_WIDE-1][31:16]),
      .b      (wide_re_reg),
      .product(product_rr)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (WIDE_W),
      .SIGNED(1),
      .STAGES(3)
  ) u_channel_ii (
      .clk    (clk),
      .a      (h_pipe_reg[AT_WIDE-1][15:0]),
      .b      (wide_im_reg),
      .product(product_ii)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (WIDE_W),
      .SIGNED(1),
      .STAGES(3)
  ) u_channel_ri (
      .clk    (clk),
      .a      (h_pipe_reg[AT_WIDE-1][31:16]),
      .b      (wide_im_reg),
      .product(product_ri)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (WIDE_W),
      .SIGNED(1),
      .STAGES(3)
  ) u_channel_ir (
      .clk    (clk),
      .a      (h_pipe_reg[AT_WIDE-1][15:0]),
      .b      (wide_re_reg),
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

  assign channel_re = channel_re_reg;
  assign channel_im = channel_im_reg;

  // Normalize the channel to a leading one at bit 14
  function [LENGTH_W-1:0] bit_length16;
    input [15:0] value;
    integer position;
    begin
      bit_length16 = {LENGTH_W{1'b0}};
      for (position = 0; position < 16; position = position + 1) begin
        if (value[position]) bit_length16 = position[LENGTH_W-1:0] + 1'b1;
      end
    end
  endfunction

  always @(posedge clk) begin
    heff_re_reg <= channel_re;
    heff_im_reg <= channel_im;
    magnitude_reg <= (channel_re ^ {16{channel_re[15]}}) | (channel_im ^ {16{channel_im[15]}});
    zero_pipe_reg[AT_SCALE] <= (channel_re == 16'd0) && (channel_im == 16'd0);
    for (stage = AT_SCALE + 1; stage <= LATENCY - 2; stage = stage + 1) begin
      zero_pipe_reg[stage] <= zero_pipe_reg[stage-1];
    end
    scaled_re_reg <= heff_re_reg << (5'd15 - bit_length16(magnitude_reg));
    scaled_im_reg <= heff_im_reg << (5'd15 - bit_length16(magnitude_reg));
    scale_pipe_reg[AT_SCALE+1] <= 5'd15 - bit_length16(magnitude_reg);
    for (stage = AT_SCALE + 2; stage <= AT_OUTPUT; stage = stage + 1) begin
      scale_pipe_reg[stage] <= scale_pipe_reg[stage-1];
    end
  end

  // Channel power
  pvl_chest_mac2 #(
      .SUBTRACT    (0),
      .SHIFT       (7),
      .OUT_W       (24),
      .UNSIGNED_OUT(1)
  ) u_power (
      .clk   (clk),
      .a     (scaled_re_reg),
      .b     (scaled_re_reg),
      .c     (scaled_im_reg),
      .d     (scaled_im_reg),
      .result(power)
  );

  // Reciprocals of the channel power and of the noise
  pvl_recip #(
      .TAG_W(1)
  ) u_recip_power (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(valid_pipe_reg[AT_RECIP-1]),
      .s_value((power == 24'd0) ? 24'd1 : power),
      .s_tag  (1'b0),
      .m_valid(recip_valid),
      .m_recip(recip),
      .m_shift(recip_shift),
      .m_tag  (recip_tag)
  );

  // Add the estimation error of a window of c subcarriers
  function [15:0] window_recip;
    input [3:0] count;
    begin
      case (count)
        4'd1: window_recip = 16'd32768;
        4'd2: window_recip = 16'd16384;
        4'd3: window_recip = 16'd10923;
        4'd4: window_recip = 16'd8192;
        4'd5: window_recip = 16'd6554;
        4'd6: window_recip = 16'd5461;
        4'd7: window_recip = 16'd4681;
        4'd8: window_recip = 16'd4096;
        4'd9: window_recip = 16'd3641;
        4'd10: window_recip = 16'd3277;
        4'd11: window_recip = 16'd2979;
        4'd12: window_recip = 16'd2731;
        4'd13: window_recip = 16'd2521;
        4'd14: window_recip = 16'd2341;
        4'd15: window_recip = 16'd2185;
        default: window_recip = 16'd0;
      endcase
    end
  endfunction

  function [3:0] window_count;
    input [`PVL_K_W-1:0] k;
    input [2:0] half_width;
    reg [`PVL_K_W-1:0] index;
    reg [`PVL_K_W-1:0] above;
    reg [3:0] below_count;
    reg [3:0] above_count;
    begin
      if (ACO_BUILD != 0) begin
        index = {1'b0, k[`PVL_K_W-1:1]};
        above = 9'd255 - index;
      end else begin
        index = k - 1'b1;
        above = 9'd510 - index;
      end
      below_count  = (index < {6'd0, half_width}) ? index[3:0] : {1'b0, half_width};
      above_count  = (above < {6'd0, half_width}) ? above[3:0] : {1'b0, half_width};
      window_count = below_count + above_count + 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    mmse_reg <= cfg_bin[`PVL_CFG_MMSE_EN];
    smooth_reg <= cfg_bin[`PVL_CFG_SMOOTH];
    window_recip_reg <= mmse_reg ? window_recip(window_count(k_reg, smooth_reg)) : 16'd0;
    noise_d2_reg <= noise_reg;
    noise_d3_reg <= noise_d2_reg;
    noise_d4_reg <= noise_d3_reg;
    noise_total_reg  <= {1'b0, noise_d4_reg} + {1'b0, window_product[31:16]} + {16'd0, window_product[15]};
    noise_pipe_reg[AT_NOISE+1] <= noise_total_reg;
    for (stage = AT_NOISE + 2; stage <= AT_OUTPUT; stage = stage + 1) begin
      noise_pipe_reg[stage] <= noise_pipe_reg[stage-1];
    end
  end

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(0),
      .STAGES(2)
  ) u_window (
      .clk    (clk),
      .a      (noise_d2_reg),
      .b      (window_recip_reg),
      .product(window_product)
  );

  // Inverse channel
  always @(posedge clk) begin
    scaled_pipe_reg[AT_POWER] <= {scaled_re_reg, scaled_im_reg};
    for (stage = AT_POWER + 1; stage < AT_INVERSE; stage = stage + 1) begin
      scaled_pipe_reg[stage] <= scaled_pipe_reg[stage-1];
    end
    shift_pipe_reg[0] <= $signed(
        {1'b0, recip_shift}
    ) - 6'sd6 - $signed(
        {1'b0, scale_pipe_reg[AT_INVERSE-1]}
    );
    for (stage = 1; stage < MAC_LAT * 2; stage = stage + 1) begin
      shift_pipe_reg[stage] <= shift_pipe_reg[stage-1];
    end
  end

  pvl_chest_mac2 #(
      .A_W     (16),
      .B_W     (17),
      .SUBTRACT(0),
      .SHIFT   (15),
      .OUT_W   (17)
  ) u_inverse_re (
      .clk   (clk),
      .a     (scaled_pipe_reg[AT_INVERSE-1][31:16]),
      .b     ({1'b0, recip}),
      .c     (16'd0),
      .d     (17'd0),
      .result(inverse_re)
  );

  pvl_chest_mac2 #(
      .A_W     (16),
      .B_W     (17),
      .SUBTRACT(1),
      .SHIFT   (15),
      .OUT_W   (17)
  ) u_inverse_im (
      .clk   (clk),
      .a     (16'd0),
      .b     (17'd0),
      .c     (scaled_pipe_reg[AT_INVERSE-1][15:0]),
      .d     ({1'b0, recip}),
      .result(inverse_im)
  );

  // Equalized point
  pvl_chest_mac2 #(
      .A_W     (16),
      .B_W     (17),
      .SUBTRACT(1),
      .SHIFT   (0),
      .OUT_W   (34)
  ) u_point_re (
      .clk   (clk),
      .a     (y_pipe_reg[AT_POINT-1][31:16]),
      .b     (inverse_re),
      .c     (y_pipe_reg[AT_POINT-1][15:0]),
      .d     (inverse_im),
      .result(point_re)
  );

  pvl_chest_mac2 #(
      .A_W     (16),
      .B_W     (17),
      .SUBTRACT(0),
      .SHIFT   (0),
      .OUT_W   (34)
  ) u_point_im (
      .clk   (clk),
      .a     (y_pipe_reg[AT_POINT-1][31:16]),
      .b     (inverse_im),
      .c     (y_pipe_reg[AT_POINT-1][15:0]),
      .d     (inverse_re),
      .result(point_im)
  );

  always @(posedge clk) begin
    eq_half_re_reg    <= shift_clamp18(point_re, shift_pipe_reg[MAC_LAT*2-1]);
    eq_half_im_reg    <= shift_clamp18(point_im, shift_pipe_reg[MAC_LAT*2-1]);
    point_pipe_reg[0] <= {half_sat16(eq_half_re_reg), half_sat16(eq_half_im_reg)};
    for (stage = 1; stage < POINT_DELAY; stage = stage + 1) begin
      point_pipe_reg[stage] <= point_pipe_reg[stage-1];
    end
  end

  // Shift right by a count from -1 up and clamp to 18 bits
  function [17:0] shift_clamp18;
    input [33:0] value;
    input [5:0] shift;
    reg signed [34:0] shifted;
    begin
      if ($signed(shift) < 0) shifted = $signed({value[33], value}) <<< 1;
      else shifted = $signed({value[33], value}) >>> shift;
      if (shifted > 131071) shift_clamp18 = 18'h1FFFF;
      else if (shifted < -131072) shift_clamp18 = 18'h20000;
      else shift_clamp18 = shifted[17:0];
    end
  endfunction

  function [15:0] half_sat16;
    input [17:0] value;
    reg signed [18:0] rounded;
    begin
      rounded = ($signed({value[17], value}) + 19'sd1) >>> 1;
      if (rounded > 32767) half_sat16 = 16'h7FFF;
      else if (rounded < -32768) half_sat16 = 16'h8000;
      else half_sat16 = rounded[15:0];
    end
  endfunction

  // Divide the noise by the channel power, in 2^-30 units
  pvl_mult #(
      .A_W   (17),
      .B_W   (16),
      .SIGNED(0),
      .STAGES(2)
  ) u_noise_power (
      .clk    (clk),
      .a      (noise_pipe_reg[AT_OUTPUT]),
      .b      (recip),
      .product(noise_product)
  );

  always @(posedge clk) begin
    align_shift_reg[AT_OUTPUT+1] <= $signed(
        {1'b0, scale_pipe_reg[AT_OUTPUT-1], 1'b0}
    ) - $signed(
        {2'b00, recip_shift}
    ) + 7'sd12;
    for (stage = AT_OUTPUT + 2; stage <= AT_ALIGN; stage = stage + 1) begin
      align_shift_reg[stage] <= align_shift_reg[stage-1];
    end
    aligned_reg <= align36(noise_product, align_shift_reg[AT_ALIGN]);
  end

  function [INVERSE_W-1:0] align36;
    input [32:0] value;
    input signed [6:0] shift;
    reg [INVERSE_W+21:0] wide;
    begin
      if (shift < 0) begin
        align36 = {{(INVERSE_W - 33) {1'b0}}, value >> (-shift)};
      end else begin
        wide = {{(INVERSE_W - 11) {1'b0}}, value} << shift;
        if (wide[INVERSE_W+21:INVERSE_W] != 22'd0) align36 = {INVERSE_W{1'b1}};
        else align36 = wide[INVERSE_W-1:0];
      end
    end
  endfunction

  // Add the clip and interpolation terms in two halves, the carries one clock later
  wire [INVERSE_W-1:0] clip_term = slot_kq_reg[slot_pipe_reg[AT_SUM-1]] & {INVERSE_W{data_pipe_reg[AT_SUM-1]}};

  always @(posedge clk) begin
    sum_low_reg <= {2'b00, aligned_reg[HALF_W-1:0]} + {2'b00, clip_term[HALF_W-1:0]} +
        {2'b00, interp_term[HALF_W-1:0]};
    sum_high_a_reg <= aligned_reg[INVERSE_W-1:HALF_W];
    sum_high_b_reg <= clip_term[INVERSE_W-1:HALF_W];
    sum_high_c_reg <= interp_term[TERM_W-1:HALF_W];
    inverse_snr_reg <= add_high(sum_high_a_reg, sum_high_b_reg, sum_high_c_reg, sum_low_reg);
  end

  function [INVERSE_W-1:0] add_high;
    input [HALF_W-1:0] high_a;
    input [HALF_W-1:0] high_b;
    input [TERM_W-HALF_W-1:0] high_c;
    input [HALF_W+1:0] low;
    reg [HALF_W+1:0] high;
    begin
      high = {2'b00, high_a} + {2'b00, high_b} + {{(HALF_W + 2 - TERM_W + HALF_W) {1'b0}}, high_c} +
          {{HALF_W{1'b0}}, low[HALF_W+1:HALF_W]};
      if (high[HALF_W+1:HALF_W] != 2'b00) add_high = {INVERSE_W{1'b1}};
      else add_high = {high[HALF_W-1:0], low[HALF_W-1:0]};
    end
  endfunction

  // Normalize the inverse SNR to 24 bits
  function [3:0] trim_of;
    input [INVERSE_W-1:0] value;
    integer position;
    begin
      trim_of = 4'd0;
      for (position = 24; position < INVERSE_W; position = position + 1) begin
        if (value[position]) trim_of = position[3:0] + 4'd9;
      end
    end
  endfunction

  always @(posedge clk) begin
    inverse_hold_reg <= inverse_snr_reg;
    trim_reg <= trim_of(inverse_snr_reg);
    infinite_pipe_reg[AT_NORMAL+1] <= inverse_snr_reg == {INVERSE_W{1'b0}};
    trim_hold_reg <= trim_reg;
    inverse_trim_reg <= trim_inverse(inverse_hold_reg, trim_reg);
    for (stage = AT_NORMAL + 2; stage <= AT_FLOAT; stage = stage + 1) begin
      infinite_pipe_reg[stage] <= infinite_pipe_reg[stage-1];
    end
    trim_pipe_reg[AT_INVERT+1] <= trim_hold_reg;
    for (stage = AT_INVERT + 2; stage <= AT_FLOAT; stage = stage + 1) begin
      trim_pipe_reg[stage] <= trim_pipe_reg[stage-1];
    end
  end

  // The trim leaves nothing above bit 23.
  // verilator lint_off UNUSEDSIGNAL
  function [23:0] trim_inverse;
    input [INVERSE_W-1:0] value;
    input [3:0] trim;
    reg [INVERSE_W-1:0] shifted;
    begin
      shifted = value >> trim;
      trim_inverse = (value == {INVERSE_W{1'b0}}) ? 24'd1 : shifted[23:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  pvl_recip #(
      .TAG_W(1)
  ) u_recip_snr (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(valid_pipe_reg[AT_INVERT-1]),
      .s_value(inverse_trim_reg),
      .s_tag  (1'b0),
      .m_valid(snr_recip_valid),
      .m_recip(snr_recip),
      .m_shift(snr_shift),
      .m_tag  (snr_recip_tag)
  );

  // Pack the effective SNR as an unsigned float
  // Bit 14 of the reciprocal is the leading one, and the rounded fraction stays below 2^12.
  // verilator lint_off UNUSEDSIGNAL
  function [15:0] snr_float;
    input [15:0] recip_value;
    input [4:0] recip_shift_value;
    input [3:0] trim;
    reg [14:0] fraction;
    reg signed [7:0] exponent;
    begin
      fraction = ({1'b0, recip_value[13:0]} + 15'd4) >> 3;
      if (recip_value[15] || fraction[11]) begin
        exponent = 8'sd38 - $signed({3'b000, recip_shift_value}) - $signed({4'b0000, trim});
        fraction = 15'd0;
      end else begin
        exponent = 8'sd37 - $signed({3'b000, recip_shift_value}) - $signed({4'b0000, trim});
      end
      if (exponent > 8'sd31) snr_float = 16'hFFFF;
      else snr_float = {exponent[4:0], fraction[10:0]};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    snr_pipe_reg[0] <= infinite_pipe_reg[AT_FLOAT] ? 16'hFFFF : snr_float(
        snr_recip, snr_shift, trim_pipe_reg[AT_FLOAT]
    );
    for (stage = 1; stage < SNR_DELAY; stage = stage + 1) begin
      snr_pipe_reg[stage] <= snr_pipe_reg[stage-1];
    end
  end


  // Output
  assign meta_out = meta_pipe_reg[LATENCY-2];
  assign even_bin = (ACO_BUILD != 0) && !meta_out[META_W-`PVL_K_W];

  always @(posedge clk) begin
    m_k     <= meta_out[META_W-1:META_W-`PVL_K_W];
    m_first <= meta_out[`PVL_STAG_W+1];
    m_last  <= meta_out[`PVL_STAG_W];
    m_tag   <= meta_out[`PVL_STAG_W-1:0];
    if (even_bin || zero_pipe_reg[LATENCY-2]) begin
      m_re  <= 16'd0;
      m_im  <= 16'd0;
      m_snr <= 16'd0;
    end else begin
      m_re  <= point_pipe_reg[POINT_DELAY-1][31:16];
      m_im  <= point_pipe_reg[POINT_DELAY-1][15:0];
      m_snr <= snr_pipe_reg[SNR_DELAY-1];
    end
  end

endmodule
