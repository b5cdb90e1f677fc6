// Training slopes, initial rate and fine offset
`include "pvl_defs.vh"

module pvl_chest_fine (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        s_slope_valid,
    input  wire [ 1:0] s_slope_source,
    input  wire [39:0] s_slope_re,
    input  wire [39:0] s_slope_im,
    input  wire        s_span_valid,
    input  wire [39:0] s_span_re,
    input  wire [39:0] s_span_im,
    input  wire        s_fit,
    input  wire [23:0] s_rate,
    // The header no longer enters the fit, so its bulk fraction is unused.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [15:0] s_header_bulk,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [ 5:0] s_backoff,
    output reg         m_angles_valid,
    output reg  [15:0] m_angle1,
    output reg  [15:0] m_delta,
    output reg         m_init_valid,
    output reg  [23:0] m_init_rate,
    output reg         m_fine_valid,
    output reg  [15:0] m_fine_offset
);

  localparam SUM_W = 40;
  localparam LENGTH_W = 6;
  localparam ROTATE_LAT = 6;
  localparam signed [15:0] RATE_GAIN = -16'sd964;
  localparam [3:0] RATE_LAT = 4'd5;
  localparam DELAY_W = 19;
  localparam signed [11:0] BODY_SPAN = 12'sd1023;

  // Slope sources
  localparam [1:0] SOURCE_TRAIN1 = 2'd0;
  localparam [1:0] SOURCE_TRAIN2 = 2'd1;
  localparam [1:0] SOURCE_HEADER = 2'd2;

  // Control states
  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_ANGLE1 = 4'd1;
  localparam [3:0] STATE_ANGLE2 = 4'd2;
  localparam [3:0] STATE_RATE = 4'd3;
  localparam [3:0] STATE_SCALE = 4'd4;
  localparam [3:0] STATE_SHIFT = 4'd5;
  localparam [3:0] STATE_ROTATE = 4'd6;
  localparam [3:0] STATE_SUM = 4'd7;
  localparam [3:0] STATE_FIT_ANGLE = 4'd8;
  localparam [3:0] STATE_OFFSET = 4'd9;
  localparam [3:0] STATE_SPAN1 = 4'd10;
  localparam [3:0] STATE_SPAN2 = 4'd11;
  localparam [3:0] STATE_FIT_SPAN = 4'd12;
  localparam [3:0] STATE_BLEND = 4'd13;
  localparam [3:0] STATE_UNWRAP = 4'd14;

  reg         [         3:0] state_reg;
  reg         [         3:0] count_reg;
  reg                        have_angle1_reg;
  reg         [        15:0] span_angle1_reg;
  reg         [   SUM_W-1:0] span1_re_reg;
  reg         [   SUM_W-1:0] span1_im_reg;
  reg         [   SUM_W-1:0] span2_re_reg;
  reg         [   SUM_W-1:0] span2_im_reg;
  reg                        prefit_reg;
  reg         [        15:0] training_fine_reg;
  reg         [   SUM_W-1:0] p1_re_reg;
  reg         [   SUM_W-1:0] p1_im_reg;
  reg         [   SUM_W-1:0] p2_re_reg;
  reg         [   SUM_W-1:0] p2_im_reg;
  reg         [LENGTH_W-1:0] scale_reg;
  reg         [LENGTH_W-1:0] span_scale_reg;
  reg signed  [        15:0] n1_re_reg;
  reg signed  [        15:0] n1_im_reg;
  reg signed  [        15:0] n2_re_reg;
  reg signed  [        15:0] n2_im_reg;
  reg signed  [        15:0] m1_re_reg;
  reg signed  [        15:0] m1_im_reg;
  reg signed  [        15:0] m2_re_reg;
  reg signed  [        15:0] m2_im_reg;
  reg         [        15:0] phase2_reg;
  reg         [        15:0] span_phase2_reg;
  // Only the carry of the low half reaches the angle.
  // verilator lint_off UNUSEDSIGNAL
  reg         [        14:0] phase2_low_reg;
  reg         [        11:0] span_phase2_low_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg         [        15:0] rotate_angle_reg;
  reg         [        15:0] rotate_re_reg;
  reg         [        15:0] rotate_im_reg;
  reg signed  [        15:0] r2_re_reg;
  reg signed  [        15:0] r2_im_reg;
  reg signed  [        15:0] s2_re_reg;
  reg signed  [        15:0] s2_im_reg;
  reg                        angle_start_reg;
  reg         [   SUM_W-1:0] angle_re_reg;
  reg         [   SUM_W-1:0] angle_im_reg;
  reg signed  [        15:0] difference_reg;
  reg         [        15:0] fit_angle_reg;
  reg signed  [        15:0] residual_reg;
  reg         [        15:0] correction_reg;
  reg         [ DELAY_W-1:0] delay_reg;
  reg signed  [        23:0] referral_rate_reg;
  reg signed  [        11:0] referral_span_reg;
  reg signed  [        35:0] referral_product_reg;
  // Product bits below 2^17 fall away in the floor.
  // verilator lint_off UNUSEDSIGNAL
  reg signed  [        35:0] referral_hold_reg;
  // verilator lint_on UNUSEDSIGNAL

  wire                       angle_valid;
  wire        [        15:0] angle;
  wire        [        15:0] rotated_re;
  wire        [        15:0] rotated_im;
  wire        [   SUM_W-1:0] magnitude;
  wire        [LENGTH_W-1:0] length;
  wire        [   SUM_W-1:0] span_magnitude;
  wire        [LENGTH_W-1:0] span_length;
  wire        [        23:0] fit_rate;
  wire        [        14:0] phase2_low;
  wire        [        15:0] phase2_high;
  wire        [        11:0] span_phase2_low;
  wire        [        15:0] span_phase2_high;
  wire        [ DELAY_W-1:0] coarse_delay;
  wire signed [   DELAY_W:0] negated;
  wire signed [        18:0] referral;
  wire signed [ DELAY_W+1:0] referred;
  wire        [        23:0] rate_rounded;
  // The offset fits 12 bits, so the high bits are not used.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ DELAY_W+1:0] fine_rounded;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [        17:0] fit_re;
  wire signed [        17:0] fit_im;
  wire signed [        17:0] span_fit_re;
  wire signed [        17:0] span_fit_im;

  function [SUM_W-1:0] ones;
    input [SUM_W-1:0] value;
    begin
      ones = value ^ {SUM_W{value[SUM_W-1]}};
    end
  endfunction

  function [LENGTH_W-1:0] bit_length;
    input [SUM_W-1:0] value;
    integer position;
    begin
      bit_length = {LENGTH_W{1'b0}};
      for (position = 0; position < SUM_W; position = position + 1)
      if (value[position]) bit_length = position[LENGTH_W-1:0] + 1'b1;
    end
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function [15:0] shift16;
    input [SUM_W-1:0] value;
    input [LENGTH_W-1:0] shift;
    reg signed [SUM_W-1:0] shifted;
    begin
      shifted = $signed(value) >>> shift;
      shift16 = shifted[15:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Common scale of each correlation pair
  assign magnitude = ones(p1_re_reg) | ones(p1_im_reg) | ones(p2_re_reg) | ones(p2_im_reg);
  assign length = bit_length(magnitude);
  assign span_magnitude = ones(
      span1_re_reg
  ) | ones(
      span1_im_reg
  ) | ones(
      span2_re_reg
  ) | ones(
      span2_im_reg
  );
  assign span_length = bit_length(span_magnitude);

  // Referral angles of training 2 at lag 32 and lag 256
  assign fit_rate = prefit_reg ? m_init_rate : s_rate;
  assign phase2_low = {2'b00, fit_rate[8:0], 4'd0} + {2'b00, fit_rate[12:0]} + 15'd4096;
  assign phase2_high = {fit_rate[23], fit_rate[23:9]} + {{5{fit_rate[23]}}, fit_rate[23:13]}
                     + {14'd0, phase2_low_reg[14:13]};
  assign span_phase2_low = {2'b00, fit_rate[5:0], 4'd0} + {2'b00, fit_rate[9:0]} + 12'd512;
  assign span_phase2_high = fit_rate[21:6] + {{2{fit_rate[23]}}, fit_rate[23:10]}
                          + {14'd0, span_phase2_low_reg[11:10]};

  // Fine offset from the unwrapped lag-256 angle
  assign coarse_delay = {fit_angle_reg, 3'd0};
  assign negated = -$signed({delay_reg[DELAY_W-1], delay_reg});
  assign referral = referral_hold_reg[35:17];
  assign referred = {negated[DELAY_W], negated} + {{2{referral[18]}}, referral};
  assign fine_rounded = (referred + 21'sd128) >>> 8;

  // Sums of the referred correlations
  assign fit_re = {{2{n1_re_reg[15]}}, n1_re_reg} + {{2{r2_re_reg[15]}}, r2_re_reg};
  assign fit_im = {{2{n1_im_reg[15]}}, n1_im_reg} + {{2{r2_im_reg[15]}}, r2_im_reg};
  assign span_fit_re = {{2{m1_re_reg[15]}}, m1_re_reg} + {{2{s2_re_reg[15]}}, s2_re_reg};
  assign span_fit_im = {{2{m1_im_reg[15]}}, m1_im_reg} + {{2{s2_im_reg[15]}}, s2_im_reg};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg         <= STATE_IDLE;
      count_reg         <= 4'd0;
      angle_start_reg   <= 1'b0;
      m_angles_valid    <= 1'b0;
      m_init_valid      <= 1'b0;
      m_fine_valid      <= 1'b0;
      m_angle1          <= 16'd0;
      m_delta           <= 16'd0;
      m_init_rate       <= 24'd0;
      m_fine_offset     <= 16'd0;
      have_angle1_reg   <= 1'b0;
      prefit_reg        <= 1'b0;
      training_fine_reg <= 16'd0;
    end else begin
      angle_start_reg <= 1'b0;
      m_angles_valid  <= 1'b0;
      m_init_valid    <= 1'b0;
      m_fine_valid    <= 1'b0;
      case (state_reg)
        STATE_IDLE: begin
          if (s_slope_valid && s_slope_source == SOURCE_TRAIN1) begin
            angle_start_reg <= 1'b1;
            state_reg       <= STATE_ANGLE1;
          end else if (s_slope_valid && s_slope_source == SOURCE_TRAIN2 && have_angle1_reg) begin
            angle_start_reg <= 1'b1;
            state_reg       <= STATE_ANGLE2;
          end else if (s_slope_valid && s_slope_source == SOURCE_HEADER) begin
            state_reg <= STATE_SCALE;
          end else if (s_fit) begin
            m_fine_offset <= training_fine_reg;
            m_fine_valid  <= 1'b1;
          end
        end
        STATE_ANGLE1: begin
          if (angle_valid) begin
            m_angle1        <= angle;
            angle_start_reg <= 1'b1;
            state_reg       <= STATE_SPAN1;
          end
        end
        STATE_SPAN1: begin
          if (angle_valid) begin
            span_angle1_reg <= angle;
            have_angle1_reg <= 1'b1;
            state_reg       <= STATE_IDLE;
          end
        end
        STATE_ANGLE2: begin
          if (angle_valid) begin
            angle_start_reg <= 1'b1;
            state_reg       <= STATE_SPAN2;
          end
        end
        STATE_SPAN2: begin
          if (angle_valid) begin
            m_delta         <= angle - span_angle1_reg;
            have_angle1_reg <= 1'b0;
            count_reg       <= 4'd0;
            state_reg       <= STATE_RATE;
          end
        end
        STATE_RATE: begin
          count_reg <= count_reg + 4'd1;
          if (count_reg == RATE_LAT) begin
            m_init_rate    <= rate_rounded;
            m_init_valid   <= 1'b1;
            m_angles_valid <= 1'b1;
            prefit_reg     <= 1'b1;
            state_reg      <= STATE_SCALE;
          end
        end
        STATE_SCALE:  state_reg <= STATE_SHIFT;
        STATE_SHIFT: begin
          count_reg <= 4'd0;
          state_reg <= STATE_ROTATE;
        end
        STATE_ROTATE: begin
          count_reg <= count_reg + 4'd1;
          if (count_reg == ROTATE_LAT + 2) state_reg <= STATE_SUM;
        end
        STATE_SUM: begin
          angle_start_reg <= 1'b1;
          state_reg       <= STATE_FIT_ANGLE;
        end
        STATE_FIT_ANGLE: begin
          if (angle_valid) begin
            angle_start_reg <= 1'b1;
            state_reg       <= STATE_FIT_SPAN;
          end
        end
        STATE_FIT_SPAN: begin
          if (angle_valid) state_reg <= STATE_BLEND;
        end
        STATE_BLEND:  state_reg <= STATE_UNWRAP;
        STATE_UNWRAP: state_reg <= STATE_OFFSET;
        default: begin
          if (prefit_reg) begin
            training_fine_reg <= {{4{fine_rounded[11]}}, fine_rounded[11:0]};
          end else begin
            m_fine_offset <= {{4{fine_rounded[11]}}, fine_rounded[11:0]};
            m_fine_valid  <= 1'b1;
          end
          prefit_reg <= 1'b0;
          state_reg  <= STATE_IDLE;
        end
      endcase
    end
  end

  // Capture the lag-256 correlations of the training symbols
  always @(posedge clk) begin
    if (s_span_valid && s_slope_source == SOURCE_TRAIN1) begin
      span1_re_reg <= s_span_re;
      span1_im_reg <= s_span_im;
    end
    if (s_span_valid && s_slope_source == SOURCE_TRAIN2) begin
      span2_re_reg <= s_span_re;
      span2_im_reg <= s_span_im;
    end
  end

  // Capture the training correlations
  always @(posedge clk) begin
    if (s_slope_valid && state_reg == STATE_IDLE && s_slope_source == SOURCE_TRAIN1) begin
      p1_re_reg <= s_slope_re;
      p1_im_reg <= s_slope_im;
    end
    if (s_slope_valid && state_reg == STATE_IDLE && s_slope_source == SOURCE_TRAIN2) begin
      p2_re_reg <= s_slope_re;
      p2_im_reg <= s_slope_im;
    end
  end

  // Rate from the slope difference
  always @(posedge clk) begin
    difference_reg <= m_delta;
  end

  pvl_chest_mac2 #(
      .SHIFT(4),
      .OUT_W(24)
  ) u_rate (
      .clk   (clk),
      .a     (difference_reg),
      .b     (RATE_GAIN),
      .c     (16'd0),
      .d     (16'd0),
      .result(rate_rounded)
  );

  // Scale, rotate and add for the fit
  always @(posedge clk) begin
    if (state_reg == STATE_SCALE) begin
      scale_reg           <= (length > 15) ? length - 6'd15 : 6'd0;
      span_scale_reg      <= (span_length > 15) ? span_length - 6'd15 : 6'd0;
      phase2_low_reg      <= phase2_low;
      span_phase2_low_reg <= span_phase2_low;
    end
    if (state_reg == STATE_SHIFT) begin
      n1_re_reg       <= shift16(p1_re_reg, scale_reg);
      n1_im_reg       <= shift16(p1_im_reg, scale_reg);
      n2_re_reg       <= shift16(p2_re_reg, scale_reg);
      n2_im_reg       <= shift16(p2_im_reg, scale_reg);
      m1_re_reg       <= shift16(span1_re_reg, span_scale_reg);
      m1_im_reg       <= shift16(span1_im_reg, span_scale_reg);
      m2_re_reg       <= shift16(span2_re_reg, span_scale_reg);
      m2_im_reg       <= shift16(span2_im_reg, span_scale_reg);
      phase2_reg      <= phase2_high;
      span_phase2_reg <= span_phase2_high;
    end
    if (state_reg == STATE_ROTATE && count_reg == 4'd0) begin
      rotate_angle_reg <= phase2_reg;
      rotate_re_reg    <= n2_re_reg;
      rotate_im_reg    <= n2_im_reg;
    end else begin
      rotate_angle_reg <= span_phase2_reg;
      rotate_re_reg    <= m2_re_reg;
      rotate_im_reg    <= m2_im_reg;
    end
    if (state_reg == STATE_ROTATE && count_reg == ROTATE_LAT + 1) begin
      r2_re_reg <= rotated_re;
      r2_im_reg <= rotated_im;
    end
    if (state_reg == STATE_ROTATE && count_reg == ROTATE_LAT + 2) begin
      s2_re_reg <= rotated_re;
      s2_im_reg <= rotated_im;
    end
    if (state_reg == STATE_FIT_ANGLE && angle_valid) fit_angle_reg <= angle;
  end

  // Unwrap the lag-256 angle around eight times the lag-32 angle
  always @(posedge clk) begin
    if (state_reg == STATE_FIT_SPAN && angle_valid) begin
      residual_reg <= angle - coarse_delay[15:0];
    end
  end

  // Keep 1/8 of the lag-32 delay, because the blend is less noisy than the
  // lag-256 delay alone.
  always @(posedge clk) begin
    if (state_reg == STATE_BLEND) begin
      correction_reg <= residual_reg - (residual_reg >>> 3);
    end
    if (state_reg == STATE_UNWRAP) begin
      delay_reg <= coarse_delay + {{(DELAY_W - 16) {correction_reg[15]}}, correction_reg}
                 + {s_backoff[4:0], 14'd0};
    end
  end

  // Refer the delay from the TRAIN1 body centre back to the boundary
  always @(posedge clk) begin
    referral_rate_reg    <= fit_rate;
    referral_span_reg    <= $signed({5'd0, s_backoff, 1'b0}) - BODY_SPAN;
    referral_product_reg <= referral_rate_reg * referral_span_reg;
    referral_hold_reg    <= referral_product_reg;
  end

  pvl_chest_rotate u_rotate (
      .clk    (clk),
      .s_angle(rotate_angle_reg),
      .s_re   (rotate_re_reg),
      .s_im   (rotate_im_reg),
      .m_re   (rotated_re),
      .m_im   (rotated_im)
  );

  // One angle unit serves all requests
  always @(posedge clk) begin
    if (state_reg == STATE_SUM) begin
      angle_re_reg <= {{(SUM_W - 18) {fit_re[17]}}, fit_re};
      angle_im_reg <= {{(SUM_W - 18) {fit_im[17]}}, fit_im};
    end else if (state_reg == STATE_FIT_ANGLE && angle_valid) begin
      angle_re_reg <= {{(SUM_W - 18) {span_fit_re[17]}}, span_fit_re};
      angle_im_reg <= {{(SUM_W - 18) {span_fit_im[17]}}, span_fit_im};
    end else if (state_reg == STATE_ANGLE1 && angle_valid) begin
      angle_re_reg <= span1_re_reg;
      angle_im_reg <= span1_im_reg;
    end else if (state_reg == STATE_ANGLE2 && angle_valid) begin
      angle_re_reg <= span2_re_reg;
      angle_im_reg <= span2_im_reg;
    end else if (s_slope_valid && state_reg == STATE_IDLE) begin
      angle_re_reg <= s_slope_re;
      angle_im_reg <= s_slope_im;
    end
  end

  pvl_chest_angle #(
      .IN_W(SUM_W)
  ) u_angle (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(angle_start_reg),
      .s_re   (angle_re_reg),
      .s_im   (angle_im_reg),
      .m_valid(angle_valid),
      .m_angle(angle)
  );

endmodule
