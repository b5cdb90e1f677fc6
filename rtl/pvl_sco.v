// SCO tracking loop
`include "pvl_defs.vh"

module pvl_sco (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    // Shared buses of which this unit reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `PVL_CFG_W-1:0] cfg_new,
    input  wire [ `PVL_CFG_W-1:0] cfg_old,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   cfg_epoch,
    input  wire                   frame_start,
    input  wire                   body_valid,
    input  wire                   body_first,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PVL_STAG_W-1:0] body_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   sco_init_valid,
    input  wire [           23:0] sco_init_rate,
    input  wire                   sco_err_valid,
    input  wire [           15:0] sco_err,
    output wire                   sco_valid,
    output wire [           23:0] sco_phase,
    output wire [           23:0] sco_rate
);

  localparam integer STEPS = 10;
  localparam integer RATE_W = 24;
  localparam integer GAIN_W = 16;
  localparam integer ERROR_W = 16;
  localparam integer PRODUCT_W = GAIN_W + ERROR_W;
  localparam integer DELTA_W = PRODUCT_W - 8;
  localparam signed [DELTA_W-1:0] DELTA_HIGH = 24'sd262143;
  localparam signed [DELTA_W-1:0] DELTA_LOW = -24'sd262143;
  localparam signed [RATE_W-1:0] RATE_LIMIT = 24'sd128849;
  localparam [3:0] HEADER_SHIFT = 4'd8;
  localparam [3:0] DATA_SHIFT = 4'd6;
  localparam integer COUNT_W = 2;

  // Select the configuration of the symbol
  wire tag_epoch = body_tag[`PVL_STAG_EPOCH];
  wire [`PVL_TYPE_W-1:0] tag_type = body_tag[`PVL_STAG_TYPE];
  wire sco_enable = (tag_epoch == cfg_epoch) ? cfg_new[`PVL_CFG_SCO_EN] : cfg_old[`PVL_CFG_SCO_EN];
  wire [GAIN_W-1:0] gain_p = (tag_epoch == cfg_epoch) ? cfg_new[`PVL_CFG_SCO_KP] : cfg_old[`PVL_CFG_SCO_KP];
  wire [GAIN_W-1:0] gain_i = (tag_epoch == cfg_epoch) ? cfg_new[`PVL_CFG_SCO_KI] : cfg_old[`PVL_CFG_SCO_KI];

  wire is_header = (tag_type == `PVL_TYPE_HEADER);
  wire is_data = (tag_type == `PVL_TYPE_DATA);
  wire restart = !rst_n || flush || frame_start;

  // Clamp the initial rate
  wire signed [RATE_W-1:0] init_rate = sco_init_rate;
  wire signed [RATE_W-1:0] init_clamped = (init_rate > RATE_LIMIT) ? RATE_LIMIT :
      ((init_rate < -RATE_LIMIT) ? -RATE_LIMIT : init_rate);

  // Loop state
  reg started_reg;
  reg enable_reg;
  reg [COUNT_W-1:0] data_count_reg;
  reg late_pending_reg;
  reg catch_up_reg;
  reg [COUNT_W-1:0] error_count_reg;
  reg [COUNT_W-1:0] skip_limit_reg;
  reg pending_reg;
  reg signed [ERROR_W-1:0] pending_error_reg;
  reg signed [RATE_W-1:0] init_rate_reg;
  reg [STEPS-1:0] step_reg;
  reg header_step_reg;
  reg signed [RATE_W-1:0] rate_reg;
  reg signed [23:0] phase_high_reg;
  reg [15:0] phase_low_reg;
  reg phase_carry_reg;
  reg signed [23:0] addend_high_reg;
  reg signed [ERROR_W-1:0] error_reg;
  reg [GAIN_W-1:0] gain_p_reg;
  reg [GAIN_W-1:0] gain_i_reg;
  wire signed [PRODUCT_W-1:0] product_p2;
  wire signed [DELTA_W-1:0] delta_rounded;
  reg signed [DELTA_W-1:0] delta_rate_reg;
  reg signed [DELTA_W-1:0] delta_clamped_reg;
  reg signed [RATE_W-1:0] rate_sum_reg;
  reg signed [RATE_W-1:0] rate17_reg;
  reg out_valid_reg;
  reg signed [23:0] out_phase_reg;
  reg signed [RATE_W-1:0] out_rate_reg;

  wire event_start = body_valid && body_first && (is_header || (is_data && started_reg));
  wire event_header = event_start && is_header;
  wire event_data = event_start && is_data;
  wire signed [RATE_W-1:0] init_now = sco_init_valid ? init_clamped : init_rate_reg;

  // Apply an initial rate that arrives after the header has begun
  wire late_request = started_reg && ((sco_init_valid && !event_header) || late_pending_reg);
  wire late_window = (data_count_reg < 2'd2) && !(event_data && data_count_reg == 2'd1);
  wire late_launch = late_request && late_window && !event_start && (step_reg == {STEPS{1'b0}});
  wire pass_start = event_start || late_launch;

  // Skip the errors of the bodies placed before the loop took its initial rate
  wire [COUNT_W-1:0] skip_limit = late_launch ? 2'd1 + data_count_reg : skip_limit_reg;
  wire skip_error = (error_count_reg < skip_limit);

  // Arithmetic of each step
  wire signed [39:0] gain_step = {{(38 - PRODUCT_W) {product_p2[PRODUCT_W-1]}}, product_p2, 2'b00};
  wire signed [39:0] catch_up_step = {{16{rate17_reg[RATE_W-1]}}, rate17_reg} <<< DATA_SHIFT;
  // A late initial rate after DATA 0 has no error, so the proportional slot adds its extra 1088 r.
  wire signed [39:0] first_step = catch_up_reg ? catch_up_step : gain_step;
  wire [16:0] low_sum_gain = {1'b0, phase_low_reg} + {1'b0, first_step[15:0]};
  wire signed [23:0] gain_high = first_step[39:16];
  // Both terms are clamped to 19 bits or less, so the 24-bit sum cannot wrap.
  wire signed [RATE_W-1:0] rate_sum = rate_reg + delta_clamped_reg;
  wire signed [RATE_W-1:0] rate_clamped = (rate_sum_reg > RATE_LIMIT) ? RATE_LIMIT :
      ((rate_sum_reg < -RATE_LIMIT) ? -RATE_LIMIT : rate_sum_reg);
  wire signed [39:0] advance = {{16{rate17_reg[RATE_W-1]}}, rate17_reg} <<< (header_step_reg ? HEADER_SHIFT : DATA_SHIFT);
  wire [16:0] low_sum_advance = {1'b0, phase_low_reg} + {1'b0, advance[15:0]};
  wire signed [23:0] phase_rounded = phase_high_reg + {23'd0, phase_low_reg[15]};
  wire phase_overflow = !phase_high_reg[23] && phase_rounded[23];

  always @(posedge clk) begin
    if (restart) begin
      started_reg       <= 1'b0;
      enable_reg        <= 1'b0;
      data_count_reg    <= {COUNT_W{1'b0}};
      late_pending_reg  <= 1'b0;
      catch_up_reg      <= 1'b0;
      error_count_reg   <= {COUNT_W{1'b0}};
      skip_limit_reg    <= 2'd1;
      pending_reg       <= 1'b0;
      pending_error_reg <= {ERROR_W{1'b0}};
      init_rate_reg     <= {RATE_W{1'b0}};
      step_reg          <= {STEPS{1'b0}};
      header_step_reg   <= 1'b0;
      rate_reg          <= {RATE_W{1'b0}};
      phase_high_reg    <= 24'sd0;
      phase_low_reg     <= 16'd0;
      out_valid_reg     <= 1'b0;
      out_phase_reg     <= 24'sd0;
      out_rate_reg      <= {RATE_W{1'b0}};
    end else begin
      step_reg      <= {step_reg[STEPS-2:0], pass_start};
      out_valid_reg <= 1'b0;

      // Keep the initial rate and the latest error
      if (sco_init_valid) begin
        init_rate_reg <= init_clamped;
      end
      late_pending_reg <= late_request && late_window && !late_launch;
      if (sco_err_valid) begin
        if (error_count_reg != 2'd3) begin
          error_count_reg <= error_count_reg + 2'd1;
        end
      end
      if (late_launch) begin
        skip_limit_reg <= skip_limit;
      end
      if (sco_err_valid && !skip_error) begin
        pending_reg       <= 1'b1;
        pending_error_reg <= sco_err;
      end else if (late_launch || (event_start && is_data)) begin
        pending_reg <= 1'b0;
      end

      // Capture the event
      if (event_start) begin
        header_step_reg <= is_header;
        catch_up_reg    <= 1'b0;
        gain_p_reg      <= sco_enable ? gain_p : {GAIN_W{1'b0}};
        gain_i_reg      <= sco_enable ? gain_i : {GAIN_W{1'b0}};
        error_reg       <= (is_data && pending_reg) ? pending_error_reg : {ERROR_W{1'b0}};
        if (is_header) begin
          started_reg    <= 1'b1;
          enable_reg     <= sco_enable;
          data_count_reg <= {COUNT_W{1'b0}};
        end else if (data_count_reg != 2'd2) begin
          data_count_reg <= data_count_reg + 2'd1;
        end
        if (!sco_enable) begin
          rate_reg       <= {RATE_W{1'b0}};
          phase_high_reg <= 24'sd0;
          phase_low_reg  <= 16'd0;
        end else if (is_header) begin
          rate_reg       <= init_now;
          phase_high_reg <= 24'sd0;
          phase_low_reg  <= 16'd0;
        end
      end

      // Restart from a late initial rate
      if (late_launch) begin
        header_step_reg <= 1'b1;
        catch_up_reg    <= (data_count_reg == 2'd1);
        gain_p_reg      <= {GAIN_W{1'b0}};
        gain_i_reg      <= {GAIN_W{1'b0}};
        error_reg       <= {ERROR_W{1'b0}};
        rate_reg        <= enable_reg ? init_now : {RATE_W{1'b0}};
        phase_high_reg  <= 24'sd0;
        phase_low_reg   <= 16'd0;
      end

      // Add the proportional step
      if (step_reg[2]) begin
        {phase_carry_reg, phase_low_reg} <= low_sum_gain;
        addend_high_reg <= gain_high;
      end
      if (step_reg[3]) begin
        phase_high_reg <= phase_high_reg + addend_high_reg + {23'd0, phase_carry_reg};
      end

      // Update and clamp the rate
      if (step_reg[5]) begin
        rate_reg <= rate_clamped;
      end

      // Advance the phase by one symbol
      if (step_reg[7]) begin
        {phase_carry_reg, phase_low_reg} <= low_sum_advance;
        addend_high_reg <= advance[39:16];
      end
      if (step_reg[8]) begin
        phase_high_reg <= phase_high_reg + addend_high_reg + {23'd0, phase_carry_reg};
      end

      // Present the new values
      if (step_reg[9]) begin
        out_valid_reg <= 1'b1;
        out_phase_reg <= phase_overflow ? 24'sh7FFFFF : phase_rounded;
        out_rate_reg  <= rate_reg;
      end
    end
  end

  // Gain products
  // The top sum of each product is left to the stage that takes it, so the
  // product is ready two clocks after the error and gains are captured. The
  // gain is the first operand because synthesis leaves more slack in the
  // first stage that way.
  localparam signed [DELTA_W-1:0] ONE_DELTA = 1;

  // The integral product is only kept above its low byte.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] product_i2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [  DELTA_W-1:0] delta_sum;

  pvl_mult #(
      .A_W             (GAIN_W),
      .B_W             (ERROR_W),
      .A_SIGNED        (0),
      .B_SIGNED        (1),
      .STAGES          (3),
      .SPLIT_BOTH      (1),
      .A_LOW_W         (GAIN_W / 2),
      .REGISTER_PRODUCT(0)
  ) u_product_p (
      .clk    (clk),
      .a      (gain_p_reg),
      .b      (error_reg),
      .product(product_p2)
  );

  pvl_mult #(
      .A_W             (GAIN_W),
      .B_W             (ERROR_W),
      .A_SIGNED        (0),
      .B_SIGNED        (1),
      .STAGES          (3),
      .SPLIT_BOTH      (1),
      .A_LOW_W         (GAIN_W / 2),
      .REGISTER_PRODUCT(0)
  ) u_product_i (
      .clk    (clk),
      .a      (gain_i_reg),
      .b      (error_reg),
      .product(product_i2)
  );

  // Round the integral product
  assign delta_sum = $signed(product_i2[PRODUCT_W-1:PRODUCT_W-DELTA_W]) + ONE_DELTA;
  assign delta_rounded = delta_sum >>> 1;

  // Datapath steps
  always @(posedge clk) begin
    delta_rate_reg <= delta_rounded;
    if (delta_rate_reg > DELTA_HIGH) begin
      delta_clamped_reg <= DELTA_HIGH;
    end else if (delta_rate_reg < DELTA_LOW) begin
      delta_clamped_reg <= DELTA_LOW;
    end else begin
      delta_clamped_reg <= delta_rate_reg;
    end
    rate_sum_reg <= rate_sum;
    rate17_reg   <= (rate_reg <<< 4) + rate_reg;
  end

  assign sco_valid = out_valid_reg;
  assign sco_phase = out_phase_reg;
  assign sco_rate  = out_rate_reg;

endmodule
