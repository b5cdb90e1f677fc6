// Pilot common gain and slope
`include "pvl_defs.vh"

module pvl_chest_pilot (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        s_valid,
    input  wire [ 3:0] s_index,
    input  wire        s_negative,
    input  wire [15:0] s_y_re,
    input  wire [15:0] s_y_im,
    input  wire [15:0] s_h_re,
    input  wire [15:0] s_h_im,
    input  wire [ 5:0] s_scale,
    input  wire [15:0] s_bulk,
    input  wire [15:0] s_ratio,
    output reg         m_valid,
    output reg  [15:0] m_gain_re,
    output reg  [15:0] m_gain_im,
    output reg  [15:0] m_slope,
    output reg         m_early_valid,
    output reg  [15:0] m_early_slope
);

  localparam PILOTS = `PVL_NUM_PILOTS;
  localparam MAC_LAT = 4;
  localparam ROTATE_LAT = 7;
  localparam Z_W = 33;
  localparam SUM_W = 40;
  localparam GAIN_SUM_W = 20;
  localparam RECIP_W = 17;
  localparam GAIN_PRODUCT_W = GAIN_SUM_W + RECIP_W;
  localparam GAIN_STAGES = 3;
  localparam LENGTH_W = 6;
  localparam LANES = 2;
  localparam ISSUE_LAT = 3;
  localparam [3:0] LAST_INDEX = 4'd15;
  // Pilots 14 and 15 carry the largest interpolation error of the
  // resampler, so the gain and the slope use pilots 0 to 13 only
  localparam [3:0] GAIN_PILOTS = 4'd14;
  localparam [3:0] LAST_STEP = GAIN_PILOTS / 2 - 1;
  localparam [4:0] ROTATE_DRAIN = ISSUE_LAT + ROTATE_LAT;
  localparam RATIO_LAT = 8;

  // Control state
  localparam [2:0] STATE_COLLECT = 3'd0;
  localparam [2:0] STATE_ANGLE = 3'd1;
  localparam [2:0] STATE_ROTATE = 3'd2;
  localparam [2:0] STATE_DRAIN = 3'd3;
  localparam [2:0] STATE_GAIN = 3'd4;

  reg         [                     2:0] state_reg;
  reg         [                     3:0] step_reg;
  reg         [                     4:0] drain_reg;
  reg         [             1+MAC_LAT:0] input_pipe_reg;
  reg         [               MAC_LAT:0] last_pipe_reg;
  reg         [             MAC_LAT-1:0] diff_pipe_reg;
  reg         [                     3:0] index_pipe_reg      [0:MAC_LAT+1];
  reg         [ISSUE_LAT+ROTATE_LAT-1:0] rotate_pipe_reg;
  reg                                    clear_reg;
  reg                                    early_pending_reg;
  reg                                    angle_start_reg;
  reg                                    recip_start_reg;
  reg         [                     3:0] gain_pipe_reg;

  // Datapath registers
  reg signed  [                    15:0] z_re_y_re_reg;
  reg signed  [                    15:0] z_re_y_im_reg;
  reg signed  [                    15:0] z_re_h_re_reg;
  reg signed  [                    15:0] z_re_h_im_reg;
  reg signed  [                    15:0] z_im_y_re_reg;
  reg signed  [                    15:0] z_im_y_im_reg;
  reg signed  [                    15:0] z_im_h_re_reg;
  reg signed  [                    15:0] z_im_h_im_reg;
  reg signed  [                    15:0] power_h_re_reg;
  reg signed  [                    15:0] power_h_im_reg;
  reg signed  [                    15:0] zn_re_reg;
  reg signed  [                    15:0] zn_im_reg;
  reg signed  [                    15:0] diff_re_zn_re_reg;
  reg signed  [                    15:0] diff_re_zn_im_reg;
  reg signed  [                    15:0] diff_im_zn_re_reg;
  reg signed  [                    15:0] diff_im_zn_im_reg;
  reg         [                    31:0] zn_store_reg        [ 0:PILOTS-1];
  reg         [                    15:0] angle_reg;
  reg         [                    23:0] phase_product_reg   [  0:LANES-1];
  reg         [                    23:0] phase_hold_reg      [  0:LANES-1];
  reg         [                    15:0] phase_reg           [  0:LANES-1];
  reg         [                    31:0] issue_value_reg     [  0:LANES-1] [0:ISSUE_LAT-1];
  reg signed  [          GAIN_SUM_W-1:0] gain_sum_re_reg;
  reg signed  [          GAIN_SUM_W-1:0] gain_sum_im_reg;
  reg         [            LENGTH_W-1:0] power_shift_reg;
  reg                                    power_zero_reg;
  reg         [                    15:0] recip_re_reg;
  reg         [                    15:0] recip_im_reg;
  reg         [            LENGTH_W+1:0] gain_shift_reg;
  wire signed [            LENGTH_W+1:0] gain_excess;
  wire signed [      GAIN_PRODUCT_W-1:0] gain_product_re;
  wire signed [      GAIN_PRODUCT_W-1:0] gain_product_im;
  reg signed  [                    17:0] gain_half_re_reg;
  reg signed  [                    17:0] gain_half_im_reg;
  reg         [                    15:0] bulk_reg;
  reg                                    gain_zero_reg;
  reg         [                    15:0] ratio_reg;
  reg         [                    23:0] power_value_reg;
  reg         [                    24:0] scaled_low_reg;
  reg         [                     1:0] scaled_high_reg;
  reg         [                    25:0] scaled_reg;
  reg         [                    25:0] scaled_hold_reg;
  reg         [                     1:0] ratio_shift_reg;
  reg                                    scaled_zero_reg;
  reg         [           RATIO_LAT-1:0] recip_delay_reg;

  wire        [                 Z_W-1:0] z_re;
  wire        [                 Z_W-1:0] z_im;
  wire        [                 Z_W-1:0] power;
  wire        [                 Z_W-1:0] diff_re;
  wire        [                 Z_W-1:0] diff_im;
  wire signed [               SUM_W-1:0] diff_sum_re;
  wire signed [               SUM_W-1:0] diff_sum_im;
  wire signed [               SUM_W-1:0] power_sum;
  wire                                   angle_valid;
  wire        [                    15:0] angle;
  wire        [                    15:0] rotated_re          [  0:LANES-1];
  wire        [                    15:0] rotated_im          [  0:LANES-1];
  wire                                   recip_valid;
  wire        [                    15:0] recip;
  wire        [                     4:0] recip_shift;
  wire                                   recip_zero;
  wire signed [                    19:0] slope_wide;
  reg         [                    31:0] diff_re_partner_reg;
  reg         [                    31:0] diff_im_partner_reg;
  wire        [                    15:0] y_re;
  wire        [                    15:0] y_im;
  // The power shift leaves at most 24 significant bits.
  // verilator lint_off UNUSEDSIGNAL
  wire        [               SUM_W-1:0] power_shifted;
  // verilator lint_on UNUSEDSIGNAL
  // The product fits 26 bits after the rounding shift, and the low
  // bits only decide the rounding.
  // verilator lint_off UNUSEDSIGNAL
  wire        [                    39:0] ratio_product;
  wire        [                    25:0] recip_wide;
  // verilator lint_on UNUSEDSIGNAL
  wire        [                    23:0] recip_value;
  wire        [                    31:0] partner;
  integer                                lane;
  integer                                stage;

  // Negate with saturation
  function [15:0] negate_sat;
    input [15:0] value;
    begin
      negate_sat = (value == 16'h8000) ? 16'h7FFF : (~value + 16'd1);
    end
  endfunction

  // Shift right and saturate to 16 bits
  function [15:0] shift_sat16;
    input [Z_W-1:0] value;
    input [5:0] shift;
    reg signed [Z_W-1:0] shifted;
    begin
      shifted = $signed(value) >>> shift;
      if ((&shifted[Z_W-1:15]) || !(|shifted[Z_W-1:15])) shift_sat16 = shifted[15:0];
      else if (shifted[Z_W-1]) shift_sat16 = 16'h8000;
      else shift_sat16 = 16'h7FFF;
    end
  endfunction

  // Shift right to one bit below the result, which the rounding takes,
  // and clamp to 18 bits
  function [17:0] shift_clamp18;
    input [GAIN_PRODUCT_W-1:0] value;
    input [LENGTH_W+1:0] shift;
    reg signed [GAIN_PRODUCT_W-1:0] shifted;
    begin
      shifted = $signed(value) >>> shift;
      if ((&shifted[GAIN_PRODUCT_W-1:17]) || !(|shifted[GAIN_PRODUCT_W-1:17]))
        shift_clamp18 = shifted[17:0];
      else if (shifted[GAIN_PRODUCT_W-1]) shift_clamp18 = 18'h20000;
      else shift_clamp18 = 18'h1FFFF;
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

  function [LENGTH_W-1:0] bit_length40;
    input [SUM_W-1:0] value;
    integer position;
    begin
      bit_length40 = {LENGTH_W{1'b0}};
      for (position = 0; position < SUM_W; position = position + 1)
      if (value[position]) bit_length40 = position[LENGTH_W-1:0] + 1'b1;
    end
  endfunction

  // Apply the pilot value
  assign y_re = s_negative ? negate_sat(s_y_re) : s_y_re;
  assign y_im = s_negative ? negate_sat(s_y_im) : s_y_im;

  // Give each multiply-add its own copy of the operands, loaded only with a
  // pilot, to keep the fan-out of the products low. The attribute stops
  // synthesis from joining the copies again.
  (* keep *)
  always @(posedge clk) begin
    if (s_valid) begin
      z_re_y_re_reg <= y_re;
      z_re_y_im_reg <= y_im;
      z_re_h_re_reg <= s_h_re;
      z_re_h_im_reg <= s_h_im;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (s_valid) begin
      z_im_y_re_reg <= y_re;
      z_im_y_im_reg <= y_im;
      z_im_h_re_reg <= s_h_re;
      z_im_h_im_reg <= s_h_im;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (s_valid) begin
      power_h_re_reg <= s_h_re;
      power_h_im_reg <= s_h_im;
    end
  end

  // Pilot against the channel
  pvl_chest_mac2 #(
      .SUBTRACT(0),
      .SHIFT   (0),
      .OUT_W   (Z_W)
  ) u_z_re (
      .clk   (clk),
      .a     (z_re_y_re_reg),
      .b     (z_re_h_re_reg),
      .c     (z_re_y_im_reg),
      .d     (z_re_h_im_reg),
      .result(z_re)
  );

  pvl_chest_mac2 #(
      .SUBTRACT(1),
      .SHIFT   (0),
      .OUT_W   (Z_W)
  ) u_z_im (
      .clk   (clk),
      .a     (z_im_y_im_reg),
      .b     (z_im_h_re_reg),
      .c     (z_im_y_re_reg),
      .d     (z_im_h_im_reg),
      .result(z_im)
  );

  pvl_chest_mac2 #(
      .SUBTRACT(0),
      .SHIFT   (0),
      .OUT_W   (Z_W)
  ) u_power (
      .clk   (clk),
      .a     (power_h_re_reg),
      .b     (power_h_re_reg),
      .c     (power_h_im_reg),
      .d     (power_h_im_reg),
      .result(power)
  );

  pvl_chest_acc #(
      .IN_W (Z_W),
      .OUT_W(SUM_W),
      .LOW_W(20)
  ) u_power_sum (
      .clk     (clk),
      .clear   (clear_reg),
      .add     (input_pipe_reg[MAC_LAT] && (index_pipe_reg[MAC_LAT] < GAIN_PILOTS)),
      .subtract(1'b0),
      .value   (power),
      .sum     (power_sum)
  );

  // Scale to 16 bits and keep for the gain, with a copy for each difference
  (* keep *)
  always @(posedge clk) begin
    if (input_pipe_reg[MAC_LAT]) begin
      diff_re_zn_re_reg <= shift_sat16(z_re, s_scale);
      diff_re_zn_im_reg <= shift_sat16(z_im, s_scale);
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (input_pipe_reg[MAC_LAT]) begin
      diff_im_zn_re_reg <= shift_sat16(z_re, s_scale);
      diff_im_zn_im_reg <= shift_sat16(z_im, s_scale);
    end
  end

  always @(posedge clk) begin
    if (input_pipe_reg[MAC_LAT]) begin
      zn_re_reg <= shift_sat16(z_re, s_scale);
      zn_im_reg <= shift_sat16(z_im, s_scale);
    end
    if (input_pipe_reg[MAC_LAT+1]) begin
      zn_store_reg[index_pipe_reg[MAC_LAT+1]] <= {zn_re_reg, zn_im_reg};
    end
  end

  // Phase differences eight pilots apart
  // Read the partner a clock ahead, as it was stored eight pilots earlier
  assign partner = zn_store_reg[index_pipe_reg[MAC_LAT]-4'd8];

  (* keep *)
  always @(posedge clk) begin
    diff_re_partner_reg <= partner;
  end

  (* keep *)
  always @(posedge clk) begin
    diff_im_partner_reg <= partner;
  end

  pvl_chest_mac2 #(
      .SUBTRACT(0),
      .SHIFT   (0),
      .OUT_W   (Z_W)
  ) u_diff_re (
      .clk   (clk),
      .a     (diff_re_zn_re_reg),
      .b     (diff_re_partner_reg[31:16]),
      .c     (diff_re_zn_im_reg),
      .d     (diff_re_partner_reg[15:0]),
      .result(diff_re)
  );

  pvl_chest_mac2 #(
      .SUBTRACT(1),
      .SHIFT   (0),
      .OUT_W   (Z_W)
  ) u_diff_im (
      .clk   (clk),
      .a     (diff_im_zn_im_reg),
      .b     (diff_im_partner_reg[31:16]),
      .c     (diff_im_zn_re_reg),
      .d     (diff_im_partner_reg[15:0]),
      .result(diff_im)
  );

  pvl_chest_acc #(
      .IN_W (Z_W),
      .OUT_W(SUM_W),
      .LOW_W(20)
  ) u_diff_sum_re (
      .clk     (clk),
      .clear   (clear_reg),
      .add     (diff_pipe_reg[MAC_LAT-1]),
      .subtract(1'b0),
      .value   (diff_re),
      .sum     (diff_sum_re)
  );

  pvl_chest_acc #(
      .IN_W (Z_W),
      .OUT_W(SUM_W),
      .LOW_W(20)
  ) u_diff_sum_im (
      .clk     (clk),
      .clear   (clear_reg),
      .add     (diff_pipe_reg[MAC_LAT-1]),
      .subtract(1'b0),
      .value   (diff_im),
      .sum     (diff_sum_im)
  );

  pvl_chest_angle #(
      .IN_W(SUM_W)
  ) u_angle (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(angle_start_reg),
      .s_re   (diff_sum_re),
      .s_im   (diff_sum_im),
      .m_valid(angle_valid),
      .m_angle(angle)
  );

  // Pilot pipeline flags
  always @(posedge clk) begin
    index_pipe_reg[0] <= s_index;
    for (stage = 1; stage <= MAC_LAT + 1; stage = stage + 1)
    index_pipe_reg[stage] <= index_pipe_reg[stage-1];
  end

  // Sequence the per-symbol steps
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg       <= STATE_COLLECT;
      step_reg        <= 4'd0;
      drain_reg       <= 5'd0;
      input_pipe_reg  <= {(MAC_LAT + 2) {1'b0}};
      last_pipe_reg   <= {(MAC_LAT + 1) {1'b0}};
      diff_pipe_reg   <= {MAC_LAT{1'b0}};
      rotate_pipe_reg <= {(ISSUE_LAT + ROTATE_LAT) {1'b0}};
      clear_reg       <= 1'b1;
      angle_start_reg <= 1'b0;
      recip_start_reg <= 1'b0;
      gain_pipe_reg   <= 4'd0;
      m_valid         <= 1'b0;
    end else begin
      input_pipe_reg <= {input_pipe_reg[MAC_LAT:0], s_valid};
      last_pipe_reg <= {last_pipe_reg[MAC_LAT-1:0], s_valid && (s_index == LAST_INDEX)};
      diff_pipe_reg <= {
        diff_pipe_reg[MAC_LAT-2:0],
        input_pipe_reg[MAC_LAT+1] && (index_pipe_reg[MAC_LAT+1] >= 4'd8)
            && (index_pipe_reg[MAC_LAT+1] < GAIN_PILOTS)
      };
      angle_start_reg <= 1'b0;
      recip_start_reg <= 1'b0;
      clear_reg <= 1'b0;
      m_valid <= 1'b0;
      rotate_pipe_reg <= {rotate_pipe_reg[ISSUE_LAT+ROTATE_LAT-2:0], state_reg == STATE_ROTATE};
      gain_pipe_reg <= {gain_pipe_reg[2:0], 1'b0};
      case (state_reg)
        STATE_COLLECT: begin
          if (last_pipe_reg[MAC_LAT]) drain_reg <= 5'd1;
          else if (drain_reg != 5'd0) drain_reg <= drain_reg + 5'd1;
          if (drain_reg == 5'd6) begin
            drain_reg       <= 5'd0;
            angle_start_reg <= 1'b1;
            recip_start_reg <= 1'b1;
            state_reg       <= STATE_ANGLE;
          end
        end
        STATE_ANGLE: begin
          if (angle_valid) begin
            step_reg  <= 4'd0;
            state_reg <= STATE_ROTATE;
          end
        end
        STATE_ROTATE: begin
          step_reg <= step_reg + 4'd1;
          if (step_reg == LAST_STEP) state_reg <= STATE_DRAIN;
        end
        STATE_DRAIN: begin
          drain_reg <= drain_reg + 5'd1;
          if (drain_reg == ROTATE_DRAIN) begin
            drain_reg     <= 5'd0;
            gain_pipe_reg <= 4'd1;
            state_reg     <= STATE_GAIN;
          end
        end
        default: begin
          if (gain_pipe_reg[3]) begin
            m_valid   <= 1'b1;
            clear_reg <= 1'b1;
            state_reg <= STATE_COLLECT;
          end
        end
      endcase
    end
  end

  // Derotate the pilots by the measured slope, two at a time
  // The phase product is kept modulo 2^24, the turn that phase_of reads, so
  // its carry chain stays at 24 bits.
  always @(posedge clk) begin
    if (angle_valid) angle_reg <= angle;
    if (angle_valid) bulk_reg <= s_bulk;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      phase_product_reg[lane] <= {14'd0, step_reg[2:0], lane[0], 5'b10001}
                               * {{8{angle_reg[15]}}, angle_reg};
      phase_hold_reg[lane] <= phase_product_reg[lane];
      phase_reg[lane] <= phase_of(phase_hold_reg[lane]);
      issue_value_reg[lane][0] <= zn_store_reg[{step_reg[2:0], lane[0]}];
      for (stage = 1; stage < ISSUE_LAT; stage = stage + 1)
      issue_value_reg[lane][stage] <= issue_value_reg[lane][stage-1];
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  function [15:0] phase_of;
    input [23:0] product;
    reg [23:0] rounded;
    begin
      rounded  = 24'd128 - product;
      phase_of = rounded[23:8];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  genvar rotate_lane;
  generate
    for (rotate_lane = 0; rotate_lane < LANES; rotate_lane = rotate_lane + 1) begin : g_lane
      pvl_chest_rotate #(
          .RETIME(1)
      ) u_rotate (
          .clk    (clk),
          .s_angle(phase_reg[rotate_lane]),
          .s_re   (issue_value_reg[rotate_lane][ISSUE_LAT-1][31:16]),
          .s_im   (issue_value_reg[rotate_lane][ISSUE_LAT-1][15:0]),
          .m_re   (rotated_re[rotate_lane]),
          .m_im   (rotated_im[rotate_lane])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (state_reg == STATE_ANGLE) begin
      gain_sum_re_reg <= {GAIN_SUM_W{1'b0}};
      gain_sum_im_reg <= {GAIN_SUM_W{1'b0}};
    end else if (rotate_pipe_reg[ISSUE_LAT+ROTATE_LAT-1]) begin
      gain_sum_re_reg <= gain_sum_re_reg + {{4{rotated_re[0][15]}}, rotated_re[0]}
                                         + {{4{rotated_re[1][15]}}, rotated_re[1]};
      gain_sum_im_reg <= gain_sum_im_reg + {{4{rotated_im[0][15]}}, rotated_im[0]}
                                         + {{4{rotated_im[1][15]}}, rotated_im[1]};
    end
  end

  // Scale the pilot channel power by the clip ratio
  always @(posedge clk) begin
    if (recip_start_reg) begin
      power_shift_reg <= (bit_length40(power_sum) > 24) ? bit_length40(power_sum) - 6'd24 : 6'd0;
      power_zero_reg  <= (power_sum == {SUM_W{1'b0}});
      ratio_reg       <= s_ratio;
    end
  end

  assign power_shifted = power_sum >> power_shift_reg;

  always @(posedge clk) begin
    power_value_reg <= power_shifted[23:0];
  end

  pvl_mult #(
      .A_W   (24),
      .B_W   (16),
      .SIGNED(0),
      .STAGES(3)
  ) u_ratio (
      .clk    (clk),
      .a      (power_value_reg),
      .b      (ratio_reg),
      .product(ratio_product)
  );

  // Round by 14 bits, carrying into the top bits a clock later
  always @(posedge clk) begin
    scaled_low_reg  <= {1'b0, ratio_product[37:14]} + {24'd0, ratio_product[13]};
    scaled_high_reg <= ratio_product[39:38];
    scaled_reg      <= {scaled_high_reg + {1'b0, scaled_low_reg[24]}, scaled_low_reg[23:0]};
    ratio_shift_reg <= scaled_reg[25] ? 2'd2 : {1'b0, scaled_reg[24]};
    scaled_zero_reg <= power_zero_reg || (scaled_reg == 26'd0);
    scaled_hold_reg <= scaled_reg;
  end

  assign recip_wide  = scaled_hold_reg >> ratio_shift_reg;
  assign recip_value = scaled_zero_reg ? 24'd1 : recip_wide[23:0];

  // Reciprocal of the scaled power
  always @(posedge clk) begin
    if (!rst_n || flush) recip_delay_reg <= {RATIO_LAT{1'b0}};
    else recip_delay_reg <= {recip_delay_reg[RATIO_LAT-2:0], recip_start_reg};
  end

  pvl_recip #(
      .TAG_W(1)
  ) u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(recip_delay_reg[RATIO_LAT-1]),
      .s_value(recip_value),
      .s_tag  (scaled_zero_reg),
      .m_valid(recip_valid),
      .m_recip(recip),
      .m_shift(recip_shift),
      .m_tag  (recip_zero)
  );

  // Keep a copy of the reciprocal for each product, to halve its fan-out
  (* keep *)
  always @(posedge clk) begin
    if (recip_valid) recip_re_reg <= recip;
  end

  (* keep *)
  always @(posedge clk) begin
    if (recip_valid) recip_im_reg <= recip;
  end

  // The rounding shift is one more than the excess and at least one. Keep
  // the shift below the rounding bit, which is the excess or zero, to take
  // the compare off the path through the products.
  assign gain_excess = $signed(
      {3'b000, recip_shift}
  ) + $signed(
      {2'b00, power_shift_reg}
  ) + $signed(
      {6'b000000, ratio_shift_reg}
  ) - $signed(
      {2'b00, s_scale}
  );

  always @(posedge clk) begin
    if (recip_valid) begin
      gain_shift_reg <= gain_excess[LENGTH_W+1] ? {(LENGTH_W + 2) {1'b0}} : gain_excess;
      gain_zero_reg  <= recip_zero;
    end
  end

  // Scale the derotated sum to the gain
  pvl_mult #(
      .A_W   (GAIN_SUM_W),
      .B_W   (RECIP_W),
      .SIGNED(1),
      .STAGES(GAIN_STAGES)
  ) u_gain_re (
      .clk    (clk),
      .a      (gain_sum_re_reg),
      .b      ({1'b0, recip_re_reg}),
      .product(gain_product_re)
  );

  pvl_mult #(
      .A_W   (GAIN_SUM_W),
      .B_W   (RECIP_W),
      .SIGNED(1),
      .STAGES(GAIN_STAGES)
  ) u_gain_im (
      .clk    (clk),
      .a      (gain_sum_im_reg),
      .b      ({1'b0, recip_im_reg}),
      .product(gain_product_im)
  );

  always @(posedge clk) begin
    gain_half_re_reg <= shift_clamp18(gain_product_re, gain_shift_reg);
    gain_half_im_reg <= shift_clamp18(gain_product_im, gain_shift_reg);
  end

  assign slope_wide = -$signed(
      {{4{angle_reg[15]}}, angle_reg}
  ) - $signed(
      {{4{bulk_reg[15]}}, bulk_reg}
  );

  // Give the slope early, as soon as its angle is known
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      early_pending_reg <= 1'b0;
      m_early_valid     <= 1'b0;
    end else begin
      early_pending_reg <= state_reg == STATE_ANGLE && angle_valid;
      m_early_valid     <= early_pending_reg;
    end
    if (early_pending_reg) begin
      if (slope_wide > 32767) m_early_slope <= 16'h7FFF;
      else if (slope_wide < -32768) m_early_slope <= 16'h8000;
      else m_early_slope <= slope_wide[15:0];
    end
  end

  always @(posedge clk) begin
    if (gain_pipe_reg[3]) begin
      m_gain_re <= gain_zero_reg ? 16'd0 : half_sat16(gain_half_re_reg);
      m_gain_im <= gain_zero_reg ? 16'd0 : half_sat16(gain_half_im_reg);
      if (slope_wide > 32767) m_slope <= 16'h7FFF;
      else if (slope_wide < -32768) m_slope <= 16'h8000;
      else m_slope <= slope_wide[15:0];
    end
  end

endmodule
