// Pilot tracker gain average
`include "pvl_defs.vh"

module pvl_eq_track_gain (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        ps_valid,
    input  wire        pg_valid,
    input  wire [15:0] pg_gain_re,
    input  wire [15:0] pg_gain_im,
    input  wire [15:0] weight_gain,
    input  wire [15:0] early_slope,
    input  wire [23:0] prediction,
    input  wire [23:0] offset,
    input  wire        update,
    output wire [15:0] gain_re,
    output wire [15:0] gain_im
);

  localparam STATE_W = 24;
  localparam KEPT_W = STATE_W + 1;
  localparam WEIGHT_W = 16;
  localparam MULT_LAT = 3;
  localparam TURN_STEPS = 14;
  localparam AT_RAW_ANGLE = 9;
  localparam AT_KEEP_WEIGHT = 11;
  localparam AT_KEEP_TURN = 13;
  localparam AT_RAW_TURN = 14;
  localparam [8:0] CENTRE_NEGATIVE = 9'h11F;

  // Gain state
  reg signed [ STATE_W-1:0] gain_re_reg;
  reg signed [ STATE_W-1:0] gain_im_reg;

  // Angles at the pilots' centre
  reg        [TURN_STEPS:1] turn_pipe_reg;
  reg        [        15:0] angle_raw_reg;
  reg        [        15:0] angle_predict_reg;
  reg        [        15:0] angle_out_reg;
  reg        [        15:0] turn_reg;
  reg        [WEIGHT_W-1:0] turn_weight_reg;
  reg        [WEIGHT_W-1:0] keep_weight_reg;
  reg        [        15:0] keep_re_reg;
  reg        [        15:0] keep_im_reg;
  reg        [        15:0] turn_re_reg;
  reg        [        15:0] turn_im_reg;

  // Kept part of the average
  // The bits below the rounding point only carry into the kept bits.
  // verilator lint_off UNUSEDSIGNAL
  reg        [        21:0] kept_low_re_reg;
  reg        [        21:0] kept_low_im_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg        [        18:0] kept_high_re_reg;
  reg        [        18:0] kept_high_im_reg;
  reg        [        18:0] kept_re_reg;
  reg        [        18:0] kept_im_reg;
  reg        [         5:0] kept_fraction_re_reg;
  reg        [         5:0] kept_fraction_im_reg;

  // Gain pipeline
  reg        [        15:0] gain_re_a_reg;
  reg        [        15:0] gain_re_b_reg;
  reg        [        15:0] gain_im_a_reg;
  reg        [        15:0] gain_im_b_reg;
  reg        [        15:0] weighted_re_a_reg;
  reg        [        15:0] weighted_re_b_reg;
  reg        [        15:0] weighted_im_a_reg;
  reg        [        15:0] weighted_im_b_reg;
  // The bits below the rounding point only carry into the kept bits.
  // verilator lint_off UNUSEDSIGNAL
  reg        [        17:0] state_low_re_reg;
  reg        [        17:0] state_low_im_reg;
  reg        [        17:0] out_low_re_reg;
  reg        [        17:0] out_low_im_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg        [        15:0] high_kept_re_reg;
  reg        [        15:0] high_kept_im_reg;
  reg        [        15:0] high_rr_reg;
  reg        [        15:0] high_ii_reg;
  reg        [        15:0] high_ri_reg;
  reg        [        15:0] high_ir_reg;
  reg        [        17:0] out_re_reg;
  reg        [        17:0] out_im_reg;

  // The sums below take the products modulo their width, which holds every result.
  // verilator lint_off UNUSEDSIGNAL
  wire       [        24:0] raw_angle_product;
  wire       [ STATE_W+8:0] predict_angle_product;
  wire       [ STATE_W+8:0] out_angle_product;
  wire       [        31:0] turn_re_product;
  wire       [        31:0] turn_im_product;
  wire       [STATE_W+15:0] kept_rr_product;
  wire       [STATE_W+15:0] kept_ii_product;
  wire       [STATE_W+15:0] kept_ri_product;
  wire       [STATE_W+15:0] kept_ir_product;
  wire       [        31:0] gain_rr_product;
  wire       [        31:0] gain_ii_product;
  wire       [        31:0] gain_ri_product;
  wire       [        31:0] gain_ir_product;
  // verilator lint_on UNUSEDSIGNAL
  wire       [        15:0] turn_sin;
  wire       [        15:0] turn_cos;
  wire       [WEIGHT_W-1:0] turn_weight;
  wire       [  KEPT_W-1:0] kept_re;
  wire       [  KEPT_W-1:0] kept_im;
  wire       [        15:0] state_high_re;
  wire       [        15:0] state_high_im;
  wire       [        15:0] out_high_re;
  wire       [        15:0] out_high_im;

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

  // Saturate the output to 16 bits
  function [15:0] sat16;
    input [17:0] value;
    begin
      if (value[17:15] == 3'b000 || value[17:15] == 3'b111) sat16 = value[15:0];
      else if (value[17]) sat16 = 16'h8000;
      else sat16 = 16'h7FFF;
    end
  endfunction

  // Step the turn sequence from the early slope
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      turn_pipe_reg <= {TURN_STEPS{1'b0}};
    end else begin
      turn_pipe_reg <= {turn_pipe_reg[TURN_STEPS-1:1], ps_valid};
    end
  end

  // Take the gain weight at the early slope
  always @(posedge clk) begin
    if (ps_valid) begin
      turn_weight_reg <= weight_gain;
      keep_weight_reg <= 16'd32768 - weight_gain;
    end
  end

  // Find the angles of the raw slope, the prediction and the new offset at the pilots' centre
  pvl_mult #(
      .A_W   (16),
      .B_W   (9),
      .SIGNED(1),
      .STAGES(2)
  ) u_raw_angle (
      .clk    (clk),
      .a      (early_slope),
      .b      (CENTRE_NEGATIVE),
      .product(raw_angle_product)
  );

  pvl_mult #(
      .A_W   (STATE_W),
      .B_W   (9),
      .SIGNED(1),
      .STAGES(2)
  ) u_predict_angle (
      .clk    (clk),
      .a      (prediction),
      .b      (CENTRE_NEGATIVE),
      .product(predict_angle_product)
  );

  pvl_mult #(
      .A_W   (STATE_W),
      .B_W   (9),
      .SIGNED(1),
      .STAGES(2)
  ) u_out_angle (
      .clk    (clk),
      .a      (offset),
      .b      (CENTRE_NEGATIVE),
      .product(out_angle_product)
  );

  always @(posedge clk) begin
    angle_raw_reg <= raw_angle_product[23:8] + {15'd0, raw_angle_product[7]};
    angle_predict_reg <= predict_angle_product[31:16] + {15'd0, predict_angle_product[15]};
    angle_out_reg <= out_angle_product[31:16] + {15'd0, out_angle_product[15]};
  end

  // Turn the kept average from the prediction first, then the raw gain, through one sine table
  always @(posedge clk) begin
    if (turn_pipe_reg[AT_RAW_ANGLE]) turn_reg <= angle_raw_reg - angle_out_reg;
    else turn_reg <= angle_predict_reg - angle_out_reg;
  end

  pvl_sincos u_turn (
      .clk  (clk),
      .angle(turn_reg),
      .sin  (turn_sin),
      .cos  (turn_cos)
  );

  assign turn_weight = turn_pipe_reg[AT_KEEP_WEIGHT] ? keep_weight_reg : turn_weight_reg;

  pvl_mult #(
      .A_W     (WEIGHT_W),
      .B_W     (16),
      .A_SIGNED(0),
      .B_SIGNED(1),
      .STAGES  (2)
  ) u_turn_re (
      .clk    (clk),
      .a      (turn_weight),
      .b      (turn_cos),
      .product(turn_re_product)
  );

  pvl_mult #(
      .A_W     (WEIGHT_W),
      .B_W     (16),
      .A_SIGNED(0),
      .B_SIGNED(1),
      .STAGES  (2)
  ) u_turn_im (
      .clk    (clk),
      .a      (turn_weight),
      .b      (turn_sin),
      .product(turn_im_product)
  );

  always @(posedge clk) begin
    if (turn_pipe_reg[AT_KEEP_TURN]) begin
      keep_re_reg <= turn_re_product[30:15] + {15'd0, turn_re_product[14]};
      keep_im_reg <= turn_im_product[30:15] + {15'd0, turn_im_product[14]};
    end
    if (turn_pipe_reg[AT_RAW_TURN]) begin
      turn_re_reg <= turn_re_product[30:15] + {15'd0, turn_re_product[14]};
      turn_im_reg <= turn_im_product[30:15] + {15'd0, turn_im_product[14]};
    end
  end

  // Turn and weight the kept average
  pvl_mult #(
      .A_W   (STATE_W),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(MULT_LAT)
  ) u_kept_rr (
      .clk    (clk),
      .a      (gain_re_reg),
      .b      (keep_re_reg),
      .product(kept_rr_product)
  );

  pvl_mult #(
      .A_W   (STATE_W),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(MULT_LAT)
  ) u_kept_ii (
      .clk    (clk),
      .a      (gain_im_reg),
      .b      (keep_im_reg),
      .product(kept_ii_product)
  );

  pvl_mult #(
      .A_W   (STATE_W),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(MULT_LAT)
  ) u_kept_ri (
      .clk    (clk),
      .a      (gain_re_reg),
      .b      (keep_im_reg),
      .product(kept_ri_product)
  );

  pvl_mult #(
      .A_W   (STATE_W),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(MULT_LAT)
  ) u_kept_ir (
      .clk    (clk),
      .a      (gain_im_reg),
      .b      (keep_re_reg),
      .product(kept_ir_product)
  );

  // Add the kept products in two halves, rounded by 14 bits, the carries one clock later
  always @(posedge clk) begin
    kept_low_re_reg <= {2'b00, kept_rr_product[19:0]} + {2'b00, ~kept_ii_product[19:0]} + 22'd8193;
    kept_low_im_reg <= {2'b00, kept_ri_product[19:0]} + {2'b00, kept_ir_product[19:0]} + 22'd8192;
    kept_high_re_reg <= kept_rr_product[38:20] + ~kept_ii_product[38:20];
    kept_high_im_reg <= kept_ri_product[38:20] + kept_ir_product[38:20];
    kept_re_reg <= kept_high_re_reg + {17'd0, kept_low_re_reg[21:20]};
    kept_im_reg <= kept_high_im_reg + {17'd0, kept_low_im_reg[21:20]};
    kept_fraction_re_reg <= kept_low_re_reg[19:14];
    kept_fraction_im_reg <= kept_low_im_reg[19:14];
  end

  assign kept_re = {kept_re_reg, kept_fraction_re_reg};
  assign kept_im = {kept_im_reg, kept_fraction_im_reg};

  // Take the raw gain at pg_valid
  always @(posedge clk) begin
    if (pg_valid) begin
      gain_re_a_reg     <= pg_gain_re;
      gain_re_b_reg     <= pg_gain_re;
      gain_im_a_reg     <= pg_gain_im;
      gain_im_b_reg     <= pg_gain_im;
      weighted_re_a_reg <= turn_re_reg;
      weighted_re_b_reg <= turn_re_reg;
      weighted_im_a_reg <= turn_im_reg;
      weighted_im_b_reg <= turn_im_reg;
    end
  end

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_gain_rr (
      .clk    (clk),
      .a      (gain_re_a_reg),
      .b      (weighted_re_a_reg),
      .product(gain_rr_product)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_gain_ii (
      .clk    (clk),
      .a      (gain_im_a_reg),
      .b      (weighted_im_a_reg),
      .product(gain_ii_product)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_gain_ri (
      .clk    (clk),
      .a      (gain_re_b_reg),
      .b      (weighted_im_b_reg),
      .product(gain_ri_product)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_gain_ir (
      .clk    (clk),
      .a      (gain_im_b_reg),
      .b      (weighted_re_b_reg),
      .product(gain_ir_product)
  );

  // Add the kept part and the turned raw gain in two halves, the carries one clock later
  // The kept part is read without a hold, because it settles 19 clocks after
  // ps_valid and changes only with the state or the next early slope. The
  // sums are exact in 32 bits. The state takes the sum rounded by 6 bits,
  // whose rounding bit is the free bit 5 of 64 A, and the output takes it
  // rounded by 14 bits.
  always @(posedge clk) begin
    state_low_re_reg <= {2'b00, kept_re[9:0], 6'b100000} + {2'b00, gain_rr_product[15:0]} +
        {2'b00, ~gain_ii_product[15:0]} + 18'd1;
    state_low_im_reg <= {2'b00, kept_im[9:0], 6'b100000} + {2'b00, gain_ri_product[15:0]} +
        {2'b00, gain_ir_product[15:0]};
    out_low_re_reg <= {2'b00, kept_re[9:0], 6'b000000} + {2'b00, gain_rr_product[15:0]} +
        {2'b00, ~gain_ii_product[15:0]} + 18'd8193;
    out_low_im_reg <= {2'b00, kept_im[9:0], 6'b000000} + {2'b00, gain_ri_product[15:0]} +
        {2'b00, gain_ir_product[15:0]} + 18'd8192;
    high_kept_re_reg <= {kept_re[KEPT_W-1], kept_re[KEPT_W-1:10]};
    high_kept_im_reg <= {kept_im[KEPT_W-1], kept_im[KEPT_W-1:10]};
    high_rr_reg <= gain_rr_product[31:16];
    high_ii_reg <= ~gain_ii_product[31:16];
    high_ri_reg <= gain_ri_product[31:16];
    high_ir_reg <= gain_ir_product[31:16];
  end

  assign state_high_re = high_kept_re_reg + high_rr_reg + high_ii_reg + {14'd0, state_low_re_reg[17:16]};
  assign state_high_im = high_kept_im_reg + high_ri_reg + high_ir_reg + {14'd0, state_low_im_reg[17:16]};
  assign out_high_re = high_kept_re_reg + high_rr_reg + high_ii_reg + {14'd0, out_low_re_reg[17:16]};
  assign out_high_im = high_kept_im_reg + high_ri_reg + high_ir_reg + {14'd0, out_low_im_reg[17:16]};

  // Update the gain and round the output
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      gain_re_reg <= {STATE_W{1'b0}};
      gain_im_reg <= {STATE_W{1'b0}};
    end else if (update) begin
      gain_re_reg <= sat24({state_high_re, state_low_re_reg[15:6]});
      gain_im_reg <= sat24({state_high_im, state_low_im_reg[15:6]});
    end
    out_re_reg <= {out_high_re, out_low_re_reg[15:14]};
    out_im_reg <= {out_high_im, out_low_im_reg[15:14]};
  end

  assign gain_re = sat16(out_re_reg);
  assign gain_im = sat16(out_im_reg);

endmodule
