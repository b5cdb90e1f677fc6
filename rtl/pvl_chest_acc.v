// Split-carry accumulator
module pvl_chest_acc #(
    parameter IN_W  = 33,
    parameter OUT_W = 40,
    parameter LOW_W = 20
) (
    input  wire                    clk,
    input  wire                    clear,
    input  wire                    add,
    input  wire                    subtract,
    input  wire signed [ IN_W-1:0] value,
    output wire signed [OUT_W-1:0] sum
);

  localparam HIGH_W = OUT_W - LOW_W;

  reg         [ LOW_W-1:0] low_reg;
  reg                      carry_reg;
  reg signed  [HIGH_W-1:0] high_reg;

  wire signed [ OUT_W-1:0] extended;
  wire        [ OUT_W-1:0] operand;
  wire        [   LOW_W:0] low_sum;
  wire signed [HIGH_W-1:0] high_operand;

  // Subtract as the complement plus a carry in
  assign extended     = {{(OUT_W - IN_W) {value[IN_W-1]}}, value};
  assign operand      = subtract ? ~extended : extended;
  assign low_sum      = {1'b0, low_reg} + {1'b0, operand[LOW_W-1:0]} + {{LOW_W{1'b0}}, subtract};
  assign high_operand = add ? $signed(operand[OUT_W-1:LOW_W]) : {HIGH_W{1'b0}};

  // The low carry reaches the high half one clock later
  always @(posedge clk) begin
    if (clear) begin
      low_reg   <= {LOW_W{1'b0}};
      carry_reg <= 1'b0;
      high_reg  <= {HIGH_W{1'b0}};
    end else begin
      if (add) begin
        low_reg   <= low_sum[LOW_W-1:0];
        carry_reg <= low_sum[LOW_W];
      end else begin
        carry_reg <= 1'b0;
      end
      high_reg <= high_reg + high_operand + {{(HIGH_W - 1) {1'b0}}, carry_reg};
    end
  end

  assign sum = {high_reg, low_reg};

endmodule
