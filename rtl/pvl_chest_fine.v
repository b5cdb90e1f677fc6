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
    input  wire        s_end,
    input  wire [23:0] s_rate,
    input  wire [15:0] s_weight,
    input  wire [15:0] s_train_weight,
    input  wire [ 5:0] s_backoff,
    output reg         m_angles_valid,
    output reg  [15:0] m_angle1,
    output reg  [15:0] m_delta,
    output reg         m_init_valid,
    output reg  [23:0] m_init_rate,
    output reg         m_fine_valid,
    output reg  [15:0] m_fine_offset,
    output reg  [15:0] m_fine_rate
);

  localparam SUM_W = 40;
  localparam DELAY_W = 19;
  localparam RATE_W = 22;
  localparam MIX_W = 24;
  localparam FINE_W = 12;
  localparam REPORT_RATE_W = 16;
  localparam signed [15:0] RATE_GAIN = -16'sd964;
  localparam [3:0] RATE_LAT = 4'd5;
  localparam signed [17:0] FIT_RATE_GAIN = 18'sd119622;
  localparam [12:0] REFERRAL_SPAN = 13'd5095;
  localparam signed [RATE_W-1:0] RATE_MAX = {1'b0, {(RATE_W - 1) {1'b1}}};
  localparam signed [RATE_W-1:0] RATE_MIN = {1'b1, {(RATE_W - 1) {1'b0}}};

  // Fit steps
  localparam [4:0] STEP_SCALE = 5'd0;
  localparam [4:0] STEP_SUM = 5'd1;
  localparam [4:0] STEP_FIT_RATE = 5'd5;
  localparam [4:0] STEP_DIFFERENCE = 5'd6;
  localparam [4:0] STEP_RATE = 5'd10;
  localparam [4:0] STEP_REFERRAL = 5'd13;
  localparam [4:0] STEP_DONE = 5'd14;

  // Slope sources
  localparam [1:0] SOURCE_TRAIN1 = 2'd0;
  localparam [1:0] SOURCE_TRAIN2 = 2'd1;
  localparam [1:0] SOURCE_HEADER = 2'd2;

  // Control states
  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_ANGLE1 = 4'd1;
  localparam [3:0] STATE_SPAN1 = 4'd2;
  localparam [3:0] STATE_ANGLE2 = 4'd3;
  localparam [3:0] STATE_SPAN2 = 4'd4;
  localparam [3:0] STATE_RATE = 4'd5;
  localparam [3:0] STATE_UNWRAP = 4'd6;
  localparam [3:0] STATE_BLEND = 4'd7;
  localparam [3:0] STATE_TRAINING = 4'd8;
  localparam [3:0] STATE_HEADER_ANGLE = 4'd9;
  localparam [3:0] STATE_HEADER = 4'd10;
  localparam [3:0] STATE_FIT = 4'd11;

  reg         [        3:0] state_reg;
  reg         [        3:0] count_reg;
  reg         [        4:0] step_reg;
  reg                       have_angle1_reg;
  reg                       prefit_reg;
  reg                       header_known_reg;
  reg                       end_seen_reg;
  reg                       final_done_reg;
  reg         [       15:0] training_fine_reg;
  reg         [       15:0] training_rate_reg;
  reg         [  SUM_W-1:0] span1_re_reg;
  reg         [  SUM_W-1:0] span1_im_reg;
  reg         [  SUM_W-1:0] span2_re_reg;
  reg         [  SUM_W-1:0] span2_im_reg;
  reg         [       15:0] span_angle1_reg;
  reg         [       15:0] angle2_reg;
  reg         [       15:0] span_angle2_reg;
  reg         [       15:0] angle3_reg;
  reg         [  SUM_W-1:0] angle_re_reg;
  reg         [  SUM_W-1:0] angle_im_reg;
  reg                       angle_start_reg;
  reg signed  [       15:0] difference_reg;

  // Symbol delays
  reg signed  [       15:0] residual1_reg;
  reg signed  [       15:0] residual2_reg;
  reg signed  [DELAY_W-1:0] delay1_reg;
  reg signed  [DELAY_W-1:0] delay2_reg;
  reg signed  [DELAY_W-1:0] first_reg;
  reg signed  [DELAY_W-1:0] step2_reg;
  reg signed  [DELAY_W-1:0] step3_reg;

  // Fit datapath
  reg signed  [ RATE_W-1:0] loop_rate_reg;
  reg         [       15:0] weight_reg;
  reg signed  [  MIX_W-1:0] slope_part2_reg;
  reg signed  [  MIX_W-1:0] slope_part3_reg;
  reg         [  MIX_W-1:0] centre_part1_reg;
  reg         [  MIX_W-1:0] centre_part2_reg;
  reg signed  [  MIX_W-1:0] slope_sum_reg;
  reg         [  MIX_W-1:0] centre_reg;
  reg signed  [ RATE_W-1:0] fit_rate_reg;
  reg signed  [   RATE_W:0] rate_difference_reg;
  reg signed  [ RATE_W-1:0] rate_reg;
  reg signed  [       13:0] span_reg;
  reg         [  MIX_W-1:0] offset_reg;
  reg         [       15:0] report_rate_reg;

  wire                      angle_valid;
  wire        [       15:0] angle;
  wire        [       23:0] rate_rounded;
  // The product's top bits only repeat the sign.
  // verilator lint_off UNUSEDSIGNAL
  wire        [       31:0] rate_product;
  // verilator lint_on UNUSEDSIGNAL
  reg         [       23:0] rate_rounded_reg;
  // The products are wider than the values kept from them.
  // verilator lint_off UNUSEDSIGNAL
  wire        [       41:0] fit_product;
  wire        [       39:0] weight_product;
  wire        [       35:0] referral_product;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [       25:0] fit_high;
  wire signed [   RATE_W:0] fit_low;
  wire        [  MIX_W-1:0] offset_high;
  wire        [ FINE_W-1:0] fine_rounded;
  wire signed [DELAY_W-1:0] training_step;
  wire signed [   RATE_W:0] rate_half_up;

  function signed [RATE_W-1:0] saturate_rate;
    input [23:0] value;
    begin
      if (!value[23] && value[22:RATE_W-1] != 2'b00) saturate_rate = RATE_MAX;
      else if (value[23] && value[22:RATE_W-1] != 2'b11) saturate_rate = RATE_MIN;
      else saturate_rate = value[RATE_W-1:0];
    end
  endfunction

  // Unwrap one training angle
  function signed [DELAY_W-1:0] training_angle;
    input [15:0] lag32;
    input signed [15:0] residual;
    reg signed [15:0] blend;
    begin
      blend = residual - (residual >>> 3);
      training_angle = {lag32, 3'd0} + {{(DELAY_W - 16) {blend[15]}}, blend};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg         <= STATE_IDLE;
      count_reg         <= 4'd0;
      step_reg          <= 5'd0;
      angle_start_reg   <= 1'b0;
      m_angles_valid    <= 1'b0;
      m_init_valid      <= 1'b0;
      m_fine_valid      <= 1'b0;
      m_angle1          <= 16'd0;
      m_delta           <= 16'd0;
      m_init_rate       <= 24'd0;
      m_fine_offset     <= 16'd0;
      m_fine_rate       <= 16'd0;
      have_angle1_reg   <= 1'b0;
      prefit_reg        <= 1'b0;
      header_known_reg  <= 1'b0;
      end_seen_reg      <= 1'b0;
      final_done_reg    <= 1'b0;
      training_fine_reg <= 16'd0;
      training_rate_reg <= 16'd0;
      angle2_reg        <= 16'd0;
      angle3_reg        <= 16'd0;
      span_angle1_reg   <= 16'd0;
      span_angle2_reg   <= 16'd0;
    end else begin
      angle_start_reg <= 1'b0;
      m_angles_valid  <= 1'b0;
      m_init_valid    <= 1'b0;
      m_fine_valid    <= 1'b0;
      if (s_end) end_seen_reg <= 1'b1;
      if (s_fit) begin
        m_fine_offset <= training_fine_reg;
        m_fine_rate   <= training_rate_reg;
        m_fine_valid  <= 1'b1;
      end
      case (state_reg)
        STATE_IDLE: begin
          if (s_slope_valid && s_slope_source == SOURCE_TRAIN1) begin
            angle_start_reg  <= 1'b1;
            header_known_reg <= 1'b0;
            end_seen_reg     <= 1'b0;
            final_done_reg   <= 1'b0;
            state_reg        <= STATE_ANGLE1;
          end else if (s_slope_valid && s_slope_source == SOURCE_TRAIN2 && have_angle1_reg) begin
            angle_start_reg <= 1'b1;
            state_reg       <= STATE_ANGLE2;
          end else if (s_slope_valid && s_slope_source == SOURCE_HEADER) begin
            angle_start_reg <= 1'b1;
            state_reg       <= STATE_HEADER_ANGLE;
          end else if (header_known_reg && end_seen_reg && !final_done_reg) begin
            final_done_reg <= 1'b1;
            prefit_reg     <= 1'b0;
            step_reg       <= STEP_SCALE;
            state_reg      <= STATE_FIT;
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
            angle2_reg      <= angle;
            angle_start_reg <= 1'b1;
            state_reg       <= STATE_SPAN2;
          end
        end
        STATE_SPAN2: begin
          if (angle_valid) begin
            span_angle2_reg <= angle;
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
            state_reg      <= STATE_UNWRAP;
          end
        end
        STATE_UNWRAP: state_reg <= STATE_BLEND;
        STATE_BLEND:  state_reg <= STATE_TRAINING;
        STATE_TRAINING: begin
          prefit_reg <= 1'b1;
          step_reg   <= STEP_SCALE;
          state_reg  <= STATE_FIT;
        end
        STATE_HEADER_ANGLE: begin
          if (angle_valid) begin
            angle3_reg <= angle;
            state_reg  <= STATE_HEADER;
          end
        end
        STATE_HEADER: begin
          header_known_reg <= 1'b1;
          prefit_reg       <= 1'b0;
          step_reg         <= STEP_SCALE;
          state_reg        <= STATE_FIT;
        end
        default: begin
          step_reg <= step_reg + 5'd1;
          if (step_reg == STEP_DONE) begin
            if (prefit_reg) begin
              training_fine_reg <= {{(16 - FINE_W) {fine_rounded[FINE_W-1]}}, fine_rounded};
              training_rate_reg <= report_rate_reg;
            end else begin
              m_fine_offset <= {{(16 - FINE_W) {fine_rounded[FINE_W-1]}}, fine_rounded};
              m_fine_rate   <= report_rate_reg;
              m_fine_valid  <= 1'b1;
            end
            state_reg <= STATE_IDLE;
          end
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

  // Rate from the slope difference
  always @(posedge clk) begin
    difference_reg <= m_delta;
  end

  pvl_mult #(
      .A_W(16),
      .B_W(16)
  ) u_rate (
      .clk    (clk),
      .a      (difference_reg),
      .b      (RATE_GAIN),
      .product(rate_product)
  );

  // The rate stays within 2^21, so the rounding needs only the low bits.
  always @(posedge clk) begin
    rate_rounded_reg <= rate_product[27:4] + {23'd0, rate_product[3]};
  end

  assign rate_rounded = rate_rounded_reg;

  // Unwrap the lag-256 angles around eight times the lag-32 angles
  always @(posedge clk) begin
    if (state_reg == STATE_UNWRAP) begin
      residual1_reg <= span_angle1_reg - {m_angle1[12:0], 3'd0};
      residual2_reg <= span_angle2_reg - {angle2_reg[12:0], 3'd0};
    end
    if (state_reg == STATE_BLEND) begin
      delay1_reg <= training_angle(m_angle1, residual1_reg);
      delay2_reg <= training_angle(angle2_reg, residual2_reg);
    end
  end

  assign training_step = delay1_reg - delay2_reg;

  // Delays against TRAIN1; the header's comes from the training line until
  // its own angle is known
  always @(posedge clk) begin
    if (state_reg == STATE_TRAINING) begin
      first_reg <= -delay1_reg - $signed({s_backoff[4:0], 14'd0});
      step2_reg <= training_step;
      step3_reg <= {training_step[DELAY_W-2:0], 1'b0} + training_step;
    end
    if (state_reg == STATE_HEADER) begin
      step3_reg <= delay1_reg - {angle3_reg, 3'd0};
    end
  end

  // Select the rate and weight of the fit
  always @(posedge clk) begin
    if (state_reg == STATE_TRAINING || state_reg == STATE_HEADER) begin
      loop_rate_reg <= {RATE_W{1'b0}};
      weight_reg    <= s_train_weight;
    end else if (state_reg == STATE_IDLE) begin
      loop_rate_reg <= saturate_rate(s_rate);
      weight_reg    <= s_weight;
    end
  end

  // Fit rate and centroid
  always @(posedge clk) begin
    if (step_reg == STEP_SCALE) begin
      slope_part2_reg  <= {{(MIX_W - DELAY_W - 1) {step2_reg[DELAY_W-1]}}, step2_reg, 1'b0}
                        + {{(MIX_W - DELAY_W) {step2_reg[DELAY_W-1]}}, step2_reg};
      slope_part3_reg  <= {{(MIX_W - DELAY_W - 3) {step3_reg[DELAY_W-1]}}, step3_reg, 3'd0}
                        + {{(MIX_W - DELAY_W - 1) {step3_reg[DELAY_W-1]}}, step3_reg, 1'b0};
      centre_part1_reg <= {first_reg, 5'd0}
                        + {{(MIX_W - DELAY_W - 4) {step2_reg[DELAY_W-1]}}, step2_reg, 4'd0};
      centre_part2_reg <= {{(MIX_W - DELAY_W - 2) {step3_reg[DELAY_W-1]}}, step3_reg, 2'd0}
                        - {{(MIX_W - DELAY_W - 1) {step2_reg[DELAY_W-1]}}, step2_reg, 1'b0};
    end
    if (step_reg == STEP_SUM) begin
      slope_sum_reg <= slope_part2_reg + slope_part3_reg;
      centre_reg    <= centre_part1_reg + centre_part2_reg;
      span_reg      <= $signed({1'b0, REFERRAL_SPAN - {6'd0, s_backoff, 1'b0}});
    end
  end

  pvl_mult #(
      .A_W   (MIX_W),
      .B_W   (18),
      .STAGES(3)
  ) u_fit_rate (
      .clk    (clk),
      .a      (slope_sum_reg),
      .b      (FIT_RATE_GAIN),
      .product(fit_product)
  );

  // Round and clamp the fit's rate
  assign fit_high = fit_product[41:16];
  assign fit_low  = {fit_high[RATE_W-1], fit_high[RATE_W-1:0]} + {{RATE_W{1'b0}}, fit_product[15]};

  always @(posedge clk) begin
    if (step_reg == STEP_FIT_RATE) begin
      if (!fit_high[25] && fit_high[24:RATE_W-1] != 4'b0000) fit_rate_reg <= RATE_MAX;
      else if (fit_high[25] && fit_high[24:RATE_W-1] != 4'b1111) fit_rate_reg <= RATE_MIN;
      else if (fit_low[RATE_W] != fit_low[RATE_W-1]) fit_rate_reg <= RATE_MAX;
      else fit_rate_reg <= fit_low[RATE_W-1:0];
    end
    if (step_reg == STEP_DIFFERENCE) begin
      rate_difference_reg <= {loop_rate_reg[RATE_W-1], loop_rate_reg}
                           - {fit_rate_reg[RATE_W-1], fit_rate_reg};
    end
  end

  // Weight the loop's rate
  pvl_mult #(
      .A_W   (RATE_W + 1),
      .B_W   (17),
      .STAGES(3)
  ) u_weight (
      .clk    (clk),
      .a      (rate_difference_reg),
      .b      ({1'b0, weight_reg}),
      .product(weight_product)
  );

  // Round the weighted rate and add it to the fit's in one step, to keep
  // the fit as long as with two-stage multiplies
  always @(posedge clk) begin
    if (step_reg == STEP_RATE) begin
      rate_reg <= fit_rate_reg + weight_product[RATE_W+14:15]
                + {{(RATE_W - 1) {1'b0}}, weight_product[14]};
    end
  end

  // Carry the fitted line back to the frame's first sample
  pvl_mult #(
      .A_W(RATE_W),
      .B_W(14)
  ) u_referral (
      .clk    (clk),
      .a      (rate_reg),
      .b      (span_reg),
      .product(referral_product)
  );

  assign offset_high = offset_reg;
  assign fine_rounded = {offset_high[MIX_W-1], offset_high[MIX_W-1:13]}
                      + {{(FINE_W - 1) {1'b0}}, offset_high[12]};

  always @(posedge clk) begin
    if (step_reg == STEP_REFERRAL) begin
      offset_reg <= centre_reg - referral_product[35:12];
    end
  end

  // Round the fit's rate to 2^-27 and clamp it to the report field
  assign rate_half_up = {rate_reg[RATE_W-1], rate_reg} + 23'sd4;

  always @(posedge clk) begin
    if (step_reg == STEP_REFERRAL) begin
      if (rate_half_up[RATE_W:REPORT_RATE_W+2] != {(RATE_W - REPORT_RATE_W - 1) {rate_half_up[RATE_W]}}) begin
        report_rate_reg <= rate_half_up[RATE_W] ? 16'h8000 : 16'h7FFF;
      end else begin
        report_rate_reg <= rate_half_up[REPORT_RATE_W+2:3];
      end
    end
  end

  // One angle unit serves all requests
  always @(posedge clk) begin
    if (state_reg == STATE_ANGLE1 && angle_valid) begin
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
