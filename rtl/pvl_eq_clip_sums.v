// Clip unit frame sums
`include "pvl_defs.vh"

module pvl_eq_clip_sums #(
    parameter ACO_BUILD = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire                   s_valid,
    input  wire [   `PVL_K_W-1:0] s_k,
    input  wire [ `PVL_BIN_W-1:0] s_h_re,
    input  wire [ `PVL_BIN_W-1:0] s_h_im,
    input  wire [           15:0] s_noise,
    input  wire                   s_last,
    // Only the type and the epoch of the bin's tag are used.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`PVL_STAG_W-1:0] s_tag,
    // verilator lint_on UNUSEDSIGNAL
    output wire [           40:0] m_power_sum,
    output wire [           34:0] m_band_sum,
    output wire [           24:0] m_noise_sum,
    output wire                   m_done,
    output wire                   m_epoch
);

  localparam [8:0] LOW_BAND_K = (ACO_BUILD != 0) ? 9'd15 : 9'd8;

  // Take the active bins of the HEADER
  wire header_bin = s_valid && s_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER &&
      s_k != 9'd0 && (ACO_BUILD == 0 || s_k[0]);
  reg [`PVL_BIN_W-1:0] h_re_reg;
  reg [`PVL_BIN_W-1:0] h_im_reg;
  wire [31:0] square_re;
  wire [31:0] square_im;
  reg [3:1] bin_pipe_reg;
  reg [3:1] first_pipe_reg;
  reg [3:1] low_band_pipe_reg;
  reg [6:1] last_pipe_reg;
  reg [15:0] noise_pipe_reg[1:3];
  reg header_started_reg;
  reg header_epoch_reg;

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_square_re (
      .clk    (clk),
      .a      (h_re_reg),
      .b      (h_re_reg),
      .product(square_re)
  );

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(1),
      .STAGES(2)
  ) u_square_im (
      .clk    (clk),
      .a      (h_im_reg),
      .b      (h_im_reg),
      .product(square_im)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      bin_pipe_reg       <= 3'b000;
      last_pipe_reg      <= 6'd0;
      header_started_reg <= 1'b0;
    end else begin
      bin_pipe_reg  <= {bin_pipe_reg[2:1], header_bin};
      last_pipe_reg <= {last_pipe_reg[5:1], header_bin && s_last};
      if (header_bin) header_started_reg <= !s_last;
    end
  end

  always @(posedge clk) begin
    h_re_reg          <= s_h_re;
    h_im_reg          <= s_h_im;
    first_pipe_reg    <= {first_pipe_reg[2:1], header_bin && !header_started_reg};
    low_band_pipe_reg <= {low_band_pipe_reg[2:1], s_k <= LOW_BAND_K};
    noise_pipe_reg[1] <= s_noise;
    noise_pipe_reg[2] <= noise_pipe_reg[1];
    noise_pipe_reg[3] <= noise_pipe_reg[2];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      header_epoch_reg <= 1'b0;
    end else if (header_bin && s_last) begin
      header_epoch_reg <= s_tag[`PVL_STAG_EPOCH];
    end
  end

  // Add each sum in two halves, the carry one clock later
  reg [19:0] power_low_reg;
  reg [1:0] power_carry_reg;
  reg [20:0] power_high_reg;
  reg [19:0] band_low_reg;
  reg [1:0] band_carry_reg;
  reg [14:0] band_high_reg;
  reg [15:0] noise_low_reg;
  reg noise_carry_reg;
  reg [8:0] noise_high_reg;
  wire band_bin = low_band_pipe_reg[3];
  wire first_bin = first_pipe_reg[3];
  wire [21:0] power_low_sum = {2'b00, first_bin ? 20'd0 : power_low_reg} + {2'b00, square_re[19:0]} +
      {2'b00, square_im[19:0]};
  wire [21:0] band_low_sum = {2'b00, first_bin ? 20'd0 : band_low_reg} + {2'b00, square_re[19:0]} +
      {2'b00, square_im[19:0]};
  wire [16:0] noise_low_sum = {1'b0, first_bin ? 16'd0 : noise_low_reg} + {1'b0, noise_pipe_reg[3]};

  always @(posedge clk) begin
    if (bin_pipe_reg[3]) begin
      power_low_reg <= power_low_sum[19:0];
      power_carry_reg <= power_low_sum[21:20];
      power_high_reg  <= (first_bin ? 21'd0 : power_high_reg) + {9'd0, square_re[31:20]} +
          {9'd0, square_im[31:20]} + {19'd0, first_bin ? 2'b00 : power_carry_reg};
      noise_low_reg <= noise_low_sum[15:0];
      noise_carry_reg <= noise_low_sum[16];
      noise_high_reg  <= (first_bin ? 9'd0 : noise_high_reg) + {8'd0, first_bin ? 1'b0 : noise_carry_reg};
      if (band_bin) begin
        band_low_reg <= band_low_sum[19:0];
        band_carry_reg <= band_low_sum[21:20];
        band_high_reg  <= (first_bin ? 15'd0 : band_high_reg) + {3'd0, square_re[31:20]} +
            {3'd0, square_im[31:20]} + {13'd0, first_bin ? 2'b00 : band_carry_reg};
      end else begin
        band_carry_reg <= 2'b00;
        band_high_reg  <= band_high_reg + {13'd0, band_carry_reg};
      end
    end else begin
      power_carry_reg <= 2'b00;
      power_high_reg  <= power_high_reg + {19'd0, power_carry_reg};
      band_carry_reg  <= 2'b00;
      band_high_reg   <= band_high_reg + {13'd0, band_carry_reg};
      noise_carry_reg <= 1'b0;
      noise_high_reg  <= noise_high_reg + {8'd0, noise_carry_reg};
    end
  end

  assign m_power_sum = {power_high_reg, power_low_reg};
  assign m_band_sum  = {band_high_reg, band_low_reg};
  assign m_noise_sum = {noise_high_reg, noise_low_reg};
  assign m_done      = last_pipe_reg[6];
  assign m_epoch     = header_epoch_reg;


endmodule
