// Detection autocorrelation trigger test
`include "pvl_defs.vh"

module pvl_detect_autocorr (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         flush,
    // Shared buses of which this unit reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [`PVL_CFG_W-1:0] cfg_new,
    input  wire        [`PVL_CFG_W-1:0] cfg_old,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         cfg_epoch,
    input  wire                         s_valid,
    input  wire signed [           7:0] s_sample,
    input  wire                         s_epoch,
    output wire                         m_valid,
    output wire                         m_on,
    output wire                         m_off
);

  localparam integer LATENCY = 14;
  localparam integer LAG = 256;
  localparam integer ADDR_W = 8;
  localparam integer TAPS = 4;
  localparam integer FILL_W = 11;
  localparam integer PRODUCT_W = 15;
  localparam integer SUM_W = 24;
  localparam integer NORM_W = 16;
  localparam integer ENERGY_ZERO_BITS = 7;
  localparam [FILL_W-1:0] FILL_HALF = 11'd256;
  localparam [FILL_W-1:0] FILL_ONE = 11'd512;
  localparam [FILL_W-1:0] FILL_ONE_HALF = 11'd768;
  localparam [FILL_W-1:0] FILL_TWO = 11'd1024;

  integer k;

  // Stage valid and epoch pipeline
  reg [LATENCY:1] valid_reg;
  reg [10:1] epoch_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-1:1], s_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 10'd0;
    end else begin
      epoch_reg <= {epoch_reg[9:1], s_epoch};
    end
  end

  // Delay line of 256 samples with four taps
  // A word holds a sample with the samples 256, 512 and 768 before it, so
  // one read gives the samples 256, 512, 768 and 1024 back. The word of a
  // sample is written two clocks after its read, with the older fields taken
  // from that read. One macro line replaces a second line of flip-flops,
  // whose hold repair did not fit the layout.
  reg [ADDR_W-1:0] read_pointer_reg;
  reg [ADDR_W-1:0] write_pointer_reg;
  reg [FILL_W-1:0] fill_reg;
  reg [TAPS*8-1:0] word_reg;
  reg signed [7:0] x_reg[1:4];
  wire [TAPS*8-1:0] read_word;
  wire u_ok = (fill_reg >= FILL_HALF);
  wire y_ok = (fill_reg >= FILL_ONE);
  wire v_ok = (fill_reg >= FILL_ONE_HALF);
  wire z_ok = (fill_reg == FILL_TWO);
  wire signed [7:0] u_gated = u_ok ? word_reg[7:0] : 8'sd0;
  wire signed [7:0] y_gated = y_ok ? word_reg[15:8] : 8'sd0;
  wire signed [7:0] v_gated = v_ok ? word_reg[23:16] : 8'sd0;
  wire signed [7:0] z_gated = z_ok ? word_reg[31:24] : 8'sd0;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_pointer_reg  <= {ADDR_W{1'b0}};
      write_pointer_reg <= {ADDR_W{1'b0}};
      fill_reg          <= {FILL_W{1'b0}};
    end else begin
      if (s_valid) begin
        read_pointer_reg <= read_pointer_reg + 8'd1;
      end
      if (valid_reg[2]) begin
        write_pointer_reg <= write_pointer_reg + 8'd1;
        if (fill_reg != FILL_TWO) begin
          fill_reg <= fill_reg + 11'd1;
        end
      end
    end
  end

  pvl_ram_stream #(
      .DEPTH(LAG),
      .WIDTH(TAPS * 8)
  ) u_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(flush),
      .wr_en  (valid_reg[2]),
      .wr_addr(write_pointer_reg),
      .wr_data({v_gated, y_gated, u_gated, x_reg[2]}),
      .rd_en  (s_valid),
      .rd_addr(read_pointer_reg),
      .rd_data(read_word)
  );

  // Align the five samples of each step
  reg signed [7:0] u_reg[3:4];
  reg signed [7:0] y_reg[3:4];
  reg signed [7:0] v_reg[3:4];
  reg signed [7:0] z_reg[3:4];

  always @(posedge clk) begin
    x_reg[1] <= s_sample;
    for (k = 2; k <= 4; k = k + 1) begin
      x_reg[k] <= x_reg[k-1];
    end
    word_reg <= read_word;
    u_reg[3] <= u_gated;
    u_reg[4] <= u_reg[3];
    y_reg[3] <= y_gated;
    y_reg[4] <= y_reg[3];
    v_reg[3] <= v_gated;
    v_reg[4] <= v_reg[3];
    z_reg[3] <= z_gated;
    z_reg[4] <= z_reg[3];
  end

  // Products of the window ends
  reg signed [PRODUCT_W:0] cross_new_reg;
  reg signed [PRODUCT_W:0] cross_old_reg;
  reg signed [PRODUCT_W:0] half_new_reg;
  reg signed [PRODUCT_W:0] half_old_reg;
  reg signed [PRODUCT_W:0] energy_new_reg;
  reg signed [PRODUCT_W:0] energy_old_reg;

  always @(posedge clk) begin
    cross_new_reg  <= x_reg[4] * y_reg[4];
    cross_old_reg  <= y_reg[4] * z_reg[4];
    half_new_reg   <= x_reg[4] * u_reg[4];
    half_old_reg   <= y_reg[4] * v_reg[4];
    energy_new_reg <= x_reg[4] * x_reg[4];
    energy_old_reg <= z_reg[4] * z_reg[4];
  end

  // Update the window sums
  // The energy spans both windows, so it runs to nearly 2^24 and is kept
  // unsigned. Adding the sign-extended delta modulo 2^24 stays exact because
  // the true sum never leaves that range.
  reg signed [PRODUCT_W+1:0] cross_delta_reg;
  reg signed [PRODUCT_W+1:0] half_delta_reg;
  reg signed [PRODUCT_W+1:0] energy_delta_reg;
  reg signed [SUM_W-1:0] cross_sum_reg;
  reg signed [SUM_W-1:0] half_sum_reg;
  reg [SUM_W-1:0] energy_sum_reg;

  always @(posedge clk) begin
    cross_delta_reg  <= {cross_new_reg[PRODUCT_W], cross_new_reg} - {cross_old_reg[PRODUCT_W], cross_old_reg};
    half_delta_reg   <= {half_new_reg[PRODUCT_W], half_new_reg} - {half_old_reg[PRODUCT_W], half_old_reg};
    energy_delta_reg <= {energy_new_reg[PRODUCT_W], energy_new_reg} - {energy_old_reg[PRODUCT_W], energy_old_reg};
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cross_sum_reg  <= {SUM_W{1'b0}};
      half_sum_reg   <= {SUM_W{1'b0}};
      energy_sum_reg <= {SUM_W{1'b0}};
    end else if (valid_reg[6]) begin
      cross_sum_reg  <= cross_sum_reg + {{(SUM_W - PRODUCT_W - 2) {cross_delta_reg[PRODUCT_W+1]}}, cross_delta_reg};
      half_sum_reg   <= half_sum_reg + {{(SUM_W - PRODUCT_W - 2) {half_delta_reg[PRODUCT_W+1]}}, half_delta_reg};
      energy_sum_reg <= energy_sum_reg + {{(SUM_W - PRODUCT_W - 2) {energy_delta_reg[PRODUCT_W+1]}}, energy_delta_reg};
    end
  end

  // Find the normalizing shift
  reg [3:0] shift_reg;
  reg signed [SUM_W-1:0] cross_hold_reg;
  reg [SUM_W-1:0] energy_hold_reg;
  reg [3:0] shift_next;

  always @(*) begin
    shift_next = 4'd0;
    for (k = 15; k < SUM_W; k = k + 1) begin
      if (energy_sum_reg[k]) begin
        shift_next = k[3:0] - 4'd14;
      end
    end
  end

  always @(posedge clk) begin
    shift_reg       <= shift_next;
    cross_hold_reg  <= cross_sum_reg;
    energy_hold_reg <= energy_sum_reg;
  end

  // Gate on the half-lag correlation
  // A decaying offset correlates as well at lag 512 as the preamble does,
  // but only the preamble negates at lag 256.
  reg [13:8] gate_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_reg <= 6'd0;
    end else begin
      gate_reg[8] <= (half_sum_reg < (cross_sum_reg >>> 2));
      for (k = 9; k <= 13; k = k + 1) begin
        gate_reg[k] <= gate_reg[k-1];
      end
    end
  end

  // Normalize both sums
  wire signed [SUM_W-1:0] cross_shifted = cross_hold_reg >>> shift_reg;
  // The shift leaves the energy below 2^15 and the squares below 2^30, so the
  // bits above are known zero. The correlation is at most half the energy,
  // and the clamp only catches the rounding of the arithmetic shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] energy_shifted = energy_hold_reg >> shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  localparam signed [SUM_W-1:0] NORM_MAX = 16383;
  localparam signed [SUM_W-1:0] NORM_MIN = -16383;
  reg signed [NORM_W-1:0] cross_norm_reg;
  reg signed [NORM_W-1:0] energy_norm_reg;

  always @(posedge clk) begin
    if (cross_shifted > NORM_MAX) begin
      cross_norm_reg <= NORM_MAX[NORM_W-1:0];
    end else if (cross_shifted < NORM_MIN) begin
      cross_norm_reg <= NORM_MIN[NORM_W-1:0];
    end else begin
      cross_norm_reg <= cross_shifted[NORM_W-1:0];
    end
    energy_norm_reg <= {1'b0, energy_shifted[NORM_W-2:0]};
  end

  // Square both, two stages
  // The correlation square is taken two bits higher, which compares it with
  // the mean of the two window energies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*NORM_W-1:0] cross_square_full;
  wire [2*NORM_W-1:0] energy_square_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  NORM_W-1:0] cross_square;
  wire [  NORM_W-1:0] energy_square;

  pvl_mult #(
      .A_W   (NORM_W),
      .B_W   (NORM_W),
      .STAGES(2)
  ) u_cross_square (
      .clk    (clk),
      .a      (cross_norm_reg),
      .b      (cross_norm_reg),
      .product(cross_square_full)
  );

  pvl_mult #(
      .A_W   (NORM_W),
      .B_W   (NORM_W),
      .STAGES(2)
  ) u_energy_square (
      .clk    (clk),
      .a      (energy_norm_reg),
      .b      (energy_norm_reg),
      .product(energy_square_full)
  );

  assign cross_square  = cross_square_full[NORM_W+11:12];
  assign energy_square = energy_square_full[NORM_W+13:14];

  // Scale the energy by both levels
  wire stage_epoch = epoch_reg[10];
  reg [NORM_W-1:0] level_on_reg;
  reg [NORM_W-1:0] level_off_reg;

  always @(posedge clk) begin
    level_on_reg  <= (stage_epoch == cfg_epoch) ? cfg_new[`PVL_CFG_DET_THRESH] : cfg_old[`PVL_CFG_DET_THRESH];
    level_off_reg <= (stage_epoch == cfg_epoch) ? cfg_new[`PVL_CFG_DET_RELEASE] : cfg_old[`PVL_CFG_DET_RELEASE];
  end

  // Split the levels, not the energy square that both products share, which
  // keeps the load on the energy square low.
  wire [2*NORM_W-1:0] on_product;
  wire [2*NORM_W-1:0] off_product;
  reg [NORM_W-1:0] cross_square_hold_reg[12:13];
  reg [13:13] energy_zero_reg;
  reg energy_zero10_reg;
  reg energy_zero11_reg;
  reg energy_zero12_reg;

  pvl_mult #(
      .A_W   (NORM_W),
      .B_W   (NORM_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_on_product (
      .clk    (clk),
      .a      (energy_square),
      .b      (level_on_reg),
      .product(on_product)
  );

  pvl_mult #(
      .A_W   (NORM_W),
      .B_W   (NORM_W),
      .SIGNED(0),
      .STAGES(2)
  ) u_off_product (
      .clk    (clk),
      .a      (energy_square),
      .b      (level_off_reg),
      .product(off_product)
  );

  // Test the energy square for zero on its operand, which is below 128
  // exactly when the kept bits of the square are zero. This keeps the test
  // off the square's register, which already drives both products.
  always @(posedge clk) begin
    cross_square_hold_reg[12] <= cross_square;
    cross_square_hold_reg[13] <= cross_square_hold_reg[12];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      energy_zero10_reg   <= 1'b0;
      energy_zero11_reg   <= 1'b0;
      energy_zero12_reg   <= 1'b0;
      energy_zero_reg[13] <= 1'b0;
    end else begin
      energy_zero10_reg         <= (energy_norm_reg[NORM_W-1:ENERGY_ZERO_BITS] == {(NORM_W - ENERGY_ZERO_BITS) {1'b0}});
      energy_zero11_reg <= energy_zero10_reg;
      energy_zero12_reg <= energy_zero11_reg;
      energy_zero_reg[13] <= energy_zero12_reg;
    end
  end

  // Compare against the scaled energy
  wire [NORM_W-1:0] metric = cross_square_hold_reg[13];
  wire on_pass = (metric > on_product[2*NORM_W-1:NORM_W]) ||
      (metric == on_product[2*NORM_W-1:NORM_W] && on_product[NORM_W-1:0] == {NORM_W{1'b0}});
  wire off_fail = (metric < off_product[2*NORM_W-1:NORM_W]) ||
      (metric == off_product[2*NORM_W-1:NORM_W] && off_product[NORM_W-1:0] != {NORM_W{1'b0}});
  reg on_reg;
  reg off_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      on_reg  <= 1'b0;
      off_reg <= 1'b0;
    end else begin
      on_reg  <= gate_reg[13] && !energy_zero_reg[13] && on_pass;
      off_reg <= energy_zero_reg[13] || off_fail;
    end
  end

  assign m_valid = valid_reg[LATENCY];
  assign m_on    = on_reg;
  assign m_off   = off_reg;

endmodule
