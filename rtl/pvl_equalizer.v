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
    input  wire [           29:0] pg_gain_var,
    input  wire [           29:0] pg_slope_var,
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
  localparam AT_POWER = AT_SCALE + 2;
  localparam AT_RECIP = AT_POWER + MAC_LAT;
  localparam AT_OUTPUT = AT_RECIP + RECIP_LAT;
  localparam AT_INVERSE = AT_OUTPUT + 1;
  localparam AT_POINT = AT_INVERSE + MAC_LAT + 1;
  localparam AT_ALIGN = AT_OUTPUT + 2;
  localparam AT_SUM = AT_ALIGN + 1;
  localparam AT_NORMAL = AT_SUM + 2;
  localparam AT_INVERT = AT_NORMAL + 2;
  localparam POINT_DELAY = LATENCY - AT_POINT - 6;
  localparam SHIFT_DELAY = AT_POINT + MAC_LAT - AT_OUTPUT;
  localparam INVERSE_W = 36;
  localparam [15:0] RATIO_ONE = 16'd16384;
  localparam AT_RATE = 4;
  localparam AT_TERM = AT_SUM - 4;
  localparam RATE_SQUARE_W = 18;
  localparam RATE_W = 18;
  localparam SQUARE_LAT = 3;
  localparam TERM_W = 26;
  localparam TRACK_LAT = 8;
  localparam AT_TRACK = AT_SUM - 1 - TRACK_LAT;

  `include "pvl_eq_interp_table.vh"
  `include "pvl_eq_leak_table.vh"

  // Pipeline
  reg        [       LATENCY-1:0] valid_pipe_reg;
  reg        [        META_W-1:0] meta_pipe_reg           [          0:LATENCY-1];
  reg        [              31:0] y_pipe_reg              [         0:AT_POINT-2];
  reg        [      `PVL_K_W-1:0] k_reg;
  reg        [              15:0] heff_re_reg;
  reg        [              15:0] heff_im_reg;
  reg        [              15:0] magnitude_reg;
  reg        [              15:0] scaled_re_reg;
  reg        [              15:0] scaled_im_reg;
  reg        [LATENCY-2:AT_SCALE] zero_pipe_reg;
  reg        [      LENGTH_W-1:0] scale_pipe_reg          [ AT_SCALE+1:AT_OUTPUT];
  reg        [              31:0] scaled_pipe_reg         [AT_POWER:AT_INVERSE-1];
  reg signed [               5:0] shift_pipe_reg          [      0:SHIFT_DELAY-1];
  reg        [              31:0] point_pipe_reg          [      0:POINT_DELAY-1];
  reg        [              17:0] eq_half_re_reg;
  reg        [              17:0] eq_half_im_reg;

  // Clip slots, one per symbol parity
  reg        [              15:0] slot_ratio_reg          [                  0:1];
  reg        [     INVERSE_W-1:0] slot_kq_reg             [                  0:1];
  reg        [       LATENCY-1:0] slot_pipe_reg;
  reg        [       LATENCY-1:0] data_pipe_reg;
  reg        [       AT_TERM-1:0] header_pipe_reg;
  reg        [        AT_TRACK:0] track_pipe_reg;

  // Operand copies, one per multiplier, kept apart in synthesis to cut the
  // fan-out of the registers that feed several multipliers
  (* keep *)reg        [        RATE_W-1:0] rate_a_reg;
  (* keep *)reg        [        RATE_W-1:0] rate_b_reg;
  (* keep *)reg        [              15:0] recip_re_reg;
  (* keep *)reg        [              15:0] recip_im_reg;
  (* keep *)reg        [              31:0] y_point_re_reg;
  (* keep *)reg        [              31:0] y_point_im_reg;
  (* keep *)reg        [              16:0] inverse_re_point_re_reg;
  (* keep *)reg        [              16:0] inverse_re_point_im_reg;
  (* keep *)reg        [              16:0] inverse_im_point_re_reg;
  (* keep *)reg        [              16:0] inverse_im_point_im_reg;

  // Interpolation term
  reg        [ RATE_SQUARE_W-1:0] rate_slot_reg           [                  0:1];
  reg        [               1:0] rate_negative_slot_reg;
  reg        [ RATE_SQUARE_W-1:0] rate_header_reg;
  reg        [       AT_RATE-1:0] rate_first_pipe_reg;
  reg        [       AT_RATE-1:0] rate_header_pipe_reg;
  reg                             rate_over_reg;
  reg        [    SQUARE_LAT-1:0] rate_over_pipe_reg;
  reg                             rate_negative_reg;
  reg        [    SQUARE_LAT-1:0] rate_negative_pipe_reg;
  reg        [              23:0] interp_lookup_reg;
  reg        [              23:0] leak_lookup_reg;
  reg        [              23:0] interp_table_reg;
  reg        [ RATE_SQUARE_W-1:0] interp_rate_reg;

  wire       [              15:0] bulk;
  wire       [              15:0] channel_re;
  wire       [              15:0] channel_im;
  wire       [              23:0] power;
  wire       [              16:0] inverse_re;
  wire       [              16:0] inverse_im;
  wire       [              33:0] point_re;
  wire       [              33:0] point_im;
  // The pipeline has a fixed timing, so the valid and tag outputs of the
  // power reciprocal are not used.
  // verilator lint_off UNUSEDSIGNAL
  wire                            recip_valid;
  wire                            recip_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire       [              15:0] recip;
  wire       [               4:0] recip_shift;
  // Only a few fields of the configuration are used.
  // verilator lint_off UNUSEDSIGNAL
  wire       [    `PVL_CFG_W-1:0] cfg_bin;
  // verilator lint_on UNUSEDSIGNAL
  wire       [              15:0] ratio;
  wire                            data_bin;
  wire                            header_bin;
  wire       [               9:0] leak_index;
  wire       [      `PVL_K_W-1:0] term_k;
  reg        [              23:0] data_leak;
  reg        [              23:0] header_leak;
  wire       [              23:0] rate_magnitude;
  wire                            rate_used;
  // The squared rate keeps bits 35 to 18, and the term the product from bit 16 up.
  // verilator lint_off UNUSEDSIGNAL
  wire       [      2*RATE_W-1:0] rate_square;
  wire       [              41:0] interp_product;
  // verilator lint_on UNUSEDSIGNAL
  wire       [        TERM_W-1:0] interp_term;
  // Only the parity of the symbol number selects a slot.
  // verilator lint_off UNUSEDSIGNAL
  wire       [ `PVL_SYMNUM_W-1:0] bin_symbol;
  wire       [ `PVL_SYMNUM_W-1:0] clip_symbol;
  // verilator lint_on UNUSEDSIGNAL
  wire                            bin_parity;
  wire                            clip_parity;
  wire                            eq_clip_valid;
  wire       [              15:0] eq_clip_ratio;
  wire       [     INVERSE_W-1:0] eq_clip_kq;
  wire       [   `PVL_STAG_W-1:0] eq_clip_tag;
  wire       [              15:0] snr;
  wire       [        META_W-1:0] meta_out;
  wire       [              32:0] track_term;
  wire                            even_bin;
  integer                         stage;

  // Take the bulk fraction of the bin
  assign bulk        = s_tag[`PVL_STAG_BULK];

  // Read the ratio of a DATA bin from its symbol's slot
  assign bin_symbol  = s_tag[`PVL_STAG_SYMBOL];
  assign clip_symbol = eq_clip_tag[`PVL_STAG_SYMBOL];
  assign bin_parity  = bin_symbol[0];
  assign clip_parity = clip_symbol[0];
  assign data_bin    = s_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA;
  assign header_bin  = s_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER;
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

  // Square the rate at a DATA or HEADER symbol's first bin
  // A rate of 2^18 or more squares to 2^36 or more, which saturates the kept
  // bits, so only the low 18 bits are multiplied and the rest is a flag.
  assign rate_magnitude = sco_rate[23] ? (~sco_rate + 24'd1) : sco_rate;

  assign rate_used = (data_bin || header_bin) && s_first && cfg_bin[`PVL_CFG_MMSE_EN]
      && cfg_bin[`PVL_CFG_SCO_EN];

  always @(posedge clk) begin
    rate_a_reg <= rate_used ? rate_magnitude[RATE_W-1:0] : {RATE_W{1'b0}};
    rate_b_reg <= rate_used ? rate_magnitude[RATE_W-1:0] : {RATE_W{1'b0}};
    rate_over_reg <= rate_used && rate_magnitude[23:RATE_W] != {(24 - RATE_W) {1'b0}};
    rate_over_pipe_reg <= {rate_over_pipe_reg[SQUARE_LAT-2:0], rate_over_reg};
    rate_negative_reg <= rate_used && sco_rate[23];
    rate_negative_pipe_reg <= {rate_negative_pipe_reg[SQUARE_LAT-2:0], rate_negative_reg};
    if (!rst_n || flush) begin
      rate_first_pipe_reg  <= {AT_RATE{1'b0}};
      rate_header_pipe_reg <= {AT_RATE{1'b0}};
    end else begin
      rate_first_pipe_reg <= {rate_first_pipe_reg[AT_RATE-2:0], s_valid && data_bin && s_first};
      rate_header_pipe_reg <= {rate_header_pipe_reg[AT_RATE-2:0], s_valid && header_bin && s_first};
    end
  end

  pvl_mult #(
      .A_W   (RATE_W),
      .B_W   (RATE_W),
      .SIGNED(0),
      .STAGES(SQUARE_LAT)
  ) u_rate_square (
      .clk    (clk),
      .a      (rate_a_reg),
      .b      (rate_b_reg),
      .product(rate_square)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rate_slot_reg[0]       <= {RATE_SQUARE_W{1'b0}};
      rate_slot_reg[1]       <= {RATE_SQUARE_W{1'b0}};
      rate_negative_slot_reg <= 2'b00;
      rate_header_reg        <= {RATE_SQUARE_W{1'b0}};
    end else begin
      if (rate_first_pipe_reg[AT_RATE-1]) begin
        rate_slot_reg[slot_pipe_reg[AT_RATE-1]] <= rate_over_pipe_reg[SQUARE_LAT-1] ?
            {RATE_SQUARE_W{1'b1}} : rate_square[35:18];
        rate_negative_slot_reg[slot_pipe_reg[AT_RATE-1]] <= rate_negative_pipe_reg[SQUARE_LAT-1];
      end
      if (rate_header_pipe_reg[AT_RATE-1]) begin
        rate_header_reg <= rate_over_pipe_reg[SQUARE_LAT-1] ?
            {RATE_SQUARE_W{1'b1}} : rate_square[35:18];
      end
    end
  end

  // Look up the interpolation error and the drift leakage of the subcarrier
  // A DATA bin takes the leakage half of its rate's sign. The sums stay
  // below 2^24, which the table generator checks.
  assign term_k = meta_pipe_reg[AT_TERM-2][META_W-1:META_W-`PVL_K_W];
  assign leak_index = {
    data_pipe_reg[AT_TERM-2] && rate_negative_slot_reg[slot_pipe_reg[AT_TERM-2]], term_k
  };

  always @(*) begin
    if (ACO_BUILD != 0) begin
      data_leak   = leak_residual_aco(leak_index);
      header_leak = header_drift_aco(leak_index);
    end else begin
      data_leak   = leak_residual_dco(leak_index);
      header_leak = header_drift_dco(leak_index);
    end
  end

  always @(posedge clk) begin
    interp_lookup_reg <= data_pipe_reg[AT_TERM-2] ? interp_error(term_k) : 24'd0;
    if (data_pipe_reg[AT_TERM-2]) leak_lookup_reg <= data_leak;
    else if (header_pipe_reg[AT_TERM-2]) leak_lookup_reg <= header_leak;
    else leak_lookup_reg <= 24'd0;
  end

  always @(posedge clk) begin
    interp_table_reg <= interp_lookup_reg + leak_lookup_reg;
    if (data_pipe_reg[AT_TERM-1]) interp_rate_reg <= rate_slot_reg[slot_pipe_reg[AT_TERM-1]];
    else if (header_pipe_reg[AT_TERM-1]) interp_rate_reg <= rate_header_reg;
    else interp_rate_reg <= {RATE_SQUARE_W{1'b0}};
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
    slot_pipe_reg   <= {slot_pipe_reg[LATENCY-2:0], bin_parity};
    data_pipe_reg   <= {data_pipe_reg[LATENCY-2:0], data_bin};
    header_pipe_reg <= {header_pipe_reg[AT_TERM-2:0], header_bin};
    track_pipe_reg  <= {track_pipe_reg[AT_TRACK-1:0], data_bin && cfg_bin[`PVL_CFG_MMSE_EN]};
  end

  // Add the error of the tracked pilot values to the SNR of a DATA bin
  pvl_eq_track_term u_track_term (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .pg_valid    (pg_valid),
      .pg_gain_var (pg_gain_var),
      .pg_slope_var(pg_slope_var),
      .s_valid     (s_valid),
      .s_first     (s_first),
      .s_data      (data_bin),
      .s_parity    (bin_parity),
      .term_k      (meta_pipe_reg[AT_TRACK][META_W-1:META_W-`PVL_K_W]),
      .term_parity (slot_pipe_reg[AT_TRACK]),
      .term_used   (track_pipe_reg[AT_TRACK]),
      .m_term      (track_term)
  );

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
    if (!rst_n) begin
      for (stage = 0; stage < LATENCY; stage = stage + 1) begin
        meta_pipe_reg[stage] <= {META_W{1'b0}};
      end
    end else begin
      meta_pipe_reg[0] <= {s_k, s_first, s_last, s_tag};
      for (stage = 1; stage < LATENCY; stage = stage + 1) begin
        meta_pipe_reg[stage] <= meta_pipe_reg[stage-1];
      end
    end
  end

  // Delay the subcarrier index for the angle and the window
  always @(posedge clk) begin
    k_reg <= s_k;
  end

  always @(posedge clk) begin
    y_pipe_reg[0] <= {s_y_re, s_y_im};
    for (stage = 1; stage < AT_POINT - 1; stage = stage + 1) begin
      y_pipe_reg[stage] <= y_pipe_reg[stage-1];
    end
    y_point_re_reg <= y_pipe_reg[AT_POINT-2];
    y_point_im_reg <= y_pipe_reg[AT_POINT-2];
  end

  // Weight the channel by the rotated gain and the Bussgang ratio
  pvl_eq_weight u_weight (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .pg_valid    (pg_valid),
      .pg_gain_re  (pg_gain_re),
      .pg_gain_im  (pg_gain_im),
      .pg_slope    (pg_slope),
      .s_valid     (s_valid),
      .s_first     (s_first),
      .s_bulk      (bulk),
      .s_h_re      (s_h_re),
      .s_h_im      (s_h_im),
      .s_ratio     (ratio),
      .bin_k       (k_reg),
      .m_channel_re(channel_re),
      .m_channel_im(channel_im)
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
    if (!rst_n) begin
      zero_pipe_reg <= {(LATENCY - 1 - AT_SCALE) {1'b0}};
    end else begin
      zero_pipe_reg[AT_SCALE] <= (channel_re == 16'd0) && (channel_im == 16'd0);
      for (stage = AT_SCALE + 1; stage <= LATENCY - 2; stage = stage + 1) begin
        zero_pipe_reg[stage] <= zero_pipe_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    heff_re_reg <= channel_re;
    heff_im_reg <= channel_im;
    magnitude_reg <= (channel_re ^ {16{channel_re[15]}}) | (channel_im ^ {16{channel_im[15]}});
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

  // Reciprocal of the channel power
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

  // Inverse channel
  always @(posedge clk) begin
    scaled_pipe_reg[AT_POWER] <= {scaled_re_reg, scaled_im_reg};
    for (stage = AT_POWER + 1; stage < AT_INVERSE; stage = stage + 1) begin
      scaled_pipe_reg[stage] <= scaled_pipe_reg[stage-1];
    end
    shift_pipe_reg[0] <= $signed(
        {1'b0, recip_shift}
    ) - 6'sd6 - $signed(
        {1'b0, scale_pipe_reg[AT_OUTPUT-1]}
    );
    for (stage = 1; stage < SHIFT_DELAY; stage = stage + 1) begin
      shift_pipe_reg[stage] <= shift_pipe_reg[stage-1];
    end
    recip_re_reg <= recip;
    recip_im_reg <= recip;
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
      .b     ({1'b0, recip_re_reg}),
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
      .d     ({1'b0, recip_im_reg}),
      .result(inverse_im)
  );

  // Equalized point
  always @(posedge clk) begin
    inverse_re_point_re_reg <= inverse_re;
    inverse_re_point_im_reg <= inverse_re;
    inverse_im_point_re_reg <= inverse_im;
    inverse_im_point_im_reg <= inverse_im;
  end

  pvl_chest_mac2 #(
      .A_W     (16),
      .B_W     (17),
      .SUBTRACT(1),
      .SHIFT   (0),
      .OUT_W   (34)
  ) u_point_re (
      .clk   (clk),
      .a     (y_point_re_reg[31:16]),
      .b     (inverse_re_point_re_reg),
      .c     (y_point_re_reg[15:0]),
      .d     (inverse_im_point_re_reg),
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
      .a     (y_point_im_reg[31:16]),
      .b     (inverse_im_point_im_reg),
      .c     (y_point_im_reg[15:0]),
      .d     (inverse_re_point_im_reg),
      .result(point_im)
  );

  always @(posedge clk) begin
    eq_half_re_reg    <= shift_clamp18(point_re, shift_pipe_reg[SHIFT_DELAY-1]);
    eq_half_im_reg    <= shift_clamp18(point_im, shift_pipe_reg[SHIFT_DELAY-1]);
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
      if (shifted[34:17] != {18{shifted[17]}}) shift_clamp18 = shifted[34] ? 18'h20000 : 18'h1FFFF;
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

  // Clip term of the bin's symbol
  wire [INVERSE_W-1:0] clip_term = slot_kq_reg[slot_pipe_reg[AT_SUM-1]] & {INVERSE_W{data_pipe_reg[AT_SUM-1]}};

  // Inverse SNR with the estimation, clip and interpolation terms
  pvl_eq_inverse #(
      .ACO_BUILD(ACO_BUILD),
      .LATENCY  (LATENCY),
      .AT_OUTPUT(AT_OUTPUT)
  ) u_inverse (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_noise     (s_noise),
      .s_mmse_en   (cfg_bin[`PVL_CFG_MMSE_EN]),
      .s_smooth    (cfg_bin[`PVL_CFG_SMOOTH]),
      .bin_k       (k_reg),
      .recip       (recip),
      .recip_shift (recip_shift),
      .scale       (scale_pipe_reg[AT_OUTPUT-1]),
      .clip_term   (clip_term),
      .interp_term (interp_term),
      .track_term  (track_term),
      .invert_valid(valid_pipe_reg[AT_INVERT-1]),
      .snr         (snr)
  );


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
      m_snr <= snr;
    end
  end

endmodule

