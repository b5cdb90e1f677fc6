// Equalizer clip unit
`include "pvl_defs.vh"

module pvl_eq_clip #(
    parameter ACO_BUILD = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire [ `PVL_CFG_W-1:0] cfg_new,
    input  wire [ `PVL_CFG_W-1:0] cfg_old,
    input  wire                   cfg_epoch,
    input  wire                   mv_valid,
    input  wire [           31:0] mv_var,
    input  wire [`PVL_STAG_W-1:0] mv_tag,
    input  wire                   s_valid,
    input  wire [   `PVL_K_W-1:0] s_k,
    input  wire [ `PVL_BIN_W-1:0] s_h_re,
    input  wire [ `PVL_BIN_W-1:0] s_h_im,
    input  wire [           15:0] s_noise,
    input  wire                   s_last,
    input  wire [`PVL_STAG_W-1:0] s_tag,
    output reg                    m_valid,
    output reg  [           15:0] m_ratio,
    output reg  [           35:0] m_kq,
    output reg  [`PVL_STAG_W-1:0] m_tag
);

  `include "pvl_eq_clip_table.vh"

  localparam [15:0] RATIO_ONE = 16'd16384;
  localparam KQ_W = 36;
  localparam [KQ_W-1:0] KQ_MAX = {KQ_W{1'b1}};
  localparam [9:0] GAIN_FACTOR = (ACO_BUILD != 0) ? 10'd751 : 10'd511;
  localparam [47:0] ALPHA_FULL = (ACO_BUILD != 0) ? 48'h0000_8000_0100 : 48'h0001_0000_0100;
  localparam [14:0] DISTANCE_MAX = 15'd32767;
  localparam MUL_WAIT = 3;
  localparam ADD_WAIT = 2;
  localparam RECIP_WAIT = `PVL_RECIP_LAT;
  localparam [4:0] ROOT_STEPS = 5'd17;

  // Engine states
  localparam [5:0] ST_IDLE = 6'd0;
  localparam [5:0] ST_FRAME_RECIP = 6'd1;
  localparam [5:0] ST_FRAME_LOW = 6'd2;
  localparam [5:0] ST_FRAME_SCALE = 6'd3;
  localparam [5:0] ST_FRAME_GAIN = 6'd4;
  localparam [5:0] ST_SIGNAL = 6'd5;
  localparam [5:0] ST_VARIANCE = 6'd6;
  localparam [5:0] ST_ROOT_START = 6'd7;
  localparam [5:0] ST_ROOT = 6'd8;
  localparam [5:0] ST_ROOT_RECIP = 6'd9;
  localparam [5:0] ST_UPPER = 6'd10;
  localparam [5:0] ST_LOWER = 6'd11;
  localparam [5:0] ST_LOWER_DONE = 6'd12;
  localparam [5:0] ST_TABLE = 6'd13;
  localparam [5:0] ST_SUM_TAIL = 6'd14;
  localparam [5:0] ST_ALPHA = 6'd15;
  localparam [5:0] ST_MOMENT2 = 6'd16;
  localparam [5:0] ST_MOMENT1 = 6'd17;
  localparam [5:0] ST_SQUARE_TAIL = 6'd18;
  localparam [5:0] ST_SQUARE_MEAN = 6'd19;
  localparam [5:0] ST_NOISE_TAIL = 6'd20;
  localparam [5:0] ST_NOISE_MEAN = 6'd21;
  localparam [5:0] ST_NOISE_DONE = 6'd22;
  localparam [5:0] ST_ATTENUATION = 6'd23;
  localparam [5:0] ST_RATIO = 6'd24;
  localparam [5:0] ST_INVERSE = 6'd25;
  localparam [5:0] ST_CLIP_TERM = 6'd26;
  localparam [5:0] ST_CLIP_DONE = 6'd27;
  localparam [5:0] ST_OUTPUT = 6'd28;
  localparam [5:0] ST_REFINE_SQUARE = 6'd29;
  localparam [5:0] ST_REFINE_SUM = 6'd30;
  localparam [5:0] ST_REFINE_SCALE = 6'd31;
  localparam [5:0] ST_REFINE_UPPER = 6'd32;
  localparam [5:0] ST_REFINE_LOWER = 6'd33;
  localparam [5:0] ST_ACO_TAIL = 6'd34;
  localparam [5:0] ST_ACO_SQUARE = 6'd35;
  localparam [5:0] ST_ACO_PRODUCT = 6'd36;
  localparam [5:0] ST_ACO_HALF = 6'd37;
  localparam [5:0] ST_ACO_DRIFT = 6'd38;
  localparam [5:0] ST_ACO_MEAN = 6'd39;
  localparam [5:0] ST_ACO_RATIO = 6'd40;
  localparam [47:0] ACO_HALF = 48'h0000_8000_0000;
  localparam [9:0] ACO_FACTOR = 10'd751;

  // Count the bits of a value up to 48 bits
  function [5:0] bit_length;
    input [47:0] value;
    integer position;
    begin
      bit_length = 6'd0;
      for (position = 0; position < 48; position = position + 1) begin
        if (value[position]) bit_length = position[5:0] + 6'd1;
      end
    end
  endfunction


  // Count the bits above a width
  function [4:0] trim_of;
    input [47:0] value;
    input [5:0] width;
    reg [5:0] length;
    begin
      length  = bit_length(value);
      trim_of = (length > width) ? length[4:0] - width[4:0] : 5'd0;
    end
  endfunction

  // Round by a signed shift and saturate to 16 bits unsigned
  function [15:0] usat16_round;
    input [47:0] value;
    input signed [7:0] shift;
    reg [47:0] high;
    reg [15:0] rounded;
    begin
      if (shift <= 0) begin
        high = value << (-shift);
        usat16_round = (high > 48'hFFFF) ? 16'hFFFF : high[15:0];
      end else begin
        high = value >> (shift - 1);
        rounded = high[16:1] + {15'd0, high[0]};
        usat16_round = (high > 48'h1FFFE) ? 16'hFFFF : rounded;
      end
    end
  endfunction

  // Measure the rails from the bias, zero when a rail is on the wrong side
  // verilator lint_off UNUSEDSIGNAL
  function [16:0] distance_above;
    input [47:0] rails;
    reg [15:0] rail;
    reg [15:0] bias;
    reg [16:0] difference;
    begin
      rail = rails[47:32];
      bias = rails[15:0];
      difference = {rail[15], rail} - {bias[15], bias};
      distance_above = difference[16] ? 17'd0 : difference;
    end
  endfunction

  function [16:0] distance_below;
    input [47:0] rails;
    reg [15:0] rail;
    reg [15:0] bias;
    reg [16:0] difference;
    begin
      rail = rails[31:16];
      bias = rails[15:0];
      difference = {bias[15], bias} - {rail[15], rail};
      distance_below = difference[16] ? 17'd0 : difference;
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Sum the frame values over the HEADER bins

  wire [40:0] power_sum;
  wire [34:0] band_sum;
  // The noise is rounded from bit 3 or 4 up.
  // verilator lint_off UNUSEDSIGNAL
  wire [24:0] noise_sum;
  // verilator lint_on UNUSEDSIGNAL
  wire        sums_done;
  wire        header_epoch;

  pvl_eq_clip_sums #(
      .ACO_BUILD(ACO_BUILD)
  ) u_sums (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .s_valid    (s_valid),
      .s_k        (s_k),
      .s_h_re     (s_h_re),
      .s_h_im     (s_h_im),
      .s_noise    (s_noise),
      .s_last     (s_last),
      .s_tag      (s_tag),
      .m_power_sum(power_sum),
      .m_band_sum (band_sum),
      .m_noise_sum(noise_sum),
      .m_done     (sums_done),
      .m_epoch    (header_epoch)
  );

  // ---------------------------------------------------------------------------
  // Average the training variances and queue the requests

  wire mv_train1 = mv_valid && mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_TRAIN1;
  wire mv_train2 = mv_valid && mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_TRAIN2;
  wire mv_header = mv_valid && mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER;
  wire mv_data = mv_valid && mv_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA;
  reg [31:0] train1_var_reg;
  // Bit 0 of the sum falls away in the halving.
  // verilator lint_off UNUSEDSIGNAL
  reg [16:0] train_low_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [15:0] train_high_a_reg;
  reg [15:0] train_high_b_reg;
  reg train_add_reg;
  reg [31:0] train_var_reg;
  wire [16:0] train_high_sum = {1'b0, train_high_a_reg} + {1'b0, train_high_b_reg} + {16'd0, train_low_reg[16]};

  always @(posedge clk) begin
    if (mv_train1) train1_var_reg <= mv_var;
    train_add_reg    <= mv_train2;
    train_low_reg    <= {1'b0, train1_var_reg[15:0]} + {1'b0, mv_var[15:0]} + 17'd1;
    train_high_a_reg <= train1_var_reg[31:16];
    train_high_b_reg <= mv_var[31:16];
    if (train_add_reg) begin
      train_var_reg <= {train_high_sum, train_low_reg[15:1]};
    end
  end

  reg frame_request_reg;
  reg frame_ready_reg;
  reg data_request_reg;
  reg [31:0] data_var_reg;
  reg [`PVL_STAG_W-1:0] data_tag_reg;
  reg header_pulse_reg;
  reg [`PVL_STAG_W-1:0] header_tag_reg;
  reg [5:0] state_reg;
  wire engine_idle = state_reg == ST_IDLE;
  wire start_frame = engine_idle && frame_request_reg;
  reg data_settled_reg;
  wire                  start_data = engine_idle && !frame_request_reg && data_request_reg && data_settled_reg &&
      frame_ready_reg;
  // Only the clip fields and MMSE_EN of the configuration are used.
  // verilator lint_off UNUSEDSIGNAL
  wire [`PVL_CFG_W-1:0] header_cfg = (header_epoch == cfg_epoch) ? cfg_new : cfg_old;
  wire [`PVL_CFG_W-1:0] data_cfg = (data_tag_reg[`PVL_STAG_EPOCH] == cfg_epoch) ? cfg_new : cfg_old;
  // verilator lint_on UNUSEDSIGNAL
  reg [47:0] header_rails_reg;
  reg [47:0] data_rails_reg;
  reg mv_data_hold_reg;
  reg [16:0] header_upper_reg;
  reg [16:0] header_lower_reg;
  reg [16:0] data_upper_reg;
  reg [16:0] data_lower_reg;
  reg data_mmse_reg;

  // Take the rails and then their distances ahead of their use
  always @(posedge clk) begin
    mv_data_hold_reg <= mv_data;
    data_settled_reg <= !mv_data && !mv_data_hold_reg;
    header_rails_reg <= {
      header_cfg[`PVL_CFG_CLIP_HIGH], header_cfg[`PVL_CFG_CLIP_LOW], header_cfg[`PVL_CFG_BIAS]
    };
    data_rails_reg <= {
      data_cfg[`PVL_CFG_CLIP_HIGH], data_cfg[`PVL_CFG_CLIP_LOW], data_cfg[`PVL_CFG_BIAS]
    };
    data_mmse_reg <= data_cfg[`PVL_CFG_MMSE_EN];
    header_upper_reg <= distance_above(header_rails_reg);
    header_lower_reg <= distance_below(header_rails_reg);
    data_upper_reg <= distance_above(data_rails_reg);
    data_lower_reg <= distance_below(data_rails_reg);
  end

  always @(posedge clk) begin
    if (!rst_n || flush || mv_train1) begin
      frame_request_reg <= 1'b0;
      data_request_reg  <= 1'b0;
      header_pulse_reg  <= 1'b0;
    end else begin
      header_pulse_reg <= mv_header;
      if (sums_done) frame_request_reg <= 1'b1;
      else if (start_frame) frame_request_reg <= 1'b0;
      if (mv_data) data_request_reg <= 1'b1;
      else if (start_data) data_request_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    header_tag_reg <= mv_tag;
    if (mv_data) begin
      data_var_reg <= mv_var;
      data_tag_reg <= mv_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Share a multiplier, an adder and a reciprocal

  reg  [27:0] mul_a_reg;
  reg  [17:0] mul_b_reg;
  wire [45:0] product;
  reg  [47:0] add_a_reg;
  reg  [47:0] add_b_reg;
  reg         add_subtract_reg;
  reg  [24:0] add_low_reg;
  reg  [23:0] add_high_a_reg;
  reg  [23:0] add_high_b_reg;
  reg  [47:0] add_result_reg;
  reg  [23:0] recip_in_reg;
  wire [15:0] recip;
  wire [ 4:0] recip_shift;
  // The engine waits a fixed time for each result.
  // verilator lint_off UNUSEDSIGNAL
  wire        recip_valid;
  wire        recip_tag;
  // verilator lint_on UNUSEDSIGNAL

  pvl_mult #(
      .A_W   (28),
      .B_W   (18),
      .SIGNED(0),
      .STAGES(3)
  ) u_mult (
      .clk    (clk),
      .a      (mul_a_reg),
      .b      (mul_b_reg),
      .product(product)
  );

  pvl_recip #(
      .TAG_W(1)
  ) u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(1'b1),
      .s_value(recip_in_reg),
      .s_tag  (1'b0),
      .m_valid(recip_valid),
      .m_recip(recip),
      .m_shift(recip_shift),
      .m_tag  (recip_tag)
  );

  // Add or subtract in two 24-bit halves
  wire [23:0] add_b_low = add_subtract_reg ? ~add_b_reg[23:0] : add_b_reg[23:0];
  wire [23:0] add_b_high = add_subtract_reg ? ~add_b_reg[47:24] : add_b_reg[47:24];

  always @(posedge clk) begin
    add_low_reg <= {1'b0, add_a_reg[23:0]} + {1'b0, add_b_low} + {24'd0, add_subtract_reg};
    add_high_a_reg <= add_a_reg[47:24];
    add_high_b_reg <= add_b_high;
    add_result_reg <= {
      add_high_a_reg + add_high_b_reg + {23'd0, add_low_reg[24]}, add_low_reg[23:0]
    };
  end

  // ---------------------------------------------------------------------------
  // Engine

  reg        [            3:0] wait_reg;
  reg        [            4:0] count_reg;
  reg                          job_train_reg;
  reg                          job_mmse_reg;
  reg        [           31:0] job_var_reg;
  reg        [           16:0] upper_distance_reg;
  reg        [           16:0] lower_distance_reg;
  reg        [`PVL_STAG_W-1:0] job_tag_reg;

  // Frame values
  reg        [            4:0] power_trim_reg;
  reg        [            4:0] band_trim_reg;
  reg        [           15:0] band_short_reg;
  reg        [            4:0] power_shift_reg;
  reg signed [            7:0] gain_shift_reg;
  reg        [           20:0] noise_var_reg;
  reg        [           15:0] gain_reg;
  reg                          frame_valid_reg;
  reg        [           15:0] train_recip_reg;
  reg        [            4:0] train_shift_reg;
  reg                          train_zero_reg;

  // Symbol values
  reg        [            4:0] var_trim_reg;
  reg                          rooted_reg;
  reg                          refined_reg;
  reg        [           15:0] refine_scale_reg;
  reg        [           31:0] aco_square_reg;
  reg        [           36:0] aco_drift_reg;
  reg signed [            4:0] root_exponent_reg;
  reg        [           33:0] radicand_reg;
  reg        [           18:0] remainder_reg;
  reg        [           16:0] root_reg;
  reg signed [            7:0] distance_shift_reg;
  reg        [           14:0] upper_reg;
  reg        [           14:0] lower_reg;
  reg        [           31:0] table_value_reg                                       [0:7];
  reg        [           31:0] table_point_reg                                       [0:7];
  reg        [           16:0] tail_sum_reg;
  reg        [           23:0] alpha_reg;
  reg        [           32:0] moment2_sum_reg;
  reg        [           16:0] moment1_diff_reg;
  reg        [           33:0] square_tail_reg;
  reg        [           33:0] square_mean_reg;
  reg        [           15:0] data_recip_reg;
  reg                          clip_left_reg;
  reg        [           32:0] clip_var_reg;
  reg        [           15:0] ratio_reg;
  reg        [            4:0] data_shift_reg;
  reg        [            4:0] kc_trim_reg;
  reg        [       KQ_W-1:0] kq_reg;

  // Select the table items by rail and function
  wire       [            2:0] item = count_reg[2:0];
  wire       [           14:0] item_distance = (item < 3'd3) ? upper_reg : lower_reg;
  wire       [            6:0] item_index = item_distance[14:8];
  wire       [            7:0] item_fraction = item_distance[7:0];
  reg        [           31:0] item_value;
  reg        [           27:0] item_step;

  always @(*) begin
    case (item)
      3'd0, 3'd3: begin
        item_value = clip_tail({1'b0, item_index});
        item_step  = clip_tail_step({1'b0, item_index});
      end
      3'd1, 3'd4: begin
        item_value = clip_moment1({1'b0, item_index});
        item_step  = clip_moment1_step({1'b0, item_index});
      end
      default: begin
        item_value = clip_moment2({1'b0, item_index});
        item_step  = clip_moment2_step({1'b0, item_index});
      end
    endcase
  end

  // Scale a rail distance to sigma units
  function [14:0] distance_of;
    input [47:0] value;
    input signed [7:0] shift;
    reg [47:0] rounded;
    begin
      if (shift <= 0) begin
        rounded = value << (-shift);
      end else begin
        rounded = value >> (shift - 1);
        if (rounded < 48'h10000) rounded = {32'd0, rounded[16:1] + {15'd0, rounded[0]}};
      end
      distance_of = (rounded > {33'd0, DISTANCE_MAX}) ? DISTANCE_MAX : rounded[14:0];
    end
  endfunction

  // Name the table results
  wire [31:0] tail_upper = table_point_reg[0];
  wire [31:0] moment1_upper = table_point_reg[1];
  wire [31:0] moment2_upper = table_point_reg[2];
  wire [31:0] tail_lower = table_point_reg[3];
  wire [31:0] moment1_lower = table_point_reg[4];
  wire [31:0] moment2_lower = table_point_reg[5];
  wire [16:0] moment1_magnitude = moment1_diff_reg[16] ? ~moment1_diff_reg : moment1_diff_reg;
  wire signed [7:0] clip_shift = $signed(
      {2'b00, data_shift_reg, 1'b0}
  ) - 8'sd29 - $signed(
      {3'b000, kc_trim_reg}
  );

  always @(posedge clk) begin
    if (!rst_n || flush || mv_train1) begin
      state_reg       <= ST_IDLE;
      wait_reg        <= 4'd0;
      frame_ready_reg <= 1'b0;
      m_valid         <= 1'b0;
    end else begin
      m_valid <= 1'b0;
      if (header_pulse_reg) begin
        m_valid <= 1'b1;
      end

      if (wait_reg != 4'd0) begin
        wait_reg <= wait_reg - 4'd1;
      end else begin
        case (state_reg)
          ST_IDLE: begin
            if (start_frame) begin
              frame_ready_reg <= 1'b0;
              state_reg       <= ST_FRAME_RECIP;
            end else if (start_data) begin
              state_reg <= ST_SIGNAL;
            end
          end

          // Form the inverse power gain and the noise of the frame
          ST_FRAME_RECIP: begin
            wait_reg  <= RECIP_WAIT;
            state_reg <= ST_FRAME_LOW;
          end
          ST_FRAME_LOW: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_FRAME_SCALE;
          end
          ST_FRAME_SCALE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_FRAME_GAIN;
          end
          ST_FRAME_GAIN: begin
            state_reg <= ST_SIGNAL;
          end

          // Refer the variance to the transmitter and take its root
          ST_SIGNAL: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_VARIANCE;
          end
          ST_VARIANCE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_ROOT_START;
          end
          ST_ROOT_START: begin
            state_reg <= (product[31:0] == 32'd0) ? ST_TABLE : ST_ROOT;
          end
          ST_ROOT: begin
            if (count_reg == ROOT_STEPS - 5'd1) state_reg <= ST_ROOT_RECIP;
          end
          ST_ROOT_RECIP: begin
            wait_reg  <= RECIP_WAIT;
            state_reg <= ST_UPPER;
          end
          ST_UPPER: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_LOWER;
          end
          ST_LOWER: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_LOWER_DONE;
          end
          ST_LOWER_DONE: begin
            state_reg <= ST_TABLE;
          end

          // Interpolate the six table items, streaming
          ST_TABLE: begin
            if (count_reg == 5'd12) state_reg <= (ACO_BUILD != 0) ? ST_ALPHA : ST_SUM_TAIL;
          end

          // Form the attenuation and the clipping noise
          ST_SUM_TAIL: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_ALPHA;
          end
          ST_ALPHA: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= (ACO_BUILD != 0) ? ST_SQUARE_TAIL : ST_MOMENT2;
          end
          ST_MOMENT2: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_MOMENT1;
          end
          ST_MOMENT1: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_SQUARE_TAIL;
          end
          ST_SQUARE_TAIL: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= (ACO_BUILD != 0) ? ST_NOISE_TAIL : ST_SQUARE_MEAN;
          end
          ST_SQUARE_MEAN: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_NOISE_TAIL;
          end
          ST_NOISE_TAIL: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= (ACO_BUILD != 0) ? ST_NOISE_DONE : ST_NOISE_MEAN;
          end
          ST_NOISE_MEAN: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_NOISE_DONE;
          end
          ST_NOISE_DONE: begin
            if (!job_train_reg && rooted_reg && !refined_reg) begin
              state_reg <= (ACO_BUILD != 0) ? ST_ACO_TAIL : ST_REFINE_SQUARE;
            end else begin
              wait_reg  <= RECIP_WAIT;
              state_reg <= ST_ATTENUATION;
            end
          end

          // Refer the clipped variance back to sigma and form the terms again
          ST_REFINE_SQUARE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_REFINE_SUM;
          end
          ST_REFINE_SUM: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_REFINE_SCALE;
          end
          ST_REFINE_SCALE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_REFINE_UPPER;
          end
          ST_ACO_TAIL: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_ACO_SQUARE;
          end
          ST_ACO_SQUARE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_ACO_PRODUCT;
          end
          ST_ACO_PRODUCT: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_ACO_HALF;
          end
          ST_ACO_HALF: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_ACO_DRIFT;
          end
          ST_ACO_DRIFT: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_ACO_MEAN;
          end
          ST_ACO_MEAN: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_ACO_RATIO;
          end
          ST_ACO_RATIO: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_REFINE_SCALE;
          end
          ST_REFINE_UPPER: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_REFINE_LOWER;
          end
          ST_REFINE_LOWER: begin
            state_reg <= ST_TABLE;
          end

          // Keep the training reciprocal, or form the ratio and clip term
          ST_ATTENUATION: begin
            if (job_train_reg) begin
              frame_ready_reg <= 1'b1;
              state_reg       <= ST_IDLE;
            end else begin
              wait_reg  <= MUL_WAIT;
              state_reg <= ST_RATIO;
            end
          end
          ST_RATIO: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_INVERSE;
          end
          ST_INVERSE: begin
            wait_reg  <= MUL_WAIT;
            state_reg <= ST_CLIP_TERM;
          end
          ST_CLIP_TERM: begin
            wait_reg  <= ADD_WAIT;
            state_reg <= ST_CLIP_DONE;
          end
          ST_CLIP_DONE: begin
            state_reg <= ST_OUTPUT;
          end
          ST_OUTPUT: begin
            // The HEADER's pulse goes first when both fall in one clock.
            if (!header_pulse_reg) begin
              m_valid   <= 1'b1;
              state_reg <= ST_IDLE;
            end
          end
          default: state_reg <= ST_IDLE;
        endcase
      end
    end
  end

  // Run the engine's datapath
  // Each trim leaves the value within the kept width.
  // verilator lint_off UNUSEDSIGNAL
  wire [4:0] power_trim = trim_of({7'd0, power_sum}, 6'd24);
  wire [40:0] power_short = power_sum >> power_trim;
  wire [4:0] band_trim = trim_of({13'd0, band_sum}, 6'd16);
  wire [34:0] band_short = band_sum >> band_trim;
  wire [21:0] noise_round = (ACO_BUILD != 0) ? {1'b0, noise_sum[24:4]} + {21'd0, noise_sum[3]} :
      {2'b00, noise_sum[24:5]} + {21'd0, noise_sum[4]};
  wire signed [7:0] gain_shift = $signed(
      {3'b000, power_shift_reg}
  ) + $signed(
      {3'b000, power_trim_reg}
  ) + 8'sd2 - $signed(
      {3'b000, band_trim_reg}
  );
  wire [15:0] gain = usat16_round({10'd0, product[37:0]}, gain_shift_reg);
  wire [31:0] signal_var = add_result_reg[47] ? 32'd0 : add_result_reg[31:0];
  wire [4:0] signal_trim = trim_of({16'd0, signal_var}, 6'd16);
  wire [31:0] signal_short = signal_var >> signal_trim;
  wire [20:0] root_remainder = {remainder_reg, radicand_reg[33:32]};
  wire [20:0] root_trial = {2'b00, root_reg, 2'b01};
  // The remainder stays below twice the root.
  wire [20:0] root_difference = root_remainder - root_trial;
  wire [4:0] clip_trim = trim_of({15'd0, clip_var_reg}, 6'd16);
  wire [32:0] clip_short = clip_var_reg >> clip_trim;
  wire [17:0] recip_square = {1'b0, product[31:15]} + {17'd0, product[14]};
  wire [47:0] refine_ratio = (ACO_BUILD != 0) ? {6'd0, product[45:4]} : add_result_reg;
  wire [15:0] refine_scale = (refine_ratio[47:32] != 16'd0) ? 16'hFFFF : {1'b1, refine_ratio[31:17]};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (header_pulse_reg) begin
      m_ratio <= RATIO_ONE;
      m_kq    <= {KQ_W{1'b0}};
      m_tag   <= header_tag_reg;
    end else if (wait_reg == 4'd0 && state_reg == ST_OUTPUT) begin
      m_ratio <= ratio_reg;
      m_kq    <= kq_reg;
      m_tag   <= job_tag_reg;
    end

    if (start_data) begin
      job_train_reg      <= 1'b0;
      job_var_reg        <= data_var_reg;
      job_tag_reg        <= data_tag_reg;
      job_mmse_reg       <= data_mmse_reg;
      upper_distance_reg <= data_upper_reg;
      lower_distance_reg <= data_lower_reg;
    end

    if (wait_reg == 4'd0) begin
      case (state_reg)
        // Invert the channel power, trim the low-band power, round the noise
        ST_FRAME_RECIP: begin
          power_trim_reg <= power_trim;
          recip_in_reg   <= power_short[23:0];
          band_trim_reg  <= band_trim;
          band_short_reg <= band_short[15:0];
          noise_var_reg  <= noise_round[20:0];
        end
        ST_FRAME_LOW: begin
          power_shift_reg <= recip_shift;
          mul_a_reg       <= {12'd0, band_short_reg};
          mul_b_reg       <= {2'b00, recip};
        end
        ST_FRAME_SCALE: begin
          gain_shift_reg <= gain_shift;
          mul_a_reg <= product[31:4];
          mul_b_reg <= {8'd0, GAIN_FACTOR};
        end
        ST_FRAME_GAIN: begin
          gain_reg           <= gain;
          frame_valid_reg    <= power_sum != 41'd0 && band_sum != 35'd0;
          job_train_reg      <= 1'b1;
          job_var_reg        <= train_var_reg;
          job_mmse_reg       <= 1'b1;
          upper_distance_reg <= header_upper_reg;
          lower_distance_reg <= header_lower_reg;
        end

        // Remove the noise, refer to the transmitter, take the square root
        ST_SIGNAL: begin
          if (job_train_reg && gain_reg == 16'd0) frame_valid_reg <= 1'b0;
          add_a_reg        <= {16'd0, job_var_reg};
          add_b_reg        <= {27'd0, noise_var_reg};
          add_subtract_reg <= 1'b1;
        end
        ST_VARIANCE: begin
          var_trim_reg <= signal_trim;
          mul_a_reg    <= {12'd0, signal_short[15:0]};
          mul_b_reg    <= {2'b00, gain_reg};
        end
        ST_ROOT_START: begin
          rooted_reg    <= product[31:0] != 32'd0;
          refined_reg   <= 1'b0;
          count_reg     <= 5'd0;
          upper_reg     <= DISTANCE_MAX;
          lower_reg     <= DISTANCE_MAX;
          remainder_reg <= 19'd0;
          root_reg      <= 17'd0;
          if (var_trim_reg[0]) begin
            radicand_reg      <= {1'b0, product[31:0], 1'b0};
            root_exponent_reg <= $signed(var_trim_reg) - 5'sd13;
          end else begin
            radicand_reg      <= {2'b00, product[31:0]};
            root_exponent_reg <= $signed(var_trim_reg) - 5'sd12;
          end
        end
        ST_ROOT: begin
          count_reg    <= count_reg + 5'd1;
          radicand_reg <= {radicand_reg[31:0], 2'b00};
          if (root_remainder >= root_trial) begin
            remainder_reg <= root_difference[18:0];
            root_reg      <= {root_reg[15:0], 1'b1};
          end else begin
            remainder_reg <= root_remainder[18:0];
            root_reg      <= {root_reg[15:0], 1'b0};
          end
        end
        ST_ROOT_RECIP: begin
          recip_in_reg <= {7'd0, root_reg};
        end
        ST_UPPER: begin
          distance_shift_reg <= 8'sd3 + $signed(
              {3'b000, recip_shift}
          ) + ($signed(
              {{3{root_exponent_reg[4]}}, root_exponent_reg}
          ) >>> 1);
          mul_a_reg <= {11'd0, upper_distance_reg};
          mul_b_reg <= {2'b00, recip};
        end
        ST_LOWER: begin
          upper_reg <= distance_of({2'd0, product}, distance_shift_reg);
          mul_a_reg <= {11'd0, lower_distance_reg};
        end
        ST_LOWER_DONE: begin
          lower_reg <= distance_of({2'd0, product}, distance_shift_reg);
          count_reg <= 5'd0;
        end

        // Item n: multiply in count n, subtract in count n + 4, store in count n + 7
        ST_TABLE: begin
          count_reg <= count_reg + 5'd1;
          if (count_reg < 5'd6) begin
            table_value_reg[count_reg[2:0]] <= item_value;
            mul_a_reg <= item_step;
            mul_b_reg <= {10'd0, item_fraction};
          end
          if (count_reg >= 5'd4 && count_reg < 5'd10) begin
            add_a_reg        <= {16'd0, table_value_reg[count_reg[2:0]-3'd4]};
            add_b_reg        <= {20'd0, product[35:8]};
            add_subtract_reg <= 1'b1;
          end
          if (count_reg >= 5'd7) begin
            table_point_reg[count_reg[2:0]-3'd7] <= add_result_reg[31:0];
          end
        end

        // Subtract the tails from one
        ST_SUM_TAIL: begin
          add_a_reg        <= {16'd0, tail_upper};
          add_b_reg        <= {16'd0, tail_lower};
          add_subtract_reg <= 1'b0;
        end
        ST_ALPHA: begin
          tail_sum_reg <= (ACO_BUILD != 0) ? {1'b0, tail_upper[31:16]} : add_result_reg[32:16];
          add_a_reg <= ALPHA_FULL;
          add_b_reg <= (ACO_BUILD != 0) ? {16'd0, tail_upper} : {15'd0, add_result_reg[32:0]};
          add_subtract_reg <= 1'b1;
        end

        // Sum the moments and subtract the squares
        ST_MOMENT2: begin
          alpha_reg        <= add_result_reg[32:9];
          add_a_reg        <= {16'd0, moment2_upper};
          add_b_reg        <= {16'd0, moment2_lower};
          add_subtract_reg <= 1'b0;
        end
        ST_MOMENT1: begin
          moment2_sum_reg  <= add_result_reg[32:0];
          add_a_reg        <= {16'd0, moment1_upper};
          add_b_reg        <= {16'd0, moment1_lower};
          add_subtract_reg <= 1'b1;
        end
        ST_SQUARE_TAIL: begin
          if (ACO_BUILD != 0) alpha_reg <= add_result_reg[32:9];
          moment1_diff_reg <= add_result_reg[32:16];
          mul_a_reg <= {11'd0, tail_sum_reg};
          mul_b_reg <= {1'b0, tail_sum_reg};
        end
        ST_SQUARE_MEAN: begin
          square_tail_reg <= product[33:0];
          mul_a_reg       <= {11'd0, moment1_magnitude};
          mul_b_reg       <= {1'b0, moment1_magnitude};
        end
        ST_NOISE_TAIL: begin
          if (ACO_BUILD != 0) begin
            add_a_reg <= {17'd0, moment2_upper[31:1]};
            add_b_reg <= {14'd0, product[33:0]};
          end else begin
            add_a_reg <= {15'd0, moment2_sum_reg};
            add_b_reg <= {14'd0, square_tail_reg};
          end
          square_mean_reg  <= product[33:0];
          add_subtract_reg <= 1'b1;
        end
        ST_NOISE_MEAN: begin
          add_a_reg        <= add_result_reg;
          add_b_reg        <= {14'd0, square_mean_reg};
          add_subtract_reg <= 1'b1;
        end
        ST_NOISE_DONE: begin
          if (add_result_reg[47]) clip_var_reg <= 33'd0;
          else if (add_result_reg[47:32] != 16'd0) clip_var_reg <= 33'h0FFFFFFFF;
          else clip_var_reg <= {1'b0, add_result_reg[31:0]};
          recip_in_reg <= (alpha_reg == 24'd0) ? 24'd1 : alpha_reg;
        end

        // Scale both distances by about sqrt(r)
        ST_REFINE_SQUARE: begin
          mul_a_reg <= {11'd0, alpha_reg[23:7]};
          mul_b_reg <= {1'b0, alpha_reg[23:7]};
        end
        ST_REFINE_SUM: begin
          add_a_reg        <= {14'd0, product[33:0]};
          add_b_reg        <= {15'd0, clip_var_reg};
          add_subtract_reg <= 1'b0;
        end
        ST_REFINE_SCALE: begin
          refine_scale_reg <= refine_scale;
          mul_a_reg        <= {13'd0, upper_reg};
          mul_b_reg        <= {2'b00, refine_scale};
        end
        // Form the clipped variance of the ACO drive over sigma^2
        ST_ACO_TAIL: begin
          add_a_reg        <= {16'd0, clip_moment1(8'd0)};
          add_b_reg        <= {16'd0, moment1_upper};
          add_subtract_reg <= 1'b1;
        end
        ST_ACO_SQUARE: begin
          mul_a_reg <= {12'd0, add_result_reg[31:16]};
          mul_b_reg <= {2'b00, add_result_reg[31:16]};
        end
        ST_ACO_PRODUCT: begin
          aco_square_reg <= product[31:0];
          mul_a_reg      <= {13'd0, upper_reg};
          mul_b_reg      <= {2'b00, moment1_upper[31:16]};
        end
        ST_ACO_HALF: begin
          aco_drift_reg    <= {product[31:0], 5'd0};
          add_a_reg        <= ACO_HALF;
          add_b_reg        <= {16'd0, moment2_upper};
          add_subtract_reg <= 1'b1;
        end
        ST_ACO_DRIFT: begin
          add_a_reg        <= add_result_reg;
          add_b_reg        <= {11'd0, aco_drift_reg};
          add_subtract_reg <= 1'b1;
        end
        ST_ACO_MEAN: begin
          add_a_reg        <= add_result_reg;
          add_b_reg        <= {16'd0, aco_square_reg};
          add_subtract_reg <= 1'b1;
        end
        ST_ACO_RATIO: begin
          mul_a_reg <= add_result_reg[47] ? 28'd0 : (add_result_reg[47:32] != 16'd0) ? 28'hFFFFFFF :
              add_result_reg[31:4];
          mul_b_reg <= {8'd0, ACO_FACTOR};
        end

        ST_REFINE_UPPER: begin
          upper_reg <= product[30:16];
          mul_a_reg <= {13'd0, lower_reg};
          mul_b_reg <= {2'b00, refine_scale_reg};
        end
        ST_REFINE_LOWER: begin
          lower_reg   <= product[30:16];
          refined_reg <= 1'b1;
          count_reg   <= 5'd0;
        end

        // Keep the training reciprocal, or form the ratio and clip term
        ST_ATTENUATION: begin
          if (job_train_reg) begin
            train_recip_reg <= recip;
            train_shift_reg <= recip_shift;
            train_zero_reg  <= alpha_reg == 24'd0;
          end
          data_recip_reg <= recip;
          data_shift_reg <= recip_shift;
          mul_a_reg      <= {11'd0, alpha_reg[23:7]};
          mul_b_reg      <= {2'b00, train_recip_reg};
        end
        ST_RATIO: begin
          ratio_reg <= usat16_round({2'b00, product}, $signed({3'b000, train_shift_reg}) - 8'sd6);
          mul_a_reg <= {12'd0, data_recip_reg};
          mul_b_reg <= {2'b00, data_recip_reg};
        end
        ST_INVERSE: begin
          kc_trim_reg <= clip_trim;
          mul_a_reg   <= {12'd0, clip_short[15:0]};
          mul_b_reg   <= {2'b00, recip_square[15:0]};
        end
        ST_CLIP_TERM: begin
          if (clip_shift <= 0) begin
            add_a_reg <= {2'b00, product} << (-clip_shift);
            add_b_reg <= 48'd0;
          end else begin
            add_a_reg <= {2'b00, product} >> (clip_shift - 1);
            add_b_reg <= 48'd1;
          end
          add_subtract_reg <= 1'b0;
          clip_left_reg    <= clip_shift <= 0;
        end
        ST_CLIP_DONE: begin
          if (!job_mmse_reg || !frame_valid_reg || train_zero_reg) begin
            ratio_reg <= RATIO_ONE;
            kq_reg    <= {KQ_W{1'b0}};
          end else if (alpha_reg == 24'd0) begin
            kq_reg <= KQ_MAX;
          end else if (clip_left_reg) begin
            kq_reg <= (add_result_reg[47:KQ_W] != 12'd0) ? KQ_MAX : add_result_reg[KQ_W-1:0];
          end else begin
            kq_reg <= (add_result_reg[47:KQ_W+1] != 11'd0) ? KQ_MAX : add_result_reg[KQ_W:1];
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule
