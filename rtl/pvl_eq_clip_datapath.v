// Equalizer clip datapath
`include "pvl_defs.vh"

module pvl_eq_clip_datapath #(
    parameter ACO_BUILD = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [            5:0] state,
    input  wire [            3:0] wait_count,
    input  wire                   start_data,
    input  wire [           40:0] power_sum,
    input  wire [           34:0] band_sum,
    // The noise is rounded from bit 3 or 4 up.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [           24:0] noise_sum,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [           31:0] train_var,
    input  wire [           16:0] header_upper,
    input  wire [           16:0] header_lower,
    input  wire [           31:0] data_var,
    input  wire [`PVL_STAG_W-1:0] data_tag,
    input  wire                   data_mmse,
    input  wire [           16:0] data_upper,
    input  wire [           16:0] data_lower,
    input  wire [           45:0] product,
    input  wire [           47:0] add_result,
    input  wire [           15:0] recip,
    input  wire [            4:0] recip_shift,
    output wire [           27:0] mul_a,
    output wire [           17:0] mul_b,
    output wire [           47:0] add_a,
    output wire [           47:0] add_b,
    output wire                   add_subtract,
    output wire [           23:0] recip_in,
    output wire [            4:0] count,
    output wire                   job_train,
    output wire                   rooted,
    output wire                   refined,
    output wire [           15:0] ratio,
    output wire [           35:0] kq,
    output wire [`PVL_STAG_W-1:0] job_tag
);

  `include "pvl_eq_clip_table.vh"

  localparam [15:0] RATIO_ONE = 16'd16384;
  localparam KQ_W = 36;
  localparam [KQ_W-1:0] KQ_MAX = {KQ_W{1'b1}};
  localparam [9:0] GAIN_FACTOR = (ACO_BUILD != 0) ? 10'd751 : 10'd511;
  localparam [47:0] ALPHA_FULL = (ACO_BUILD != 0) ? 48'h0000_8000_0100 : 48'h0001_0000_0100;
  localparam [14:0] DISTANCE_MAX = 15'd32767;
  localparam SHIFT_CODE_W = 9;

  // Engine states, not every one with a datapath step
  // verilator lint_off UNUSEDPARAM
  `include "pvl_eq_clip_states.vh"
  // verilator lint_on UNUSEDPARAM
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

  // Code a signed right shift as a direction and a count
  // A shift s > 0 is coded as a right shift by s - 1 that leaves the rounding
  // bit, and s <= 0 as a left shift by -s. The codes are registered where the
  // shift is formed, to keep the sign test and the subtraction off the paths
  // through the shifters.
  function [SHIFT_CODE_W-1:0] shift_code;
    input signed [7:0] shift;
    begin
      if (shift <= 0) shift_code = {1'b1, -shift};
      else shift_code = {1'b0, shift - 8'sd1};
    end
  endfunction

  // Round by a coded shift and saturate to 16 bits unsigned
  // The range tests here and in distance_of look at the bits above the result
  // instead of comparing, so no 48-bit carry chain is built.
  function [15:0] usat16_round;
    input [47:0] value;
    input [SHIFT_CODE_W-1:0] code;
    reg [47:0] high;
    reg [15:0] rounded;
    begin
      if (code[SHIFT_CODE_W-1]) begin
        high = value << code[7:0];
        usat16_round = (high[47:16] != 32'd0) ? 16'hFFFF : high[15:0];
      end else begin
        high = value >> code[7:0];
        rounded = high[16:1] + {15'd0, high[0]};
        usat16_round = (high[47:17] != 31'd0 || &high[16:0]) ? 16'hFFFF : rounded;
      end
    end
  endfunction

  // Operands of the shared arithmetic
  reg        [            27:0] mul_a_reg;
  reg        [            17:0] mul_b_reg;
  reg        [            47:0] add_a_reg;
  reg        [            47:0] add_b_reg;
  reg                           add_subtract_reg;
  reg        [            23:0] recip_in_reg;

  // Job
  reg        [             4:0] count_reg;
  reg                           job_train_reg;
  reg                           job_mmse_reg;
  reg        [            31:0] job_var_reg;
  reg        [            16:0] upper_distance_reg;
  reg        [            16:0] lower_distance_reg;
  reg        [ `PVL_STAG_W-1:0] job_tag_reg;

  // Frame values
  reg        [             4:0] power_trim_reg;
  reg        [             4:0] band_trim_reg;
  reg        [            15:0] band_short_reg;
  reg        [             4:0] power_shift_reg;
  reg        [SHIFT_CODE_W-1:0] gain_code_reg;
  reg        [            20:0] noise_var_reg;
  reg        [            15:0] gain_reg;
  reg                           frame_valid_reg;
  reg        [            15:0] train_recip_reg;
  reg        [SHIFT_CODE_W-1:0] train_code_reg;
  reg                           train_zero_reg;

  // Symbol values
  reg        [             4:0] var_trim_reg;
  reg                           rooted_reg;
  reg                           refined_reg;
  reg        [            15:0] refine_scale_reg;
  reg        [            31:0] aco_square_reg;
  reg        [            36:0] aco_drift_reg;
  reg signed [             4:0] root_exponent_reg;
  reg        [            33:0] radicand_reg;
  reg        [            18:0] remainder_reg;
  reg        [            16:0] root_reg;
  reg        [SHIFT_CODE_W-1:0] distance_code_reg;
  reg        [            14:0] upper_reg;
  reg        [            14:0] lower_reg;
  reg        [            31:0] table_value_reg                                       [0:7];
  reg        [            31:0] table_point_reg                                       [0:7];
  reg        [            16:0] tail_sum_reg;
  reg        [            23:0] alpha_reg;
  reg        [            32:0] moment2_sum_reg;
  reg        [            16:0] moment1_diff_reg;
  reg        [            33:0] square_tail_reg;
  reg        [            33:0] square_mean_reg;
  reg        [            15:0] data_recip_reg;
  reg                           clip_left_reg;
  reg        [            32:0] clip_var_reg;
  reg        [            15:0] ratio_reg;
  reg        [             4:0] data_shift_reg;
  reg        [             4:0] kc_trim_reg;
  reg        [        KQ_W-1:0] kq_reg;

  // Select the table items by rail and function
  wire       [             2:0] item = count_reg[2:0];
  wire       [            14:0] item_distance = (item < 3'd3) ? upper_reg : lower_reg;
  wire       [             6:0] item_index = item_distance[14:8];
  wire       [             7:0] item_fraction = item_distance[7:0];
  reg        [            31:0] item_value;
  reg        [            27:0] item_step;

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
    input [SHIFT_CODE_W-1:0] code;
    reg [47:0] rounded;
    begin
      if (code[SHIFT_CODE_W-1]) begin
        rounded = value << code[7:0];
      end else begin
        rounded = value >> code[7:0];
        if (rounded[47:16] == 32'd0) rounded = {32'd0, rounded[16:1] + {15'd0, rounded[0]}};
      end
      distance_of = (rounded[47:15] != 33'd0) ? DISTANCE_MAX : rounded[14:0];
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

  // Trim and round the operands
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
  wire signed [7:0] distance_shift = 8'sd3 + $signed(
      {3'b000, recip_shift}
  ) + ($signed(
      {{3{root_exponent_reg[4]}}, root_exponent_reg}
  ) >>> 1);
  wire [15:0] gain = usat16_round({10'd0, product[37:0]}, gain_code_reg);
  wire [31:0] signal_var = add_result[47] ? 32'd0 : add_result[31:0];
  wire [4:0] signal_trim = trim_of({16'd0, signal_var}, 6'd16);
  wire [31:0] signal_short = signal_var >> signal_trim;
  wire [20:0] root_remainder = {remainder_reg, radicand_reg[33:32]};
  wire [20:0] root_trial = {2'b00, root_reg, 2'b01};
  // The remainder stays below twice the root.
  wire [20:0] root_difference = root_remainder - root_trial;
  wire [4:0] clip_trim = trim_of({15'd0, clip_var_reg}, 6'd16);
  wire [32:0] clip_short = clip_var_reg >> clip_trim;
  wire [17:0] recip_square = {1'b0, product[31:15]} + {17'd0, product[14]};
  wire [47:0] refine_ratio = (ACO_BUILD != 0) ? {6'd0, product[45:4]} : add_result;
  wire [15:0] refine_scale = (refine_ratio[47:32] != 16'd0) ? 16'hFFFF : {1'b1, refine_ratio[31:17]};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (start_data) begin
      job_train_reg      <= 1'b0;
      job_var_reg        <= data_var;
      job_tag_reg        <= data_tag;
      job_mmse_reg       <= data_mmse;
      upper_distance_reg <= data_upper;
      lower_distance_reg <= data_lower;
    end

    if (wait_count == 4'd0) begin
      case (state)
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
          gain_code_reg <= shift_code(gain_shift);
          mul_a_reg <= product[31:4];
          mul_b_reg <= {8'd0, GAIN_FACTOR};
        end
        ST_FRAME_GAIN: begin
          gain_reg           <= gain;
          frame_valid_reg    <= power_sum != 41'd0 && band_sum != 35'd0;
          job_train_reg      <= 1'b1;
          job_var_reg        <= train_var;
          job_mmse_reg       <= 1'b1;
          upper_distance_reg <= header_upper;
          lower_distance_reg <= header_lower;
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
          distance_code_reg <= shift_code(distance_shift);
          mul_a_reg <= {11'd0, upper_distance_reg};
          mul_b_reg <= {2'b00, recip};
        end
        ST_LOWER: begin
          upper_reg <= distance_of({2'd0, product}, distance_code_reg);
          mul_a_reg <= {11'd0, lower_distance_reg};
        end
        ST_LOWER_DONE: begin
          lower_reg <= distance_of({2'd0, product}, distance_code_reg);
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
            table_point_reg[count_reg[2:0]-3'd7] <= add_result[31:0];
          end
        end

        // Subtract the tails from one
        ST_SUM_TAIL: begin
          add_a_reg        <= {16'd0, tail_upper};
          add_b_reg        <= {16'd0, tail_lower};
          add_subtract_reg <= 1'b0;
        end
        ST_ALPHA: begin
          tail_sum_reg <= (ACO_BUILD != 0) ? {1'b0, tail_upper[31:16]} : add_result[32:16];
          add_a_reg <= ALPHA_FULL;
          add_b_reg <= (ACO_BUILD != 0) ? {16'd0, tail_upper} : {15'd0, add_result[32:0]};
          add_subtract_reg <= 1'b1;
        end

        // Sum the moments and subtract the squares
        ST_MOMENT2: begin
          alpha_reg        <= add_result[32:9];
          add_a_reg        <= {16'd0, moment2_upper};
          add_b_reg        <= {16'd0, moment2_lower};
          add_subtract_reg <= 1'b0;
        end
        ST_MOMENT1: begin
          moment2_sum_reg  <= add_result[32:0];
          add_a_reg        <= {16'd0, moment1_upper};
          add_b_reg        <= {16'd0, moment1_lower};
          add_subtract_reg <= 1'b1;
        end
        ST_SQUARE_TAIL: begin
          if (ACO_BUILD != 0) alpha_reg <= add_result[32:9];
          moment1_diff_reg <= add_result[32:16];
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
          add_a_reg        <= add_result;
          add_b_reg        <= {14'd0, square_mean_reg};
          add_subtract_reg <= 1'b1;
        end
        ST_NOISE_DONE: begin
          if (add_result[47]) clip_var_reg <= 33'd0;
          else if (add_result[47:32] != 16'd0) clip_var_reg <= 33'h0FFFFFFFF;
          else clip_var_reg <= {1'b0, add_result[31:0]};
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
          mul_a_reg <= {12'd0, add_result[31:16]};
          mul_b_reg <= {2'b00, add_result[31:16]};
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
          add_a_reg        <= add_result;
          add_b_reg        <= {11'd0, aco_drift_reg};
          add_subtract_reg <= 1'b1;
        end
        ST_ACO_MEAN: begin
          add_a_reg        <= add_result;
          add_b_reg        <= {16'd0, aco_square_reg};
          add_subtract_reg <= 1'b1;
        end
        ST_ACO_RATIO: begin
          mul_a_reg <= add_result[47] ? 28'd0 : (add_result[47:32] != 16'd0) ? 28'hFFFFFFF :
              add_result[31:4];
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
            train_code_reg  <= shift_code($signed({3'b000, recip_shift}) - 8'sd6);
            train_zero_reg  <= alpha_reg == 24'd0;
          end
          data_recip_reg <= recip;
          data_shift_reg <= recip_shift;
          mul_a_reg      <= {11'd0, alpha_reg[23:7]};
          mul_b_reg      <= {2'b00, train_recip_reg};
        end
        ST_RATIO: begin
          ratio_reg <= usat16_round({2'b00, product}, train_code_reg);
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
            kq_reg <= (add_result[47:KQ_W] != 12'd0) ? KQ_MAX : add_result[KQ_W-1:0];
          end else begin
            kq_reg <= (add_result[47:KQ_W+1] != 11'd0) ? KQ_MAX : add_result[KQ_W:1];
          end
        end
        default: begin
        end
      endcase
    end

    // Clear the frame flag and step count
    // The reset is placed last to override the steps above.
    if (!rst_n) begin
      frame_valid_reg <= 1'b0;
      count_reg       <= 5'd0;
      job_train_reg   <= 1'b0;
      job_mmse_reg    <= 1'b0;
      job_var_reg     <= 32'd0;
      job_tag_reg     <= {`PVL_STAG_W{1'b0}};
      train_recip_reg <= 16'd0;
      train_code_reg  <= {SHIFT_CODE_W{1'b0}};
      train_zero_reg  <= 1'b0;
    end
  end

  assign mul_a        = mul_a_reg;
  assign mul_b        = mul_b_reg;
  assign add_a        = add_a_reg;
  assign add_b        = add_b_reg;
  assign add_subtract = add_subtract_reg;
  assign recip_in     = recip_in_reg;
  assign count        = count_reg;
  assign job_train    = job_train_reg;
  assign rooted       = rooted_reg;
  assign refined      = refined_reg;
  assign ratio        = ratio_reg;
  assign kq           = kq_reg;
  assign job_tag      = job_tag_reg;

endmodule
