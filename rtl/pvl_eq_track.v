// Pilot gain and slope tracking
`include "pvl_defs.vh"

module pvl_eq_track (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire [ `PVL_CFG_W-1:0] cfg_new,
    input  wire [ `PVL_CFG_W-1:0] cfg_old,
    input  wire                   cfg_epoch,
    input  wire                   s_valid,
    input  wire [   `PVL_K_W-1:0] s_k,
    input  wire [ `PVL_BIN_W-1:0] s_h_re,
    input  wire [ `PVL_BIN_W-1:0] s_h_im,
    input  wire [           15:0] s_noise,
    input  wire                   s_first,
    // Only the type of the tags is read.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`PVL_STAG_W-1:0] s_tag,
    input  wire                   pg_valid,
    input  wire [           15:0] pg_gain_re,
    input  wire [           15:0] pg_gain_im,
    input  wire [           15:0] pg_slope,
    input  wire [`PVL_STAG_W-1:0] pg_tag,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                   ps_valid,
    input  wire [           15:0] ps_slope,
    output reg                    m_valid,
    output reg  [           15:0] m_gain_re,
    output reg  [           15:0] m_gain_im,
    output reg  [           15:0] m_slope,
    output reg  [           29:0] m_gain_var,
    output reg  [           29:0] m_slope_var
);

  localparam STATE_W = 24;
  localparam WEIGHT_W = 16;
  localparam MULT_LAT = 3;
  localparam LATENCY = 6;
  localparam AT_SUM = 4;
  localparam SUM_LOW_W = 18;
  localparam SUM_HIGH_W = 18;
  localparam POWER_W = SUM_LOW_W + SUM_HIGH_W;
  localparam NOISE_SUM_W = 20;
  localparam PILOT_W = 32;
  localparam FACTOR_W = 16;
  localparam VAR_W = 30;
  localparam RECIP_LAT = `PVL_RECIP_LAT;
  localparam [3:0] LAST_GAIN_PILOT = 4'd13;
  localparam [5:0] DEPTH_MIN = 6'd8;
  localparam [5:0] DEPTH_MAX = 6'd32;

  `include "pvl_eq_track_table.vh"

  // Symbol decode, formed ahead of pg_valid from the pilot pass tag
  reg                            tag_data_reg;
  reg        [`PVL_SYMNUM_W-1:0] tag_symbol_reg;
  reg        [              5:0] depth_reg;
  reg                            depth_off_reg;
  reg                            first_reg;
  reg        [              4:0] index_reg;
  reg        [              4:0] factor_index_reg;
  reg                            steady_reg;
  reg        [     WEIGHT_W-1:0] weight_gain_reg;
  reg        [     WEIGHT_W-1:0] weight_offset_reg;
  reg        [     WEIGHT_W-1:0] weight_rate_reg;
  reg        [     FACTOR_W-1:0] factor_gain_reg;
  reg        [     FACTOR_W-1:0] factor_slope_reg;

  // Output stage
  reg        [        LATENCY:1] update_pipe_reg;
  reg                            update_data_reg;
  reg        [             15:0] raw_gain_re_reg;
  reg        [             15:0] raw_gain_im_reg;
  reg        [             15:0] raw_slope_reg;
  reg        [        VAR_W-1:0] gain_var_hold_reg;
  reg        [        VAR_W-1:0] slope_var_hold_reg;

  // Pilot sums of the header
  reg        [    SUM_LOW_W-1:0] power_low_reg;
  reg        [   SUM_HIGH_W-1:0] power_high_reg;
  reg        [              1:0] power_carry_reg;
  reg        [  NOISE_SUM_W-1:0] noise_sum_reg;
  reg        [              1:0] pilot_pipe_reg;
  reg        [              1:0] clear_pipe_reg;
  reg        [             15:0] noise_pipe_reg      [        0:1];

  // Pilot term
  reg        [      POWER_W-1:0] power_hold_reg;
  reg        [  NOISE_SUM_W-1:0] noise_hold_reg;
  reg        [              3:0] power_trim_reg;
  reg        [             23:0] power_norm_reg;
  reg                            power_zero_reg;
  reg        [              3:0] trim_pipe_reg       [0:RECIP_LAT];
  reg        [  NOISE_SUM_W-1:0] noise_norm_pipe_reg [0:RECIP_LAT];
  reg        [    RECIP_LAT+3:0] zero_pipe_reg;
  reg        [  NOISE_SUM_W-1:0] pilot_noise_reg;
  reg        [             15:0] pilot_recip_reg;
  reg signed [              6:0] pilot_shift_reg;
  reg signed [              6:0] pilot_shift_pipe_reg[ 1:MULT_LAT];
  reg        [      PILOT_W-1:0] pilot_term_reg;
  reg        [             16:0] gain_var_low_reg;
  reg        [             13:0] gain_var_high_reg;
  reg        [             16:0] slope_var_low_reg;
  reg        [             13:0] slope_var_high_reg;
  reg        [        VAR_W-1:0] gain_var_reg;
  reg        [        VAR_W-1:0] slope_var_reg;

  // Only the depth field of the configuration is used.
  // verilator lint_off UNUSEDSIGNAL
  wire       [   `PVL_CFG_W-1:0] cfg_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire                           pilot_bin;
  wire                           header_bin;
  wire       [             31:0] square_re;
  wire       [             31:0] square_im;
  wire       [    SUM_LOW_W+1:0] power_low_sum;
  wire       [      POWER_W-1:0] power_sum;
  // The recip's valid and tag are not needed, since the term runs every clock.
  // verilator lint_off UNUSEDSIGNAL
  wire                           recip_valid;
  wire                           recip_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire       [             15:0] recip;
  wire       [              4:0] recip_shift;
  wire       [ NOISE_SUM_W+15:0] pilot_product;
  // The factors stay below 2^14, so the top two bits of the high products
  // are zero, and the low products keep their high half only.
  // verilator lint_off UNUSEDSIGNAL
  wire       [             31:0] gain_high_product;
  wire       [             31:0] gain_low_product;
  wire       [             31:0] slope_high_product;
  wire       [             31:0] slope_low_product;
  // verilator lint_on UNUSEDSIGNAL
  wire       [             15:0] early_slope;
  wire                           at_floor;
  wire       [      STATE_W-1:0] prediction;
  wire       [      STATE_W-1:0] offset;
  wire                           gain_update;
  wire       [             15:0] tracked_gain_re;
  wire       [             15:0] tracked_gain_im;
  wire       [              5:0] depth_field;
  wire       [              5:0] depth_clamped;
  wire       [              4:0] depth_last;

  // The phase step needs the low 14 bits of the bulk fraction only.
  // verilator lint_off UNUSEDSIGNAL
  wire       [             15:0] bulk;
  // verilator lint_on UNUSEDSIGNAL

  assign bulk = pg_tag[`PVL_STAG_BULK];

  // Take the configuration of the pilot pass's epoch
  assign cfg_tag = (pg_tag[`PVL_STAG_EPOCH] == cfg_epoch) ? cfg_new : cfg_old;
  assign depth_field = cfg_tag[`PVL_CFG_TRACK_DEPTH];
  assign depth_clamped = (depth_field < DEPTH_MIN) ? DEPTH_MIN :
      (depth_field > DEPTH_MAX) ? DEPTH_MAX : depth_field;
  assign depth_last = depth_reg[4:0] - 5'd1;

  // Decode the symbol of the pilot pass
  always @(posedge clk) begin
    tag_data_reg   <= pg_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA;
    tag_symbol_reg <= pg_tag[`PVL_STAG_SYMBOL];
    depth_reg      <= depth_clamped;
    depth_off_reg  <= depth_field == 6'd0;
  end

  // Choose the weight and variance entries
  always @(posedge clk) begin
    first_reg <= tag_symbol_reg == {`PVL_SYMNUM_W{1'b0}} || depth_off_reg;
    if (tag_symbol_reg == {`PVL_SYMNUM_W{1'b0}} || depth_off_reg) begin
      index_reg        <= 5'd0;
      factor_index_reg <= 5'd0;
      steady_reg       <= 1'b0;
    end else if (tag_symbol_reg < {5'd0, depth_reg}) begin
      index_reg        <= tag_symbol_reg[4:0];
      factor_index_reg <= tag_symbol_reg[4:0];
      steady_reg       <= 1'b0;
    end else begin
      index_reg        <= depth_last;
      factor_index_reg <= depth_last;
      steady_reg       <= tag_symbol_reg >= {4'd0, depth_reg, 1'b0};
    end
  end

  always @(posedge clk) begin
    weight_gain_reg <= track_gain_weight(index_reg);
    weight_offset_reg <= track_offset_weight(index_reg);
    weight_rate_reg <= track_rate_weight(index_reg);
    factor_gain_reg <= steady_reg ? track_gain_steady(
        factor_index_reg
    ) : track_gain_growing(
        factor_index_reg
    );
    factor_slope_reg <= steady_reg ? track_offset_steady(
        factor_index_reg
    ) : track_offset_growing(
        factor_index_reg
    );
  end

  // Fit the residual timing as a line
  assign at_floor = !first_reg && index_reg == depth_last;

  pvl_eq_track_line u_line (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .ps_valid     (ps_valid),
      .ps_slope     (ps_slope),
      .bulk         (bulk[13:0]),
      .data         (tag_data_reg),
      .first        (first_reg),
      .at_floor     (at_floor),
      .weight_offset(weight_offset_reg),
      .weight_rate  (weight_rate_reg),
      .early_slope  (early_slope),
      .prediction   (prediction),
      .offset       (offset)
  );

  // Average the turned raw gains
  pvl_eq_track_gain u_gain (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .ps_valid   (ps_valid),
      .pg_valid   (pg_valid),
      .pg_gain_re (pg_gain_re),
      .pg_gain_im (pg_gain_im),
      .weight_gain(weight_gain_reg),
      .early_slope(early_slope),
      .prediction (prediction),
      .offset     (offset),
      .update     (gain_update),
      .gain_re    (tracked_gain_re),
      .gain_im    (tracked_gain_im)
  );

  // Take the raw values at pg_valid
  always @(posedge clk) begin
    if (pg_valid) begin
      update_data_reg    <= tag_data_reg;
      raw_gain_re_reg    <= pg_gain_re;
      raw_gain_im_reg    <= pg_gain_im;
      raw_slope_reg      <= pg_slope;
      gain_var_hold_reg  <= tag_data_reg ? gain_var_reg : {VAR_W{1'b0}};
      slope_var_hold_reg <= tag_data_reg ? slope_var_reg : {VAR_W{1'b0}};
    end
  end

  // Step the gain pipeline
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      update_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      update_pipe_reg <= {update_pipe_reg[LATENCY-1:1], pg_valid};
    end
  end

  assign gain_update = update_pipe_reg[AT_SUM] && update_data_reg;

  // Round the tracked offset for the equalizer
  // The low bits below the rounding bit do not change the result.
  // verilator lint_off UNUSEDSIGNAL
  function [15:0] round_state;
    input signed [STATE_W-1:0] value;
    reg signed [STATE_W-7:0] rounded;
    begin
      rounded = ($signed(value[STATE_W-1:7]) + 18'sd1) >>> 1;
      if (rounded > 18'sd32767) round_state = 16'h7FFF;
      else round_state = rounded[15:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= update_pipe_reg[LATENCY-1];
    end
    if (update_data_reg) begin
      m_gain_re <= tracked_gain_re;
      m_gain_im <= tracked_gain_im;
      m_slope   <= round_state(offset);
    end else begin
      m_gain_re <= raw_gain_re_reg;
      m_gain_im <= raw_gain_im_reg;
      m_slope   <= raw_slope_reg;
    end
    m_gain_var  <= gain_var_hold_reg;
    m_slope_var <= slope_var_hold_reg;
  end

  // Square the channel of the header's gain pilots
  assign header_bin = s_valid && s_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER;
  assign pilot_bin  = header_bin && s_k[4:0] == 5'd17 && s_k[8:5] <= LAST_GAIN_PILOT;

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_square_re (
      .clk    (clk),
      .a      (s_h_re),
      .b      (s_h_re),
      .product(square_re)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_square_im (
      .clk    (clk),
      .a      (s_h_im),
      .b      (s_h_im),
      .product(square_im)
  );

  // Sum the header's pilot power and noise, the high half one clock later
  assign power_low_sum = {2'b00, power_low_reg} + {2'b00, square_re[SUM_LOW_W-1:0]} +
      {2'b00, square_im[SUM_LOW_W-1:0]};
  assign power_sum = {power_high_reg, power_low_reg};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pilot_pipe_reg  <= 2'b00;
      clear_pipe_reg  <= 2'b00;
      power_low_reg   <= {SUM_LOW_W{1'b0}};
      power_high_reg  <= {SUM_HIGH_W{1'b0}};
      power_carry_reg <= 2'b00;
      noise_sum_reg   <= {NOISE_SUM_W{1'b0}};
    end else begin
      pilot_pipe_reg <= {pilot_pipe_reg[0], pilot_bin};
      clear_pipe_reg <= {clear_pipe_reg[0], header_bin && s_first};
      if (clear_pipe_reg[1]) begin
        power_low_reg   <= {SUM_LOW_W{1'b0}};
        power_high_reg  <= {SUM_HIGH_W{1'b0}};
        power_carry_reg <= 2'b00;
        noise_sum_reg   <= {NOISE_SUM_W{1'b0}};
      end else begin
        power_high_reg <= power_high_reg + {{(SUM_HIGH_W - 2) {1'b0}}, power_carry_reg} +
            (pilot_pipe_reg[1] ? {{(SUM_HIGH_W - 14) {1'b0}}, square_re[31:SUM_LOW_W]} +
            {{(SUM_HIGH_W - 14) {1'b0}}, square_im[31:SUM_LOW_W]} : {SUM_HIGH_W{1'b0}});
        if (pilot_pipe_reg[1]) begin
          power_low_reg   <= power_low_sum[SUM_LOW_W-1:0];
          power_carry_reg <= power_low_sum[SUM_LOW_W+1:SUM_LOW_W];
          noise_sum_reg   <= noise_sum_reg + {4'd0, noise_pipe_reg[1]};
        end else begin
          power_carry_reg <= 2'b00;
        end
      end
    end
  end

  always @(posedge clk) begin
    noise_pipe_reg[0] <= s_noise;
    noise_pipe_reg[1] <= noise_pipe_reg[0];
  end

  // Normalize the pilot power for the reciprocal
  function [3:0] power_trim;
    input [POWER_W-1:0] value;
    integer position;
    begin
      power_trim = 4'd0;
      for (position = 24; position < POWER_W; position = position + 1) begin
        if (value[position]) power_trim = position[3:0] + 4'd9;
      end
    end
  endfunction

  always @(posedge clk) begin
    power_hold_reg <= power_sum;
    noise_hold_reg <= noise_sum_reg;
    power_trim_reg <= power_trim(power_sum);
    power_norm_reg <= power_hold_shift(power_hold_reg, power_trim_reg);
    power_zero_reg <= power_hold_reg == {POWER_W{1'b0}};
    trim_pipe_reg[0] <= power_trim_reg;
    noise_norm_pipe_reg[0] <= noise_hold_reg;
  end

  // The trim leaves nothing above bit 23.
  // verilator lint_off UNUSEDSIGNAL
  function [23:0] power_hold_shift;
    input [POWER_W-1:0] value;
    input [3:0] trim;
    reg [POWER_W-1:0] shifted;
    begin
      shifted = value >> trim;
      power_hold_shift = (value == {POWER_W{1'b0}}) ? 24'd1 : shifted[23:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  pvl_recip #(
      .TAG_W(1)
  ) u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(1'b1),
      .s_value(power_norm_reg),
      .s_tag  (1'b0),
      .m_valid(recip_valid),
      .m_recip(recip),
      .m_shift(recip_shift),
      .m_tag  (recip_tag)
  );

  integer stage;

  always @(posedge clk) begin
    for (stage = 1; stage <= RECIP_LAT; stage = stage + 1) begin
      trim_pipe_reg[stage] <= trim_pipe_reg[stage-1];
      noise_norm_pipe_reg[stage] <= noise_norm_pipe_reg[stage-1];
    end
    zero_pipe_reg <= {zero_pipe_reg[RECIP_LAT+2:0], power_zero_reg};
  end

  // Scale the pilot noise by the reciprocal of the power
  always @(posedge clk) begin
    pilot_noise_reg <= noise_norm_pipe_reg[RECIP_LAT];
    pilot_recip_reg <= recip;
    pilot_shift_reg <= $signed(
        {2'b00, recip_shift}
    ) + $signed(
        {3'b000, trim_pipe_reg[RECIP_LAT]}
    ) - 7'sd19;
    pilot_shift_pipe_reg[1] <= pilot_shift_reg;
    for (stage = 2; stage <= MULT_LAT; stage = stage + 1) begin
      pilot_shift_pipe_reg[stage] <= pilot_shift_pipe_reg[stage-1];
    end
  end

  pvl_mult #(
      .A_W   (NOISE_SUM_W),
      .B_W   (16),
      .SIGNED(0),
      .STAGES(MULT_LAT)
  ) u_pilot (
      .clk    (clk),
      .a      (pilot_noise_reg),
      .b      (pilot_recip_reg),
      .product(pilot_product)
  );

  function [PILOT_W-1:0] pilot_scale;
    input [NOISE_SUM_W+15:0] value;
    input signed [6:0] shift;
    reg [NOISE_SUM_W+15+32:0] wide;
    begin
      if (shift >= 0) wide = {32'd0, value} >> shift;
      else wide = {32'd0, value} << (-shift);
      if (wide[NOISE_SUM_W+15+32:PILOT_W] != {(NOISE_SUM_W + 16) {1'b0}})
        pilot_scale = {PILOT_W{1'b1}};
      else pilot_scale = wide[PILOT_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pilot_term_reg <= {PILOT_W{1'b0}};
    end else begin
      pilot_term_reg <= zero_pipe_reg[RECIP_LAT+3] ? {PILOT_W{1'b0}} :
          pilot_scale(pilot_product, pilot_shift_pipe_reg[MULT_LAT]);
    end
  end

  // Weight the pilot term by the variance factors of the symbol
  // P is split into halves, so (P C) >> 16 is the high half's product plus
  // the low half's product without its low 16 bits.
  pvl_mult #(
      .A_W   (16),
      .B_W   (FACTOR_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_gain_high (
      .clk    (clk),
      .a      (pilot_term_reg[31:16]),
      .b      (factor_gain_reg),
      .product(gain_high_product)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (FACTOR_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_gain_low (
      .clk    (clk),
      .a      (pilot_term_reg[15:0]),
      .b      (factor_gain_reg),
      .product(gain_low_product)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (FACTOR_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_slope_high (
      .clk    (clk),
      .a      (pilot_term_reg[31:16]),
      .b      (factor_slope_reg),
      .product(slope_high_product)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (FACTOR_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_slope_low (
      .clk    (clk),
      .a      (pilot_term_reg[15:0]),
      .b      (factor_slope_reg),
      .product(slope_low_product)
  );

  // Join the halves, the carry one clock later
  always @(posedge clk) begin
    gain_var_low_reg <= {1'b0, gain_high_product[15:0]} + {1'b0, gain_low_product[31:16]};
    gain_var_high_reg <= gain_high_product[29:16];
    slope_var_low_reg <= {1'b0, slope_high_product[15:0]} + {1'b0, slope_low_product[31:16]};
    slope_var_high_reg <= slope_high_product[29:16];
    gain_var_reg <= {gain_var_high_reg + {13'd0, gain_var_low_reg[16]}, gain_var_low_reg[15:0]};
    slope_var_reg <= {slope_var_high_reg + {13'd0, slope_var_low_reg[16]}, slope_var_low_reg[15:0]};
  end

endmodule
