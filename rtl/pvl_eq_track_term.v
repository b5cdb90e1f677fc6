// Equalizer tracking term of the inverse SNR
`include "pvl_defs.vh"

module pvl_eq_track_term (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire                pg_valid,
    input  wire [        29:0] pg_gain_var,
    input  wire [        29:0] pg_slope_var,
    // Bin on entry
    input  wire                s_valid,
    input  wire                s_first,
    input  wire                s_data,
    input  wire                s_parity,
    // Bin at the stage that starts the term
    input  wire [`PVL_K_W-1:0] term_k,
    input  wire                term_parity,
    input  wire                term_used,
    output reg  [        32:0] m_term
);

  localparam VAR_W = 30;
  localparam SQUARE_W = 2 * `PVL_K_W;
  localparam [`PVL_K_W:0] CENTRE = 10'd225;
  localparam SQUARE_LAT = 2;
  localparam PRODUCT_LAT = 3;
  localparam HALF_W = 16;

  // Values of the symbol, one slot per symbol parity
  reg     [                 VAR_W-1:0] pending_gain_reg;
  reg     [                 VAR_W-1:0] pending_slope_reg;
  reg     [                 VAR_W-1:0] slot_gain_reg      [                       0:1];
  reg     [                 VAR_W-1:0] slot_slope_reg     [                       0:1];

  // Term pipeline
  reg     [                `PVL_K_W:0] offset_k_reg;
  reg     [                 VAR_W-1:0] slope_var_pipe_reg [            1:SQUARE_LAT+1];
  reg     [                 VAR_W-1:0] gain_var_pipe_reg  [1:SQUARE_LAT+PRODUCT_LAT+1];
  reg     [SQUARE_LAT+PRODUCT_LAT+1:1] used_pipe_reg;
  reg     [                HALF_W+1:0] low_reg;
  reg     [                       1:0] high_low_reg;
  reg     [          VAR_W-HALF_W-1:0] high_gain_reg;
  reg     [                HALF_W-1:0] high_slope_reg;
  reg                                  used_reg;

  // The square of k - 225 stays below 2^17.
  // verilator lint_off UNUSEDSIGNAL
  wire    [              SQUARE_W+1:0] offset_square;
  // verilator lint_on UNUSEDSIGNAL
  wire    [              SQUARE_W-1:0] k_square;
  // The low product keeps its bits from 16 up only.
  // verilator lint_off UNUSEDSIGNAL
  wire    [ VAR_W-HALF_W+SQUARE_W-1:0] slope_high_product;
  wire    [       HALF_W+SQUARE_W-1:0] slope_low_product;
  // verilator lint_on UNUSEDSIGNAL
  integer                              stage;

  // Keep the values of each DATA symbol from its first bin on
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pending_gain_reg  <= {VAR_W{1'b0}};
      pending_slope_reg <= {VAR_W{1'b0}};
      slot_gain_reg[0]  <= {VAR_W{1'b0}};
      slot_gain_reg[1]  <= {VAR_W{1'b0}};
      slot_slope_reg[0] <= {VAR_W{1'b0}};
      slot_slope_reg[1] <= {VAR_W{1'b0}};
    end else begin
      if (pg_valid) begin
        pending_gain_reg  <= pg_gain_var;
        pending_slope_reg <= pg_slope_var;
      end
      if (s_valid && s_first && s_data) begin
        slot_gain_reg[s_parity]  <= pending_gain_reg;
        slot_slope_reg[s_parity] <= pending_slope_reg;
      end
    end
  end

  // Read the slot and take the subcarrier index from the pilots' centre
  always @(posedge clk) begin
    offset_k_reg <= {1'b0, term_k} - CENTRE;
    slope_var_pipe_reg[1] <= slot_slope_reg[term_parity];
    gain_var_pipe_reg[1] <= slot_gain_reg[term_parity];
    for (stage = 2; stage <= SQUARE_LAT + 1; stage = stage + 1) begin
      slope_var_pipe_reg[stage] <= slope_var_pipe_reg[stage-1];
    end
    for (stage = 2; stage <= SQUARE_LAT + PRODUCT_LAT + 1; stage = stage + 1) begin
      gain_var_pipe_reg[stage] <= gain_var_pipe_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      used_pipe_reg <= {(SQUARE_LAT + PRODUCT_LAT + 1) {1'b0}};
    end else begin
      used_pipe_reg <= {used_pipe_reg[SQUARE_LAT+PRODUCT_LAT:1], term_used};
    end
  end

  // Square the distance of k from the pilots' centre
  pvl_mult #(
      .A_W   (`PVL_K_W + 1),
      .B_W   (`PVL_K_W + 1),
      .SIGNED(1),
      .STAGES(SQUARE_LAT)
  ) u_square (
      .clk    (clk),
      .a      (offset_k_reg),
      .b      (offset_k_reg),
      .product(offset_square)
  );

  assign k_square = offset_square[SQUARE_W-1:0];

  // Scale the slope term by the squared index, in two halves of KO
  pvl_mult #(
      .A_W   (VAR_W - HALF_W),
      .B_W   (SQUARE_W),
      .SIGNED(0),
      .STAGES(PRODUCT_LAT)
  ) u_slope_high (
      .clk    (clk),
      .a      (slope_var_pipe_reg[SQUARE_LAT+1][VAR_W-1:HALF_W]),
      .b      (k_square),
      .product(slope_high_product)
  );

  pvl_mult #(
      .A_W   (HALF_W),
      .B_W   (SQUARE_W),
      .SIGNED(0),
      .STAGES(PRODUCT_LAT)
  ) u_slope_low (
      .clk    (clk),
      .a      (slope_var_pipe_reg[SQUARE_LAT+1][HALF_W-1:0]),
      .b      (k_square),
      .product(slope_low_product)
  );

  // Add the gain term in two halves, the carries one clock later
  // (KO k^2) >> 16 is the high half's product plus the low half's product
  // without its low 16 bits.
  always @(posedge clk) begin
    low_reg <= {2'b00, gain_var_pipe_reg[SQUARE_LAT+PRODUCT_LAT+1][HALF_W-1:0]} +
        {2'b00, slope_high_product[HALF_W-1:0]} + {2'b00, slope_low_product[2*HALF_W-1:HALF_W]};
    high_gain_reg <= gain_var_pipe_reg[SQUARE_LAT+PRODUCT_LAT+1][VAR_W-1:HALF_W];
    high_slope_reg <= slope_high_product[2*HALF_W-1:HALF_W];
    high_low_reg <= slope_low_product[HALF_W+SQUARE_W-1:2*HALF_W];
    used_reg <= used_pipe_reg[SQUARE_LAT+PRODUCT_LAT+1];
    if (used_reg) begin
      m_term <= {
        {3'd0, high_gain_reg} + {1'b0, high_slope_reg} + {15'd0, high_low_reg} +
            {15'd0, low_reg[HALF_W+1:HALF_W]},
        low_reg[HALF_W-1:0]
      };
    end else begin
      m_term <= 33'd0;
    end
  end

endmodule
