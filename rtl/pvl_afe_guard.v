// AFE guard background and fine gain
`include "pvl_defs.vh"

module pvl_afe_guard #(
    parameter ACO_BUILD = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    // Only FINE_REF and LUT_BIAS are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `PVL_CFG_W-1:0] frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     s_valid,
    input  wire [`PVL_SAMPLE_W-1:0] s_sample,
    // Only the block position and history address are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `PVL_INDEX_W-1:0] s_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     s_epoch,
    input  wire                     s_mask,
    input  wire                     start,
    // Block numbers are kept modulo 2^16
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `PVL_INDEX_W-1:0] start_boundary,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                      done,
    output reg  [`PVL_SAMPLE_W-1:0] guard_background,
    output reg  [`PVL_SAMPLE_W-1:0] fine_gain,
    output reg  [             15:0] ambient
);

  localparam SAMPLE_W = `PVL_SAMPLE_W;
  localparam BLOCK_SHIFT = 6;
  localparam HISTORY_DEPTH = 64;
  localparam HISTORY_ADDR_W = 6;
  localparam BLOCK_NUMBER_W = 16;
  localparam LOW_INDEX_W = BLOCK_NUMBER_W + BLOCK_SHIFT;
  localparam GEN_W = 2;
  localparam SUM_X_W = 22;
  localparam SQUARE_W = 2 * SAMPLE_W;
  localparam SQUARE_SHIFT = 13;
  localparam SQUARE_TERM_W = SQUARE_W - SQUARE_SHIFT - 1;
  localparam SUM_Q_W = 24;
  localparam STORE_SHIFT = 4;
  localparam BLOCK_X_W = SUM_X_W - STORE_SHIFT;
  localparam BLOCK_Q_W = SUM_Q_W - STORE_SHIFT;
  localparam WORD_W = 1 + GEN_W + BLOCK_X_W + BLOCK_Q_W;
  localparam GUARD_BLOCKS = 8;
  localparam FINE_BLOCKS = 16;
  localparam READS = GUARD_BLOCKS + FINE_BLOCKS;
  localparam READ_COUNT_W = 5;
  localparam GUARD_SUM_W = BLOCK_X_W + 3;
  localparam FINE_SUM_W = BLOCK_Q_W + 4;
  localparam NORM_W = 26;
  localparam SHIFT_W = 5;
  localparam OPERAND_W = 17;
  localparam PRODUCT_W = 2 * OPERAND_W;
  localparam LOW_SPLIT = 10;
  localparam HIGH_SPLIT_W = SAMPLE_W - LOW_SPLIT;
  localparam LOW_PRODUCT_W = OPERAND_W + LOW_SPLIT + 1;
  localparam HIGH_PRODUCT_W = OPERAND_W + HIGH_SPLIT_W + 1;
  localparam UPPER_W = PRODUCT_W - LOW_SPLIT;
  localparam QUOTIENT_W = 18;
  localparam AMBIENT_SUM_W = 21;
  localparam GAIN_SHIFT = 14;
  localparam Y_SHIFT = 15;
  localparam GAIN_TOP = 17;
  localparam [1:0] WAIT_ISSUE = 2'd0;
  localparam [1:0] WAIT_RESULT = 2'd3;
  localparam [SHIFT_W-1:0] SHIFT_STEP = 5'd2;
  localparam [SHIFT_W-1:0] REFERENCE_SHIFT = 5'd15;
  localparam [LOW_INDEX_W-1:0] GUARD_END_OFFSET = 22'd1216;
  localparam [LOW_INDEX_W-1:0] FINE_START_OFFSET = 22'd1088;
  localparam [BLOCK_NUMBER_W-1:0] GUARD_AGE_MIN = 16'd8;
  localparam [BLOCK_NUMBER_W-1:0] FINE_AGE_MIN = 16'd16;
  localparam [BLOCK_NUMBER_W-1:0] AGE_MAX = 16'd62;
  localparam [GUARD_SUM_W-1:0] GUARD_ROUND = 16;
  localparam [QUOTIENT_W-1:0] NEWTON_THREE = 18'd49152;
  localparam [SAMPLE_W-1:0] GAIN_MAX = 16'hFFFF;
  localparam [SAMPLE_W-1:0] UNITY_GAIN = 16'h4000;

  // Engine states
  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_SETUP = 4'd1;
  localparam [3:0] STATE_AGE = 4'd2;
  localparam [3:0] STATE_READ = 4'd3;
  localparam [3:0] STATE_BACKGROUND = 4'd4;
  localparam [3:0] STATE_NORMALIZE = 4'd5;
  localparam [3:0] STATE_SEED = 4'd6;
  localparam [3:0] STATE_MULTIPLY = 4'd7;
  localparam [3:0] STATE_GAIN = 4'd8;
  localparam [3:0] STATE_DONE = 4'd9;

  // Multiply steps
  localparam [2:0] STEP_VY = 3'd0;
  localparam [2:0] STEP_PY = 3'd1;
  localparam [2:0] STEP_YW = 3'd2;
  localparam [2:0] STEP_REFERENCE = 3'd3;
  localparam [2:0] STEP_AMBIENT = 3'd4;

  // Block accumulation
  reg                                   square_valid_reg;
  reg                                   accumulate_valid_reg;
  reg  [                  SAMPLE_W-1:0] square_sample_reg;
  reg  [                  SAMPLE_W-1:0] accumulate_sample_reg;
  reg  [BLOCK_SHIFT+HISTORY_ADDR_W-1:0] square_index_reg;
  reg  [BLOCK_SHIFT+HISTORY_ADDR_W-1:0] accumulate_index_reg;
  reg                                   square_mask_reg;
  reg                                   accumulate_mask_reg;
  reg  [                     GEN_W-1:0] square_gen_reg;
  reg  [                     GEN_W-1:0] accumulate_gen_reg;
  // The square keeps only the bits above the block-sum shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  SQUARE_W-1:0] square;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             SQUARE_TERM_W-1:0] square_term_product;
  reg  [                     GEN_W-1:0] gen_reg;
  reg                                   last_epoch_reg;
  reg  [                   SUM_X_W-1:0] block_x_reg;
  reg  [                   SUM_Q_W-1:0] block_q_reg;
  reg                                   block_good_reg;
  reg  [                     GEN_W-1:0] block_gen_reg;
  reg                                   write_reg;
  reg  [            HISTORY_ADDR_W-1:0] write_addr_reg;
  reg  [                    WORD_W-1:0] write_word_reg;
  reg  [            BLOCK_NUMBER_W-1:0] next_block_reg;
  wire [                     GEN_W-1:0] sample_gen;
  wire                                  block_first;
  wire [                   SUM_X_W-1:0] block_x_next;
  wire [                   SUM_Q_W-1:0] block_q_next;
  wire                                  block_good_next;
  wire [                     GEN_W-1:0] block_gen_next;
  wire [             SQUARE_TERM_W-1:0] square_term;

  // Engine
  reg  [                           3:0] state_reg;
  reg  [                           2:0] step_reg;
  reg  [                           1:0] wait_reg;
  reg                                   second_pass_reg;
  reg  [               LOW_INDEX_W-1:0] boundary_reg;
  reg  [                     GEN_W-1:0] start_gen_reg;
  reg  [            BLOCK_NUMBER_W-1:0] start_block_reg;
  reg  [            BLOCK_NUMBER_W-1:0] guard_first_reg;
  reg  [            BLOCK_NUMBER_W-1:0] fine_first_reg;
  reg                                   guard_ok_reg;
  reg                                   fine_ok_reg;
  reg  [              READ_COUNT_W-1:0] read_count_reg;
  reg                                   read_valid_reg;
  reg                                   read_fine_reg;
  reg                                   data_valid_reg;
  reg                                   data_fine_reg;
  reg  [                    WORD_W-1:0] data_word_reg;
  reg  [               GUARD_SUM_W-1:0] guard_sum_reg;
  reg  [                FINE_SUM_W-1:0] fine_sum_reg;
  reg  [                    NORM_W-1:0] norm_reg;
  reg  [                   SHIFT_W-1:0] shift_reg;
  reg  [                  SAMPLE_W-1:0] v_reg;
  reg  [                  SAMPLE_W-1:0] y_reg;
  reg  [                 OPERAND_W-1:0] operand_a_reg;
  reg  [                  SAMPLE_W-1:0] operand_b_reg;
  wire                                  use_reference;
  wire [                 OPERAND_W-1:0] operand_a;
  wire [             LOW_PRODUCT_W-1:0] low_product;
  wire [            HIGH_PRODUCT_W-1:0] high_product;
  wire [                   UPPER_W-1:0] low_upper;
  reg  [                 PRODUCT_W-1:0] product_reg;
  wire [                 PRODUCT_W-1:0] product;
  wire [                    WORD_W-1:0] read_word;
  wire                                  read_enable;
  wire [            HISTORY_ADDR_W-1:0] read_addr;
  // Only the block numbers of the group limits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               LOW_INDEX_W-1:0] guard_end;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the block numbers of the group limits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               LOW_INDEX_W-1:0] fine_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            BLOCK_NUMBER_W-1:0] guard_age;
  wire [            BLOCK_NUMBER_W-1:0] fine_age;
  wire                                  data_good;
  wire [                     GEN_W-1:0] data_gen;
  wire [                 BLOCK_X_W-1:0] data_x;
  wire [                 BLOCK_Q_W-1:0] data_q;
  wire [                  SAMPLE_W-1:0] seed;
  wire [                QUOTIENT_W-1:0] q_value;
  wire [                  SAMPLE_W+1:0] y_next;
  wire [                  SAMPLE_W-1:0] y_limited;
  wire [                  SAMPLE_W-1:0] newton_w;
  wire [                  SAMPLE_W-1:0] reference_gain;
  wire [                  SAMPLE_W-1:0] background_next;
  wire [                 PRODUCT_W-1:0] reference_shifted;
  wire [                          16:0] gain_rounded;
  wire [             AMBIENT_SUM_W-1:0] ambient_sum;
  wire [                  SAMPLE_W-1:0] ambient_saturated;

  // Commit count of each sample
  assign sample_gen = (s_valid && (s_epoch != last_epoch_reg)) ? gen_reg + 1'b1 : gen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_reg        <= {GEN_W{1'b0}};
      last_epoch_reg <= 1'b0;
    end else if (s_valid) begin
      gen_reg        <= sample_gen;
      last_epoch_reg <= s_epoch;
    end
  end

  // Square each sample
  always @(posedge clk) begin
    if (!rst_n) begin
      square_valid_reg     <= 1'b0;
      accumulate_valid_reg <= 1'b0;
    end else begin
      square_valid_reg     <= s_valid;
      accumulate_valid_reg <= square_valid_reg;
    end
  end

  pvl_mult #(
      .A_W   (SAMPLE_W),
      .B_W   (SAMPLE_W),
      .STAGES(2)
  ) u_square (
      .clk    (clk),
      .a      (s_sample),
      .b      (s_sample),
      .product(square)
  );

  assign square_term_product = square[SQUARE_W-2:SQUARE_SHIFT];

  always @(posedge clk) begin
    square_sample_reg     <= s_sample;
    square_index_reg      <= s_index[BLOCK_SHIFT+HISTORY_ADDR_W-1:0];
    square_mask_reg       <= s_mask;
    square_gen_reg        <= sample_gen;
    accumulate_sample_reg <= square_sample_reg;
    accumulate_index_reg  <= square_index_reg;
    accumulate_mask_reg   <= square_mask_reg;
    accumulate_gen_reg    <= square_gen_reg;
  end

  // Sum aligned blocks of 64
  assign square_term = square_term_product;
  assign block_first = (accumulate_index_reg[BLOCK_SHIFT-1:0] == {BLOCK_SHIFT{1'b0}});
  assign block_x_next = (block_first ? {SUM_X_W{1'b0}} : block_x_reg) +
      {{(SUM_X_W - SAMPLE_W) {accumulate_sample_reg[SAMPLE_W-1]}}, accumulate_sample_reg};
  assign block_q_next = (block_first ? {SUM_Q_W{1'b0}} : block_q_reg) +
      {{(SUM_Q_W - SQUARE_TERM_W) {1'b0}}, square_term};
  assign block_gen_next = block_first ? accumulate_gen_reg : block_gen_reg;
  assign block_good_next = (block_first || block_good_reg) && !accumulate_mask_reg &&
      (accumulate_gen_reg == block_gen_next);

  always @(posedge clk) begin
    if (accumulate_valid_reg) begin
      block_x_reg    <= block_x_next;
      block_q_reg    <= block_q_next;
      block_gen_reg  <= block_gen_next;
      block_good_reg <= block_good_next;
    end
  end

  // Write each finished block
  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg      <= 1'b0;
      next_block_reg <= {BLOCK_NUMBER_W{1'b0}};
    end else begin
      write_reg <= accumulate_valid_reg && (&accumulate_index_reg[BLOCK_SHIFT-1:0]);
      if (write_reg) begin
        next_block_reg <= next_block_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    write_addr_reg <= accumulate_index_reg[BLOCK_SHIFT+HISTORY_ADDR_W-1:BLOCK_SHIFT];
    write_word_reg <= {
      block_good_next,
      block_gen_next,
      block_x_next[SUM_X_W-1:STORE_SHIFT],
      block_q_next[SUM_Q_W-1:STORE_SHIFT]
    };
  end

  pvl_ram_1r1w #(
      .DEPTH(HISTORY_DEPTH),
      .WIDTH(WORD_W)
  ) u_history (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write_reg),
      .wr_addr(write_addr_reg),
      .wr_data(write_word_reg),
      .rd_en  (read_enable),
      .rd_addr(read_addr),
      .rd_data(read_word)
  );

  // Block numbers of both groups
  assign guard_end = boundary_reg - GUARD_END_OFFSET;
  assign fine_start = boundary_reg - FINE_START_OFFSET;
  assign guard_age = start_block_reg - guard_first_reg;
  assign fine_age = start_block_reg - fine_first_reg;

  // Read addresses
  assign read_enable = (state_reg == STATE_READ) && (read_count_reg < READS);
  assign read_addr = (read_count_reg < GUARD_BLOCKS) ?
      guard_first_reg[HISTORY_ADDR_W-1:0] + {1'b0, read_count_reg} :
      fine_first_reg[HISTORY_ADDR_W-1:0] + {1'b0, read_count_reg} - GUARD_BLOCKS[HISTORY_ADDR_W-1:0];

  // Register the history words
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      data_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= read_enable;
      data_valid_reg <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_fine_reg <= (read_count_reg >= GUARD_BLOCKS);
    data_fine_reg <= read_fine_reg;
    data_word_reg <= read_word;
  end

  assign data_good = data_word_reg[WORD_W-1];
  assign data_gen = data_word_reg[WORD_W-2-:GEN_W];
  assign data_x = data_word_reg[BLOCK_X_W+BLOCK_Q_W-1:BLOCK_Q_W];
  assign data_q = data_word_reg[BLOCK_Q_W-1:0];

  // Seed of the inverse square root
  function automatic [SAMPLE_W-1:0] seed_lookup(input [5:0] top);
    case (top)
      6'd16:   seed_lookup = 16'd32268;
      6'd17:   seed_lookup = 16'd31332;
      6'd18:   seed_lookup = 16'd30474;
      6'd19:   seed_lookup = 16'd29682;
      6'd20:   seed_lookup = 16'd28949;
      6'd21:   seed_lookup = 16'd28268;
      6'd22:   seed_lookup = 16'd27632;
      6'd23:   seed_lookup = 16'd27038;
      6'd24:   seed_lookup = 16'd26481;
      6'd25:   seed_lookup = 16'd25956;
      6'd26:   seed_lookup = 16'd25462;
      6'd27:   seed_lookup = 16'd24994;
      6'd28:   seed_lookup = 16'd24552;
      6'd29:   seed_lookup = 16'd24132;
      6'd30:   seed_lookup = 16'd23733;
      6'd31:   seed_lookup = 16'd23354;
      6'd32:   seed_lookup = 16'd22992;
      6'd33:   seed_lookup = 16'd22646;
      6'd34:   seed_lookup = 16'd22315;
      6'd35:   seed_lookup = 16'd21999;
      6'd36:   seed_lookup = 16'd21695;
      6'd37:   seed_lookup = 16'd21404;
      6'd38:   seed_lookup = 16'd21124;
      6'd39:   seed_lookup = 16'd20855;
      6'd40:   seed_lookup = 16'd20596;
      6'd41:   seed_lookup = 16'd20346;
      6'd42:   seed_lookup = 16'd20106;
      6'd43:   seed_lookup = 16'd19873;
      6'd44:   seed_lookup = 16'd19649;
      6'd45:   seed_lookup = 16'd19431;
      6'd46:   seed_lookup = 16'd19221;
      6'd47:   seed_lookup = 16'd19018;
      6'd48:   seed_lookup = 16'd18821;
      6'd49:   seed_lookup = 16'd18630;
      6'd50:   seed_lookup = 16'd18444;
      6'd51:   seed_lookup = 16'd18264;
      6'd52:   seed_lookup = 16'd18090;
      6'd53:   seed_lookup = 16'd17920;
      6'd54:   seed_lookup = 16'd17755;
      6'd55:   seed_lookup = 16'd17594;
      6'd56:   seed_lookup = 16'd17438;
      6'd57:   seed_lookup = 16'd17285;
      6'd58:   seed_lookup = 16'd17137;
      6'd59:   seed_lookup = 16'd16992;
      6'd60:   seed_lookup = 16'd16851;
      6'd61:   seed_lookup = 16'd16714;
      6'd62:   seed_lookup = 16'd16579;
      6'd63:   seed_lookup = 16'd16448;
      default: seed_lookup = 16'd32768;
    endcase
  endfunction

  assign seed = seed_lookup(norm_reg[NORM_W-1-:6]);

  // Take the reference straight from the configuration in the issue clock
  assign use_reference = (step_reg == STEP_REFERENCE);
  assign operand_a = use_reference ? {1'b0, frame_cfg[`PVL_CFG_FINE_REF]} : operand_a_reg;

  // Shared multiplier
  // The unsigned operand is split at bit 10 into two narrow products, and a
  // third stage adds them. The operands are loaded one clock ahead, so that
  // the product is still ready in the result clock.
  pvl_mult #(
      .A_W   (OPERAND_W),
      .B_W   (LOW_SPLIT + 1),
      .STAGES(2)
  ) u_product_low (
      .clk    (clk),
      .a      (operand_a),
      .b      ({1'b0, operand_b_reg[LOW_SPLIT-1:0]}),
      .product(low_product)
  );

  pvl_mult #(
      .A_W   (OPERAND_W),
      .B_W   (HIGH_SPLIT_W + 1),
      .STAGES(2)
  ) u_product_high (
      .clk    (clk),
      .a      (operand_a),
      .b      ({1'b0, operand_b_reg[SAMPLE_W-1:LOW_SPLIT]}),
      .product(high_product)
  );

  // Add the aligned parts
  assign low_upper = {
    {(UPPER_W - LOW_PRODUCT_W + LOW_SPLIT) {low_product[LOW_PRODUCT_W-1]}},
    low_product[LOW_PRODUCT_W-1:LOW_SPLIT]
  };

  always @(posedge clk) begin
    product_reg <= {high_product + low_upper, low_product[LOW_SPLIT-1:0]};
  end

  assign product = product_reg;

  // Newton terms
  assign q_value = product[QUOTIENT_W+GAIN_SHIFT-1:GAIN_SHIFT];
  assign y_next = {1'b0, product[SAMPLE_W+Y_SHIFT:Y_SHIFT]};
  assign reference_shifted = product >> (REFERENCE_SHIFT - {1'b0, shift_reg[SHIFT_W-1:1]});
  assign gain_rounded = reference_shifted[GAIN_TOP:1] + {{(GAIN_TOP - 1) {1'b0}}, reference_shifted[0]};
  assign y_limited = y_next[SAMPLE_W] ? GAIN_MAX : y_next[SAMPLE_W-1:0];
  assign newton_w = (q_value >= NEWTON_THREE) ? {SAMPLE_W{1'b0}} :
      NEWTON_THREE[SAMPLE_W-1:0] - q_value[SAMPLE_W-1:0];
  assign reference_gain = (|reference_shifted[PRODUCT_W-1:GAIN_TOP]) ? GAIN_MAX :
      gain_rounded[SAMPLE_W] ? GAIN_MAX : gain_rounded[SAMPLE_W-1:0];
  assign background_next = guard_ok_reg ? guard_sum_reg[GUARD_SUM_W-1:5] : guard_background;

  // Ambient from the background in LUT index units
  assign ambient_sum = {{(AMBIENT_SUM_W - PRODUCT_W + GAIN_SHIFT) {product[PRODUCT_W-1]}}, product[PRODUCT_W-1:GAIN_SHIFT]} +
      {{(AMBIENT_SUM_W - 1) {1'b0}}, product[GAIN_SHIFT-1]} -
      {{(AMBIENT_SUM_W - SAMPLE_W) {1'b0}}, frame_cfg[`PVL_CFG_LUT_BIAS]};
  assign ambient_saturated = (ambient_sum[AMBIENT_SUM_W-1] &&
      !(&ambient_sum[AMBIENT_SUM_W-2:SAMPLE_W-1])) ? 16'h8000 :
      (!ambient_sum[AMBIENT_SUM_W-1] && (|ambient_sum[AMBIENT_SUM_W-2:SAMPLE_W-1])) ? 16'h7FFF :
      ambient_sum[SAMPLE_W-1:0];

  // Engine sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= STATE_IDLE;
      done             <= 1'b0;
      guard_background <= {SAMPLE_W{1'b0}};
      fine_gain        <= UNITY_GAIN;
      ambient          <= {SAMPLE_W{1'b0}};
    end else begin
      done <= 1'b0;
      if (flush) begin
        state_reg <= STATE_IDLE;
      end else if (start) begin
        state_reg <= STATE_SETUP;
      end else begin
        case (state_reg)
          STATE_SETUP: begin
            state_reg <= STATE_AGE;
          end
          STATE_AGE: begin
            state_reg <= STATE_READ;
          end
          STATE_READ: begin
            if (read_count_reg == READS[READ_COUNT_W-1:0] && !read_valid_reg && !data_valid_reg) begin
              state_reg <= STATE_BACKGROUND;
            end
          end
          STATE_BACKGROUND: begin
            guard_background <= background_next;
            state_reg <= fine_ok_reg ? STATE_NORMALIZE : STATE_GAIN;
          end
          STATE_NORMALIZE: begin
            if (norm_reg == {NORM_W{1'b0}}) begin
              fine_gain <= GAIN_MAX;
              state_reg <= STATE_GAIN;
            end else if (norm_reg[NORM_W-1:NORM_W-2] != 2'b00) begin
              state_reg <= STATE_SEED;
            end
          end
          STATE_SEED: begin
            state_reg <= STATE_MULTIPLY;
          end
          STATE_MULTIPLY: begin
            if (wait_reg == WAIT_RESULT && step_reg == STEP_REFERENCE) begin
              fine_gain <= reference_gain;
              state_reg <= STATE_GAIN;
            end
          end
          STATE_GAIN: begin
            if (wait_reg == WAIT_RESULT) begin
              ambient   <= (ACO_BUILD != 0) ? guard_background : ambient_saturated;
              state_reg <= STATE_DONE;
            end
          end
          STATE_DONE: begin
            done      <= 1'b1;
            state_reg <= STATE_IDLE;
          end
          default: begin
            state_reg <= STATE_IDLE;
          end
        endcase
      end
    end
  end

  // Count the history reads
  always @(posedge clk) begin
    if (!rst_n || state_reg == STATE_AGE) begin
      read_count_reg <= {READ_COUNT_W{1'b0}};
    end else if (read_enable) begin
      read_count_reg <= read_count_reg + 1'b1;
    end
  end

  // Engine datapath
  always @(posedge clk) begin
    if (start) begin
      boundary_reg    <= start_boundary[LOW_INDEX_W-1:0];
      start_gen_reg   <= gen_reg;
      start_block_reg <= next_block_reg;
    end

    // Find both groups
    if (state_reg == STATE_SETUP) begin
      guard_first_reg <= guard_end[LOW_INDEX_W-1:BLOCK_SHIFT] - GUARD_BLOCKS[BLOCK_NUMBER_W-1:0];
      fine_first_reg  <= fine_start[LOW_INDEX_W-1:BLOCK_SHIFT];
    end
    if (state_reg == STATE_AGE) begin
      guard_ok_reg  <= (guard_age >= GUARD_AGE_MIN) && (guard_age <= AGE_MAX);
      fine_ok_reg   <= (fine_age >= FINE_AGE_MIN) && (fine_age <= AGE_MAX);
      guard_sum_reg <= GUARD_ROUND;
      fine_sum_reg  <= {FINE_SUM_W{1'b0}};
    end

    // Sum the blocks
    if (data_valid_reg) begin
      if (data_fine_reg) begin
        fine_sum_reg <= fine_sum_reg + {{(FINE_SUM_W - BLOCK_Q_W) {1'b0}}, data_q};
        fine_ok_reg  <= fine_ok_reg && data_good && (data_gen == start_gen_reg);
      end else begin
        guard_sum_reg <= guard_sum_reg + {{(GUARD_SUM_W - BLOCK_X_W) {data_x[BLOCK_X_W-1]}}, data_x};
        guard_ok_reg <= guard_ok_reg && data_good && (data_gen == start_gen_reg);
      end
    end

    // Normalize by an even shift
    if (state_reg == STATE_BACKGROUND) begin
      norm_reg  <= {fine_sum_reg, 2'b00} >> 1;
      shift_reg <= {SHIFT_W{1'b0}};
    end
    if (state_reg == STATE_NORMALIZE && norm_reg[NORM_W-1:NORM_W-2] == 2'b00) begin
      norm_reg  <= norm_reg << 2;
      shift_reg <= shift_reg + SHIFT_STEP;
    end

    // Seed and Newton steps
    // The operands of each step are loaded in the clock before its issue, from
    // the values that its source registers take in that clock.
    if (state_reg == STATE_SEED) begin
      v_reg           <= norm_reg[NORM_W-1-:SAMPLE_W];
      y_reg           <= seed;
      step_reg        <= STEP_VY;
      wait_reg        <= WAIT_ISSUE;
      second_pass_reg <= 1'b0;
      operand_a_reg   <= {1'b0, norm_reg[NORM_W-1-:SAMPLE_W]};
      operand_b_reg   <= seed;
    end
    if (state_reg == STATE_MULTIPLY || state_reg == STATE_GAIN) begin
      wait_reg <= wait_reg + 1'b1;
      if (wait_reg == WAIT_RESULT) begin
        case (step_reg)
          STEP_VY: begin
            step_reg      <= STEP_PY;
            operand_a_reg <= {1'b0, product[2*SAMPLE_W-1:SAMPLE_W]};
            operand_b_reg <= y_reg;
          end
          STEP_PY: begin
            step_reg      <= STEP_YW;
            operand_a_reg <= {1'b0, y_reg};
            operand_b_reg <= newton_w;
          end
          STEP_YW: begin
            y_reg           <= y_limited;
            second_pass_reg <= 1'b1;
            step_reg        <= second_pass_reg ? STEP_REFERENCE : STEP_VY;
            operand_a_reg   <= {1'b0, v_reg};
            operand_b_reg   <= y_limited;
          end
          default: begin
            step_reg      <= STEP_AMBIENT;
            operand_a_reg <= {guard_background[SAMPLE_W-1], guard_background};
            operand_b_reg <= reference_gain;
          end
        endcase
      end
    end
    if (state_reg == STATE_BACKGROUND) begin
      step_reg      <= STEP_AMBIENT;
      wait_reg      <= WAIT_ISSUE;
      operand_a_reg <= {background_next[SAMPLE_W-1], background_next};
      operand_b_reg <= fine_gain;
    end
    if (state_reg == STATE_NORMALIZE && norm_reg == {NORM_W{1'b0}}) begin
      step_reg      <= STEP_AMBIENT;
      wait_reg      <= WAIT_ISSUE;
      operand_a_reg <= {guard_background[SAMPLE_W-1], guard_background};
      operand_b_reg <= GAIN_MAX;
    end

    // Clear the group limits, their flags and the step counters
    // The reset is placed last to override the steps above.
    if (!rst_n) begin
      start_gen_reg   <= {GEN_W{1'b0}};
      start_block_reg <= {BLOCK_NUMBER_W{1'b0}};
      guard_first_reg <= {BLOCK_NUMBER_W{1'b0}};
      fine_first_reg  <= {BLOCK_NUMBER_W{1'b0}};
      guard_ok_reg    <= 1'b0;
      fine_ok_reg     <= 1'b0;
      step_reg        <= STEP_VY;
      wait_reg        <= 2'd0;
      second_pass_reg <= 1'b0;
    end
  end

endmodule
