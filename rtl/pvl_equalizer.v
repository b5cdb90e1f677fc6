// Zero-forcing equalizer
`include "pvl_defs.vh"

module pvl_equalizer #(
    parameter ACO_BUILD = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    // verilator lint_off UNUSEDSIGNAL
    // The configuration and the window statistics feed the MMSE and
    // clipping terms, which are not built in the zero-forcing release.
    input  wire [ `PVL_CFG_W-1:0] cfg_new,
    input  wire [ `PVL_CFG_W-1:0] cfg_old,
    input  wire                   cfg_epoch,
    input  wire                   mv_valid,
    input  wire [           15:0] mv_mean,
    input  wire [           31:0] mv_var,
    input  wire [`PVL_STAG_W-1:0] mv_tag,
    // verilator lint_on UNUSEDSIGNAL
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
    output reg                    m_valid,
    output reg  [   `PVL_K_W-1:0] m_k,
    output reg  [           15:0] m_re,
    output reg  [           15:0] m_im,
    output reg  [           15:0] m_snr,
    output reg                    m_first,
    output reg                    m_last,
    output reg  [`PVL_STAG_W-1:0] m_tag
);

  localparam LATENCY = 36;
  localparam META_W = `PVL_K_W + 2 + `PVL_STAG_W;
  localparam PHASE_W = 27;
  localparam MAC_LAT = 4;
  localparam ROTATE_LAT = 6;
  localparam RECIP_LAT = `PVL_RECIP_LAT;
  localparam LENGTH_W = 5;

  // Stage timing, in clocks after the bin arrives
  localparam AT_ROTATE = 4;
  localparam AT_CHANNEL = AT_ROTATE + ROTATE_LAT;
  localparam AT_SCALE = AT_CHANNEL + MAC_LAT;
  localparam AT_POWER = AT_SCALE + 2;
  localparam AT_RECIP = AT_POWER + MAC_LAT;
  localparam AT_OUTPUT = AT_RECIP + RECIP_LAT;
  localparam AT_INVERSE = AT_OUTPUT;
  localparam AT_POINT = AT_INVERSE + MAC_LAT;
  localparam AT_NOISE = 2 + RECIP_LAT;
  localparam SNR_DELAY = LATENCY - AT_RECIP - 4;

  // Pilot values of the symbol
  reg        [              15:0] pending_gain_re_reg;
  reg        [              15:0] pending_gain_im_reg;
  reg        [              15:0] pending_slope_reg;
  reg        [              15:0] active_gain_re_reg;
  reg        [              15:0] active_gain_im_reg;
  reg        [              15:0] active_slope_reg;

  // Pipeline
  reg        [       LATENCY-1:0] valid_pipe_reg;
  reg        [        META_W-1:0] meta_pipe_reg       [          0:LATENCY-1];
  reg        [              31:0] y_pipe_reg          [         0:AT_POINT-1];
  reg        [              31:0] h_pipe_reg          [       0:AT_CHANNEL-1];
  reg        [              31:0] gain_pipe_reg       [        0:AT_ROTATE-1];
  reg        [              15:0] noise_reg;
  reg signed [              16:0] timing_reg;
  reg        [      `PVL_K_W-1:0] k_reg;
  reg signed [       PHASE_W-1:0] phase_product_reg;
  // The angle wraps modulo 2^16, so the high product bits are not used.
  // verilator lint_off UNUSEDSIGNAL
  reg signed [       PHASE_W-1:0] phase_hold_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg        [              15:0] phase_reg;
  reg        [              15:0] heff_re_reg;
  reg        [              15:0] heff_im_reg;
  reg        [              15:0] magnitude_reg;
  reg        [              15:0] scaled_re_reg;
  reg        [              15:0] scaled_im_reg;
  reg        [LATENCY-2:AT_SCALE] zero_pipe_reg;
  reg        [      LENGTH_W-1:0] scale_pipe_reg      [ AT_SCALE+1:AT_OUTPUT];
  reg        [              31:0] scaled_pipe_reg     [AT_POWER:AT_INVERSE-1];
  reg signed [               5:0] shift_pipe_reg      [        0:MAC_LAT*2-1];
  reg        [              15:0] noise_recip_pipe_reg[    AT_NOISE:AT_RECIP];
  reg        [               4:0] noise_shift_pipe_reg[    AT_NOISE:AT_RECIP];
  reg        [ AT_RECIP:AT_NOISE] noise_zero_pipe_reg;
  reg        [              17:0] eq_half_re_reg;
  reg        [              17:0] eq_half_im_reg;
  reg        [              31:0] snr_product_reg;
  reg        [              31:0] snr_hold_reg;
  reg signed [               6:0] snr_shift_reg;
  reg signed [               6:0] snr_shift_hold_reg;
  reg        [              16:0] snr_half_reg;
  reg                             snr_saturate_reg;
  reg        [              15:0] snr_pipe_reg        [        0:SNR_DELAY-1];
  reg                             noise_zero_reg;
  reg                             noise_zero_hold_reg;

  wire       [              15:0] bulk;
  wire                            use_pending;
  wire       [              15:0] gain_re;
  wire       [              15:0] gain_im;
  wire       [              15:0] slope;
  wire       [              15:0] weight_re;
  wire       [              15:0] weight_im;
  wire       [              15:0] channel_re;
  wire       [              15:0] channel_im;
  wire       [              23:0] power;
  wire       [              16:0] inverse_re;
  wire       [              16:0] inverse_im;
  wire       [              33:0] point_re;
  wire       [              33:0] point_im;
  // The pipeline has a fixed timing, so the valid and tag outputs of the
  // reciprocals and the rounding bits of the angle are not used.
  // verilator lint_off UNUSEDSIGNAL
  wire                            recip_valid;
  wire                            recip_tag;
  wire                            noise_recip_valid;
  wire       [              23:0] phase_rounded;
  // verilator lint_on UNUSEDSIGNAL
  wire       [              15:0] recip;
  wire       [               4:0] recip_shift;
  wire       [              15:0] noise_recip;
  wire       [               4:0] noise_shift;
  wire                            noise_zero;
  wire       [        META_W-1:0] meta_out;
  wire                            even_bin;
  integer                         stage;

  // Take the pilot values at the first bin of a symbol
  assign bulk        = s_tag[`PVL_STAG_BULK];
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
    gain_pipe_reg[0] <= {gain_re, gain_im};
    h_pipe_reg[0]    <= {s_h_re, s_h_im};
    y_pipe_reg[0]    <= {s_y_re, s_y_im};
    for (stage = 1; stage < AT_ROTATE; stage = stage + 1) begin
      gain_pipe_reg[stage] <= gain_pipe_reg[stage-1];
    end
    for (stage = 1; stage < AT_CHANNEL; stage = stage + 1) begin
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

  // Effective channel
  pvl_chest_mac2 #(
      .SUBTRACT(1),
      .SHIFT   (14),
      .OUT_W   (16)
  ) u_channel_re (
      .clk   (clk),
      .a     (h_pipe_reg[AT_CHANNEL-1][31:16]),
      .b     (weight_re),
      .c     (h_pipe_reg[AT_CHANNEL-1][15:0]),
      .d     (weight_im),
      .result(channel_re)
  );

  pvl_chest_mac2 #(
      .SUBTRACT(0),
      .SHIFT   (14),
      .OUT_W   (16)
  ) u_channel_im (
      .clk   (clk),
      .a     (h_pipe_reg[AT_CHANNEL-1][31:16]),
      .b     (weight_im),
      .c     (h_pipe_reg[AT_CHANNEL-1][15:0]),
      .d     (weight_re),
      .result(channel_im)
  );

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

  pvl_recip #(
      .TAG_W(1)
  ) u_recip_noise (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(valid_pipe_reg[0]),
      .s_value((noise_reg == 16'd0) ? 24'd1 : {8'd0, noise_reg}),
      .s_tag  (noise_reg == 16'd0),
      .m_valid(noise_recip_valid),
      .m_recip(noise_recip),
      .m_shift(noise_shift),
      .m_tag  (noise_zero)
  );

  always @(posedge clk) begin
    noise_recip_pipe_reg[AT_NOISE] <= noise_recip;
    noise_shift_pipe_reg[AT_NOISE] <= noise_shift;
    noise_zero_pipe_reg[AT_NOISE]  <= noise_zero;
    for (stage = AT_NOISE + 1; stage <= AT_RECIP; stage = stage + 1) begin
      noise_recip_pipe_reg[stage] <= noise_recip_pipe_reg[stage-1];
      noise_shift_pipe_reg[stage] <= noise_shift_pipe_reg[stage-1];
      noise_zero_pipe_reg[stage]  <= noise_zero_pipe_reg[stage-1];
    end
  end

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
    eq_half_re_reg <= shift_clamp18(point_re, shift_pipe_reg[MAC_LAT*2-1]);
    eq_half_im_reg <= shift_clamp18(point_im, shift_pipe_reg[MAC_LAT*2-1]);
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

  // Effective SNR
  always @(posedge clk) begin
    snr_product_reg <= power[23:8] * noise_recip_pipe_reg[AT_RECIP];
    snr_shift_reg <= $signed(
        {1'b0, scale_pipe_reg[AT_RECIP-1], 1'b0}
    ) + $signed(
        {2'b00, noise_shift_pipe_reg[AT_RECIP]}
    ) - 7'sd2;
    noise_zero_reg <= noise_zero_pipe_reg[AT_RECIP];
    noise_zero_hold_reg <= noise_zero_reg;
    snr_hold_reg <= snr_product_reg;
    snr_shift_hold_reg <= snr_shift_reg;
    snr_saturate_reg <= (snr_shift_hold_reg < 0) || noise_zero_hold_reg;
    if (snr_shift_hold_reg <= 0)
      snr_half_reg <= (snr_hold_reg > 32'd65535) ? 17'h1FFFF : {snr_hold_reg[15:0], 1'b0};
    else snr_half_reg <= usat17(snr_hold_reg >> (snr_shift_hold_reg - 1));
    snr_pipe_reg[0] <= snr_saturate_reg ? 16'hFFFF : usat16_half(snr_half_reg);
    for (stage = 1; stage < SNR_DELAY; stage = stage + 1) begin
      snr_pipe_reg[stage] <= snr_pipe_reg[stage-1];
    end
  end

  function [16:0] usat17;
    input [31:0] value;
    begin
      usat17 = (value > 32'h1FFFF) ? 17'h1FFFF : value[16:0];
    end
  endfunction

  function [15:0] usat16_half;
    input [16:0] value;
    reg [17:0] rounded;
    begin
      rounded     = ({1'b0, value} + 18'd1) >> 1;
      usat16_half = (rounded > 18'd65535) ? 16'hFFFF : rounded[15:0];
    end
  endfunction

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
      m_re  <= half_sat16(eq_half_re_reg);
      m_im  <= half_sat16(eq_half_im_reg);
      m_snr <= snr_pipe_reg[SNR_DELAY-1];
    end
  end

endmodule
