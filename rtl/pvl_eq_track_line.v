// Pilot tracker line fit
`include "pvl_defs.vh"

module pvl_eq_track_line (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        ps_valid,
    input  wire [15:0] ps_slope,
    input  wire [13:0] bulk,
    input  wire        data,
    input  wire        first,
    input  wire        at_floor,
    input  wire [15:0] weight_offset,
    input  wire [15:0] weight_rate,
    output wire [15:0] early_slope,
    output wire [23:0] prediction,
    output wire [23:0] offset
);

  localparam STATE_W = 24;
  localparam WEIGHT_W = 16;
  localparam PRODUCT_W = STATE_W + WEIGHT_W;
  localparam MULT_LAT = 3;
  localparam AT_PRODUCT = 1 + MULT_LAT;
  localparam SLOPE_LAT = AT_PRODUCT + 1;

  // Line state
  reg signed [  STATE_W-1:0] offset_reg;
  reg signed [  STATE_W-1:0] rate_reg;
  reg        [         13:0] bulk_last_reg;

  // Prediction
  reg signed [         13:0] step_reg;
  reg signed [    STATE_W:0] sum_reg;
  reg signed [  STATE_W-1:0] predict_reg;

  // Line fit pipeline
  reg        [  SLOPE_LAT:1] slope_pipe_reg;
  reg                        slope_data_reg;
  reg                        slope_first_reg;
  reg        [         13:0] slope_bulk_reg;
  reg        [         15:0] early_slope_reg;
  reg signed [  STATE_W-1:0] diff_slope_reg;
  reg        [ WEIGHT_W-1:0] mult_offset_weight_reg;
  reg        [ WEIGHT_W-1:0] mult_rate_weight_reg;
  reg signed [  STATE_W-1:0] predict_hold_reg;
  reg        [  STATE_W-1:0] move_hold_reg;
  reg signed [  STATE_W-1:0] rate_step_reg;

  // The sums below take the products modulo their width, which holds every result.
  // verilator lint_off UNUSEDSIGNAL
  wire       [PRODUCT_W-1:0] offset_product;
  wire       [PRODUCT_W-1:0] rate_product;
  // verilator lint_on UNUSEDSIGNAL
  wire                       at_product;
  wire                       at_state;

  assign early_slope = early_slope_reg;
  assign prediction = move_hold_reg;
  assign offset = offset_reg;

  // Saturate to 24 bits by the bits above the sign, without a comparator
  function [STATE_W-1:0] sat24;
    input [STATE_W+1:0] value;
    begin
      if (value[STATE_W+1:STATE_W-1] == 3'b000 || value[STATE_W+1:STATE_W-1] == 3'b111)
        sat24 = value[STATE_W-1:0];
      else if (value[STATE_W+1]) sat24 = {1'b1, {(STATE_W - 1) {1'b0}}};
      else sat24 = {1'b0, {(STATE_W - 1) {1'b1}}};
    end
  endfunction

  // Predict the residual from the loop's phase step
  // The step is the bulk fraction's change modulo one sample, so a slip or an
  // insert between the two symbols drops out.
  wire [13:0] bulk_step;
  wire [STATE_W+1:0] predict_sum;

  assign bulk_step   = bulk - bulk_last_reg;
  assign predict_sum = {sum_reg[STATE_W], sum_reg} - {{4{step_reg[13]}}, step_reg, 8'd0};

  always @(posedge clk) begin
    step_reg    <= bulk_step;
    sum_reg     <= offset_reg + rate_reg;
    predict_reg <= sat24(predict_sum);
  end

  wire [STATE_W+1:0] slope_diff;
  wire [  STATE_W:0] rate_sum;

  assign slope_diff = {{2{ps_slope[15]}}, ps_slope, 8'd0} - {{2{predict_reg[STATE_W-1]}}, predict_reg};
  assign rate_sum = rate_reg + rate_step_reg;

  // Form the slope innovation at the early slope
  always @(posedge clk) begin
    if (ps_valid) begin
      slope_data_reg         <= data;
      slope_first_reg        <= first;
      slope_bulk_reg         <= bulk;
      early_slope_reg        <= ps_slope;
      diff_slope_reg         <= sat24(slope_diff);
      predict_hold_reg       <= predict_reg;
      // Move the kept gain by the prediction only at the floor, where the rate has settled
      move_hold_reg          <= at_floor ? predict_reg : offset_reg;
      mult_offset_weight_reg <= weight_offset;
      mult_rate_weight_reg   <= weight_rate;
    end
  end

  pvl_mult #(
      .A_W     (STATE_W),
      .B_W     (WEIGHT_W),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .STAGES  (MULT_LAT)
  ) u_offset (
      .clk    (clk),
      .a      (diff_slope_reg),
      .b      (mult_offset_weight_reg),
      .product(offset_product)
  );

  pvl_mult #(
      .A_W     (STATE_W),
      .B_W     (WEIGHT_W),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .STAGES  (MULT_LAT)
  ) u_rate (
      .clk    (clk),
      .a      (diff_slope_reg),
      .b      (mult_rate_weight_reg),
      .product(rate_product)
  );

  // Step the slope pipeline
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      slope_pipe_reg <= {SLOPE_LAT{1'b0}};
    end else begin
      slope_pipe_reg <= {slope_pipe_reg[SLOPE_LAT-1:1], ps_valid};
    end
  end

  assign at_product = slope_pipe_reg[AT_PRODUCT] && slope_data_reg;
  assign at_state   = slope_pipe_reg[AT_PRODUCT+1] && slope_data_reg;

  // Update the line fit, the rate one clock after the offset
  // A weight of at most one keeps the new offset within 24 bits, so that sum
  // is taken modulo 2^24 with the rounding bit as carry-in.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      offset_reg    <= {STATE_W{1'b0}};
      rate_reg      <= {STATE_W{1'b0}};
      bulk_last_reg <= 14'd0;
      rate_step_reg <= {STATE_W{1'b0}};
    end else begin
      if (at_product) begin
        bulk_last_reg <= slope_bulk_reg;
        if (slope_first_reg) begin
          offset_reg    <= {early_slope_reg, 8'd0};
          rate_step_reg <= {STATE_W{1'b0}};
        end else begin
          offset_reg <= predict_hold_reg + offset_product[STATE_W+14:15] +
              {{(STATE_W - 1) {1'b0}}, offset_product[14]};
          rate_step_reg <= rate_product[STATE_W+14:15] + {{(STATE_W - 1) {1'b0}}, rate_product[14]};
        end
      end
      if (at_state) begin
        if (slope_first_reg) rate_reg <= {STATE_W{1'b0}};
        else rate_reg <= sat24({rate_sum[STATE_W], rate_sum});
      end
    end
  end

endmodule
