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
    input  wire [23:0] offset,
    input  wire        update,
    output wire [15:0] gain_re,
    output wire [15:0] gain_im
);

  localparam STATE_W = 24;
  localparam WEIGHT_W = 16;
  localparam PRODUCT_W = STATE_W + WEIGHT_W;
  localparam MULT_LAT = 3;
  localparam [8:0] CENTRE_NEGATIVE = 9'h11F;

  // Gain state
  reg signed [  STATE_W-1:0] gain_re_reg;
  reg signed [  STATE_W-1:0] gain_im_reg;

  // Turn of the raw gain
  reg        [    STATE_W:0] lever_reg;
  reg        [         15:0] turn_reg;
  reg        [ WEIGHT_W-1:0] turn_weight_re_reg;
  reg        [ WEIGHT_W-1:0] turn_weight_im_reg;
  reg        [         15:0] turn_re_reg;
  reg        [         15:0] turn_im_reg;
  reg        [ WEIGHT_W-1:0] keep_weight_re_reg;
  reg        [ WEIGHT_W-1:0] keep_weight_im_reg;
  reg        [  STATE_W-1:0] kept_re_reg;
  reg        [  STATE_W-1:0] kept_im_reg;

  // Gain pipeline
  reg        [         15:0] gain_re_a_reg;
  reg        [         15:0] gain_re_b_reg;
  reg        [         15:0] gain_im_a_reg;
  reg        [         15:0] gain_im_b_reg;
  reg        [         15:0] weighted_re_a_reg;
  reg        [         15:0] weighted_re_b_reg;
  reg        [         15:0] weighted_im_a_reg;
  reg        [         15:0] weighted_im_b_reg;
  reg        [  STATE_W-1:0] kept_re_hold_reg;
  reg        [  STATE_W-1:0] kept_im_hold_reg;
  // The bits below the rounding point only carry into the kept bits.
  // verilator lint_off UNUSEDSIGNAL
  reg        [         17:0] state_low_re_reg;
  reg        [         17:0] state_low_im_reg;
  reg        [         17:0] out_low_re_reg;
  reg        [         17:0] out_low_im_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg        [         15:0] high_kept_re_reg;
  reg        [         15:0] high_kept_im_reg;
  reg        [         15:0] high_rr_reg;
  reg        [         15:0] high_ii_reg;
  reg        [         15:0] high_ri_reg;
  reg        [         15:0] high_ir_reg;
  reg        [         17:0] out_re_reg;
  reg        [         17:0] out_im_reg;

  // The sums below take the products modulo their width, which holds every result.
  // verilator lint_off UNUSEDSIGNAL
  wire       [PRODUCT_W-1:0] kept_re_product;
  wire       [PRODUCT_W-1:0] kept_im_product;
  wire       [  STATE_W+9:0] turn_product;
  wire       [         31:0] turn_re_product;
  wire       [         31:0] turn_im_product;
  wire       [         31:0] gain_rr_product;
  wire       [         31:0] gain_ii_product;
  wire       [         31:0] gain_ri_product;
  wire       [         31:0] gain_ir_product;
  // verilator lint_on UNUSEDSIGNAL
  wire       [         15:0] turn_sin;
  wire       [         15:0] turn_cos;
  wire       [         15:0] state_high_re;
  wire       [         15:0] state_high_im;
  wire       [         15:0] out_high_re;
  wire       [         15:0] out_high_im;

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

  // Take the gain weight at the early slope
  always @(posedge clk) begin
    if (ps_valid) begin
      turn_weight_re_reg <= weight_gain;
      turn_weight_im_reg <= weight_gain;
    end
  end

  // Turn the gain by the raw slope less the new offset at the pilots' centre
  always @(posedge clk) begin
    lever_reg <= {early_slope[15], early_slope, 8'd0} - {offset[STATE_W-1], offset};
    turn_reg  <= turn_product[31:16] + {15'd0, turn_product[15]};
  end

  pvl_mult #(
      .A_W   (STATE_W + 1),
      .B_W   (9),
      .SIGNED(1),
      .STAGES(2)
  ) u_lever (
      .clk    (clk),
      .a      (lever_reg),
      .b      (CENTRE_NEGATIVE),
      .product(turn_product)
  );

  pvl_sincos u_turn (
      .clk  (clk),
      .angle(turn_reg),
      .sin  (turn_sin),
      .cos  (turn_cos)
  );

  pvl_mult #(
      .A_W     (WEIGHT_W),
      .B_W     (16),
      .A_SIGNED(0),
      .B_SIGNED(1),
      .STAGES  (2)
  ) u_turn_re (
      .clk    (clk),
      .a      (turn_weight_re_reg),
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
      .a      (turn_weight_im_reg),
      .b      (turn_sin),
      .product(turn_im_product)
  );

  always @(posedge clk) begin
    turn_re_reg <= turn_re_product[30:15] + {15'd0, turn_re_product[14]};
    turn_im_reg <= turn_im_product[30:15] + {15'd0, turn_im_product[14]};
  end

  // Keep the part of the average that the gain weight leaves
  always @(posedge clk) begin
    keep_weight_re_reg <= 16'd32768 - weight_gain;
    keep_weight_im_reg <= 16'd32768 - weight_gain;
    kept_re_reg <= kept_re_product[STATE_W+14:15] + {{(STATE_W - 1) {1'b0}}, kept_re_product[14]};
    kept_im_reg <= kept_im_product[STATE_W+14:15] + {{(STATE_W - 1) {1'b0}}, kept_im_product[14]};
  end

  pvl_mult #(
      .A_W     (STATE_W),
      .B_W     (WEIGHT_W),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .STAGES  (MULT_LAT)
  ) u_kept_re (
      .clk    (clk),
      .a      (gain_re_reg),
      .b      (keep_weight_re_reg),
      .product(kept_re_product)
  );

  pvl_mult #(
      .A_W     (STATE_W),
      .B_W     (WEIGHT_W),
      .A_SIGNED(1),
      .B_SIGNED(0),
      .STAGES  (MULT_LAT)
  ) u_kept_im (
      .clk    (clk),
      .a      (gain_im_reg),
      .b      (keep_weight_im_reg),
      .product(kept_im_product)
  );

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
      kept_re_hold_reg  <= kept_re_reg;
      kept_im_hold_reg  <= kept_im_reg;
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
  // The sums are exact in 32 bits. The state takes the sum rounded by 6 bits,
  // whose rounding bit is the free bit 5 of 64 A, and the output takes it
  // rounded by 14 bits.
  always @(posedge clk) begin
    state_low_re_reg <= {2'b00, kept_re_hold_reg[9:0], 6'b100000} + {2'b00, gain_rr_product[15:0]} +
        {2'b00, ~gain_ii_product[15:0]} + 18'd1;
    state_low_im_reg <= {2'b00, kept_im_hold_reg[9:0], 6'b100000} + {2'b00, gain_ri_product[15:0]} +
        {2'b00, gain_ir_product[15:0]};
    out_low_re_reg <= {2'b00, kept_re_hold_reg[9:0], 6'b000000} + {2'b00, gain_rr_product[15:0]} +
        {2'b00, ~gain_ii_product[15:0]} + 18'd8193;
    out_low_im_reg <= {2'b00, kept_im_hold_reg[9:0], 6'b000000} + {2'b00, gain_ri_product[15:0]} +
        {2'b00, gain_ir_product[15:0]} + 18'd8192;
    high_kept_re_reg <= {{2{kept_re_hold_reg[STATE_W-1]}}, kept_re_hold_reg[STATE_W-1:10]};
    high_kept_im_reg <= {{2{kept_im_hold_reg[STATE_W-1]}}, kept_im_hold_reg[STATE_W-1:10]};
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
