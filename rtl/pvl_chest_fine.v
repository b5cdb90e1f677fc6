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
    input  wire [15:0] s_header_bulk,
    // 2048 BACKOFF is taken modulo 2^16, so the top bit drops out.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 5:0] s_backoff,
    // verilator lint_on UNUSEDSIGNAL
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
  localparam signed [11:0] HEADER_RATE_GAIN = 12'sd51;
  localparam signed [11:0] HEADER_BULK_GAIN = 12'sd1024;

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
  reg         [   SUM_W-1:0] ph_re_reg;
  reg         [   SUM_W-1:0] ph_im_reg;
  reg         [LENGTH_W-1:0] scale_reg;
  reg signed  [        15:0] n1_re_reg;
  reg signed  [        15:0] n1_im_reg;
  reg signed  [        15:0] n2_re_reg;
  reg signed  [        15:0] n2_im_reg;
  reg signed  [        15:0] nh_re_reg;
  reg signed  [        15:0] nh_im_reg;
  reg         [        15:0] phase2_reg;
  // Only the carry of the low half reaches the angle.
  // verilator lint_off UNUSEDSIGNAL
  reg         [        14:0] phase2_low_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg         [        15:0] phase_h_reg;
  reg         [        15:0] rotate_angle_reg;
  reg         [        15:0] rotate_re_reg;
  reg         [        15:0] rotate_im_reg;
  reg signed  [        15:0] r2_re_reg;
  reg signed  [        15:0] r2_im_reg;
  reg                        angle_start_reg;
  reg         [   SUM_W-1:0] angle_re_reg;
  reg         [   SUM_W-1:0] angle_im_reg;
  reg signed  [        15:0] difference_reg;
  reg         [        15:0] fit_angle_reg;

  wire                       angle_valid;
  wire        [        15:0] angle;
  wire        [        15:0] rotated_re;
  wire        [        15:0] rotated_im;
  wire        [   SUM_W-1:0] magnitude;
  wire        [LENGTH_W-1:0] length;
  wire        [        23:0] fit_rate;
  wire        [        14:0] phase2_low;
  wire        [        15:0] phase2_high;
  wire        [        15:0] offset_angle;
  wire signed [        16:0] negated;
  wire        [        23:0] rate_rounded;
  // Angles wrap modulo 2^16 and the offset fits 12 bits, so the high bits
  // of these values are not used.
  // verilator lint_off UNUSEDSIGNAL
  wire        [        23:0] header_phase;
  wire signed [        16:0] fine_rounded;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [        17:0] fit_re;
  wire signed [        17:0] fit_im;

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

  // Common scale of the three correlations
  assign magnitude = ones(
      p1_re_reg
  ) | ones(
      p1_im_reg
  ) | ones(
      p2_re_reg
  ) | ones(
      p2_im_reg
  ) | ones(
      ph_re_reg
  ) | ones(
      ph_im_reg
  );
  assign length = bit_length(magnitude);

  // Referral angles of training 2 and the header
  assign fit_rate = prefit_reg ? m_init_rate : s_rate;
  assign phase2_low = {2'b00, fit_rate[8:0], 4'd0} + {2'b00, fit_rate[12:0]} + 15'd4096;
  assign phase2_high = {fit_rate[23], fit_rate[23:9]} + {{5{fit_rate[23]}}, fit_rate[23:13]}
                     + {14'd0, phase2_low_reg[14:13]};

  // Fine offset from the combined angle
  assign offset_angle = fit_angle_reg + {s_backoff[4:0], 11'd0};
  assign negated = -$signed({offset_angle[15], offset_angle});
  assign fine_rounded = (negated + 17'sd16) >>> 5;


  // Header referral: 2048 (3264 rate + bulk) in angle units
  pvl_chest_mac2 #(
      .A_W  (24),
      .B_W  (12),
      .SHIFT(13),
      .OUT_W(24)
  ) u_header_phase (
      .clk   (clk),
      .a     (s_rate),
      .b     (HEADER_RATE_GAIN),
      .c     ({{8{s_header_bulk[15]}}, s_header_bulk}),
      .d     (HEADER_BULK_GAIN),
      .result(header_phase)
  );

  // Sum of the three referred correlations
  assign fit_re = {{2{n1_re_reg[15]}}, n1_re_reg} + {{2{r2_re_reg[15]}}, r2_re_reg}
                + {{2{rotated_re[15]}}, rotated_re};
  assign fit_im = {{2{n1_im_reg[15]}}, n1_im_reg} + {{2{r2_im_reg[15]}}, r2_im_reg}
                + {{2{rotated_im[15]}}, rotated_im};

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
        STATE_SCALE: state_reg <= STATE_SHIFT;
        STATE_SHIFT: begin
          count_reg <= 4'd0;
          state_reg <= STATE_ROTATE;
        end
        STATE_ROTATE: begin
          count_reg <= count_reg + 4'd1;
          if (count_reg == ROTATE_LAT + 1) state_reg <= STATE_SUM;
        end
        STATE_SUM: begin
          angle_start_reg <= 1'b1;
          state_reg       <= STATE_FIT_ANGLE;
        end
        STATE_FIT_ANGLE: begin
          if (angle_valid) state_reg <= STATE_OFFSET;
        end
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

  // Capture the correlations
  always @(posedge clk) begin
    if (s_slope_valid && state_reg == STATE_IDLE) begin
      case (s_slope_source)
        SOURCE_TRAIN1: begin
          p1_re_reg <= s_slope_re;
          p1_im_reg <= s_slope_im;
        end
        SOURCE_TRAIN2: begin
          p2_re_reg <= s_slope_re;
          p2_im_reg <= s_slope_im;
        end
        default: begin
          ph_re_reg <= s_slope_re;
          ph_im_reg <= s_slope_im;
        end
      endcase
    end else if (state_reg == STATE_RATE) begin
      ph_re_reg <= {SUM_W{1'b0}};
      ph_im_reg <= {SUM_W{1'b0}};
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
      scale_reg      <= (length > 15) ? length - 6'd15 : 6'd0;
      phase2_low_reg <= phase2_low;
    end
    if (state_reg == STATE_SHIFT) begin
      n1_re_reg   <= shift16(p1_re_reg, scale_reg);
      n1_im_reg   <= shift16(p1_im_reg, scale_reg);
      n2_re_reg   <= shift16(p2_re_reg, scale_reg);
      n2_im_reg   <= shift16(p2_im_reg, scale_reg);
      nh_re_reg   <= shift16(ph_re_reg, scale_reg);
      nh_im_reg   <= shift16(ph_im_reg, scale_reg);
      phase2_reg  <= phase2_high;
      phase_h_reg <= header_phase[15:0];
    end
    if (state_reg == STATE_ROTATE && count_reg == 4'd0) begin
      rotate_angle_reg <= phase2_reg;
      rotate_re_reg    <= n2_re_reg;
      rotate_im_reg    <= n2_im_reg;
    end else begin
      rotate_angle_reg <= phase_h_reg;
      rotate_re_reg    <= nh_re_reg;
      rotate_im_reg    <= nh_im_reg;
    end
    if (state_reg == STATE_ROTATE && count_reg == ROTATE_LAT + 1) begin
      r2_re_reg <= rotated_re;
      r2_im_reg <= rotated_im;
    end
    if (state_reg == STATE_FIT_ANGLE && angle_valid) fit_angle_reg <= angle;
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
