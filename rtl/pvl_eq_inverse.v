// Equalizer inverse SNR
`include "pvl_defs.vh"

module pvl_eq_inverse #(
    parameter ACO_BUILD = 0,
    parameter LATENCY   = 48,
    parameter AT_OUTPUT = 30
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [        15:0] s_noise,
    input  wire                s_mmse_en,
    input  wire [         2:0] s_smooth,
    // Subcarrier index, one clock after the bin
    input  wire [`PVL_K_W-1:0] bin_k,
    input  wire [        15:0] recip,
    input  wire [         4:0] recip_shift,
    input  wire [         4:0] scale,
    input  wire [        35:0] clip_term,
    input  wire [        25:0] interp_term,
    input  wire [        32:0] track_term,
    input  wire                invert_valid,
    output wire [        15:0] snr
);

  localparam RECIP_LAT = `PVL_RECIP_LAT;

  // Stage timing, in clocks after the bin arrives
  localparam AT_NOISE = 5;
  localparam AT_ALIGN = AT_OUTPUT + 2;
  localparam AT_SUM = AT_ALIGN + 1;
  localparam AT_NORMAL = AT_SUM + 2;
  localparam AT_INVERT = AT_NORMAL + 2;
  localparam AT_FLOAT = AT_INVERT + RECIP_LAT;
  localparam SNR_DELAY = LATENCY - 1 - AT_FLOAT;
  localparam INVERSE_W = 36;
  localparam HALF_W = INVERSE_W / 2;
  localparam TERM_W = 26;
  localparam TRACK_W = 33;

  // Estimation term
  reg        [                15:0] noise_reg;
  reg                               mmse_reg;
  reg        [                 2:0] smooth_reg;
  reg        [                15:0] noise_d2_reg;
  reg        [                15:0] noise_d3_reg;
  reg        [                15:0] noise_d4_reg;
  reg        [                15:0] window_recip_reg;
  reg        [                16:0] noise_total_reg;
  reg        [                16:0] noise_pipe_reg    [AT_NOISE+1:AT_OUTPUT];

  // Inverse SNR
  reg signed [                 6:0] align_shift_reg   [AT_OUTPUT+1:AT_ALIGN];
  reg        [       INVERSE_W-1:0] aligned_reg;
  reg        [          HALF_W-1:0] sum_high_a_reg;
  reg        [          HALF_W-1:0] sum_high_b_reg;
  reg        [          HALF_W+1:0] sum_low_reg;
  reg        [   TERM_W-HALF_W-1:0] sum_high_c_reg;
  reg        [  TRACK_W-HALF_W-1:0] sum_high_d_reg;
  reg        [       INVERSE_W-1:0] inverse_snr_reg;
  reg        [       INVERSE_W-1:0] inverse_hold_reg;
  reg        [                 3:0] trim_reg;
  reg        [                 3:0] trim_hold_reg;
  reg        [                23:0] inverse_trim_reg;
  reg        [AT_FLOAT:AT_NORMAL+1] infinite_pipe_reg;
  reg        [                 3:0] trim_pipe_reg     [AT_INVERT+1:AT_FLOAT];
  reg        [                15:0] snr_pipe_reg      [       0:SNR_DELAY-1];

  // The pipeline has a fixed timing, so the valid and tag outputs of the
  // reciprocal are not used.
  // verilator lint_off UNUSEDSIGNAL
  wire                              snr_recip_valid;
  wire                              snr_recip_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire       [                15:0] snr_recip;
  wire       [                 4:0] snr_shift;
  // The rounding keeps the product from bit 15 up.
  // verilator lint_off UNUSEDSIGNAL
  wire       [                31:0] window_product;
  // verilator lint_on UNUSEDSIGNAL
  wire       [                32:0] noise_product;
  integer                           stage;

  // Add the estimation error of a window of c subcarriers
  function [15:0] window_recip;
    input [3:0] count;
    begin
      case (count)
        4'd1: window_recip = 16'd32768;
        4'd2: window_recip = 16'd16384;
        4'd3: window_recip = 16'd10923;
        4'd4: window_recip = 16'd8192;
        4'd5: window_recip = 16'd6554;
        4'd6: window_recip = 16'd5461;
        4'd7: window_recip = 16'd4681;
        4'd8: window_recip = 16'd4096;
        4'd9: window_recip = 16'd3641;
        4'd10: window_recip = 16'd3277;
        4'd11: window_recip = 16'd2979;
        4'd12: window_recip = 16'd2731;
        4'd13: window_recip = 16'd2521;
        4'd14: window_recip = 16'd2341;
        4'd15: window_recip = 16'd2185;
        default: window_recip = 16'd0;
      endcase
    end
  endfunction

  function [3:0] window_count;
    input [`PVL_K_W-1:0] k;
    input [2:0] half_width;
    reg [`PVL_K_W-1:0] index;
    reg [`PVL_K_W-1:0] above;
    reg [3:0] below_count;
    reg [3:0] above_count;
    begin
      if (ACO_BUILD != 0) begin
        index = {1'b0, k[`PVL_K_W-1:1]};
        above = 9'd255 - index;
      end else begin
        index = k - 1'b1;
        above = 9'd510 - index;
      end
      below_count  = (index < {6'd0, half_width}) ? index[3:0] : {1'b0, half_width};
      above_count  = (above < {6'd0, half_width}) ? above[3:0] : {1'b0, half_width};
      window_count = below_count + above_count + 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    noise_reg <= s_noise;
  end

  always @(posedge clk) begin
    mmse_reg <= s_mmse_en;
    smooth_reg <= s_smooth;
    window_recip_reg <= mmse_reg ? window_recip(window_count(bin_k, smooth_reg)) : 16'd0;
    noise_d2_reg <= noise_reg;
    noise_d3_reg <= noise_d2_reg;
    noise_d4_reg <= noise_d3_reg;
    noise_total_reg  <= {1'b0, noise_d4_reg} + {1'b0, window_product[31:16]} + {16'd0, window_product[15]};
    noise_pipe_reg[AT_NOISE+1] <= noise_total_reg;
    for (stage = AT_NOISE + 2; stage <= AT_OUTPUT; stage = stage + 1) begin
      noise_pipe_reg[stage] <= noise_pipe_reg[stage-1];
    end
  end

  pvl_mult #(
      .A_W   (16),
      .B_W   (16),
      .SIGNED(0),
      .STAGES(2)
  ) u_window (
      .clk    (clk),
      .a      (noise_d2_reg),
      .b      (window_recip_reg),
      .product(window_product)
  );

  // Divide the noise by the channel power, in 2^-30 units
  pvl_mult #(
      .A_W   (17),
      .B_W   (16),
      .SIGNED(0),
      .STAGES(2)
  ) u_noise_power (
      .clk    (clk),
      .a      (noise_pipe_reg[AT_OUTPUT]),
      .b      (recip),
      .product(noise_product)
  );

  always @(posedge clk) begin
    align_shift_reg[AT_OUTPUT+1] <= $signed(
        {1'b0, scale, 1'b0}
    ) - $signed(
        {2'b00, recip_shift}
    ) + 7'sd12;
    for (stage = AT_OUTPUT + 2; stage <= AT_ALIGN; stage = stage + 1) begin
      align_shift_reg[stage] <= align_shift_reg[stage-1];
    end
    aligned_reg <= align36(noise_product, align_shift_reg[AT_ALIGN]);
  end

  function [INVERSE_W-1:0] align36;
    input [32:0] value;
    input signed [6:0] shift;
    reg [INVERSE_W+21:0] wide;
    begin
      if (shift < 0) begin
        align36 = {{(INVERSE_W - 33) {1'b0}}, value >> (-shift)};
      end else begin
        wide = {{(INVERSE_W - 11) {1'b0}}, value} << shift;
        if (wide[INVERSE_W+21:INVERSE_W] != 22'd0) align36 = {INVERSE_W{1'b1}};
        else align36 = wide[INVERSE_W-1:0];
      end
    end
  endfunction

  // Add the clip, interpolation and tracking terms in two halves, the carries one clock later
  always @(posedge clk) begin
    sum_low_reg <= {2'b00, aligned_reg[HALF_W-1:0]} + {2'b00, clip_term[HALF_W-1:0]} +
        {2'b00, interp_term[HALF_W-1:0]} + {2'b00, track_term[HALF_W-1:0]};
    sum_high_a_reg <= aligned_reg[INVERSE_W-1:HALF_W];
    sum_high_b_reg <= clip_term[INVERSE_W-1:HALF_W];
    sum_high_c_reg <= interp_term[TERM_W-1:HALF_W];
    sum_high_d_reg <= track_term[TRACK_W-1:HALF_W];
    inverse_snr_reg <= add_high(
        sum_high_a_reg, sum_high_b_reg, sum_high_c_reg, sum_high_d_reg, sum_low_reg
    );
  end

  function [INVERSE_W-1:0] add_high;
    input [HALF_W-1:0] high_a;
    input [HALF_W-1:0] high_b;
    input [TERM_W-HALF_W-1:0] high_c;
    input [TRACK_W-HALF_W-1:0] high_d;
    input [HALF_W+1:0] low;
    reg [HALF_W+1:0] high;
    begin
      high = {2'b00, high_a} + {2'b00, high_b} + {{(HALF_W + 2 - TERM_W + HALF_W) {1'b0}}, high_c} +
          {{(HALF_W + 2 - TRACK_W + HALF_W) {1'b0}}, high_d} +
          {{HALF_W{1'b0}}, low[HALF_W+1:HALF_W]};
      if (high[HALF_W+1:HALF_W] != 2'b00) add_high = {INVERSE_W{1'b1}};
      else add_high = {high[HALF_W-1:0], low[HALF_W-1:0]};
    end
  endfunction

  // Normalize the inverse SNR to 24 bits
  function [3:0] trim_of;
    input [INVERSE_W-1:0] value;
    integer position;
    begin
      trim_of = 4'd0;
      for (position = 24; position < INVERSE_W; position = position + 1) begin
        if (value[position]) trim_of = position[3:0] + 4'd9;
      end
    end
  endfunction

  always @(posedge clk) begin
    inverse_hold_reg <= inverse_snr_reg;
    trim_reg <= trim_of(inverse_snr_reg);
    infinite_pipe_reg[AT_NORMAL+1] <= inverse_snr_reg == {INVERSE_W{1'b0}};
    trim_hold_reg <= trim_reg;
    inverse_trim_reg <= trim_inverse(inverse_hold_reg, trim_reg);
    for (stage = AT_NORMAL + 2; stage <= AT_FLOAT; stage = stage + 1) begin
      infinite_pipe_reg[stage] <= infinite_pipe_reg[stage-1];
    end
    trim_pipe_reg[AT_INVERT+1] <= trim_hold_reg;
    for (stage = AT_INVERT + 2; stage <= AT_FLOAT; stage = stage + 1) begin
      trim_pipe_reg[stage] <= trim_pipe_reg[stage-1];
    end
  end

  // The trim leaves nothing above bit 23.
  // verilator lint_off UNUSEDSIGNAL
  function [23:0] trim_inverse;
    input [INVERSE_W-1:0] value;
    input [3:0] trim;
    reg [INVERSE_W-1:0] shifted;
    begin
      shifted = value >> trim;
      trim_inverse = (value == {INVERSE_W{1'b0}}) ? 24'd1 : shifted[23:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  pvl_recip #(
      .TAG_W(1)
  ) u_recip_snr (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(invert_valid),
      .s_value(inverse_trim_reg),
      .s_tag  (1'b0),
      .m_valid(snr_recip_valid),
      .m_recip(snr_recip),
      .m_shift(snr_shift),
      .m_tag  (snr_recip_tag)
  );

  // Pack the effective SNR as an unsigned float
  // Bit 14 of the reciprocal is the leading one, and the rounded fraction stays below 2^12.
  // verilator lint_off UNUSEDSIGNAL
  function [15:0] snr_float;
    input [15:0] recip_value;
    input [4:0] recip_shift_value;
    input [3:0] trim;
    reg [14:0] fraction;
    reg signed [7:0] exponent;
    begin
      fraction = ({1'b0, recip_value[13:0]} + 15'd4) >> 3;
      if (recip_value[15] || fraction[11]) begin
        exponent = 8'sd38 - $signed({3'b000, recip_shift_value}) - $signed({4'b0000, trim});
        fraction = 15'd0;
      end else begin
        exponent = 8'sd37 - $signed({3'b000, recip_shift_value}) - $signed({4'b0000, trim});
      end
      if (exponent > 8'sd31) snr_float = 16'hFFFF;
      else snr_float = {exponent[4:0], fraction[10:0]};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    snr_pipe_reg[0] <= infinite_pipe_reg[AT_FLOAT] ? 16'hFFFF : snr_float(
        snr_recip, snr_shift, trim_pipe_reg[AT_FLOAT]
    );
    for (stage = 1; stage < SNR_DELAY; stage = stage + 1) begin
      snr_pipe_reg[stage] <= snr_pipe_reg[stage-1];
    end
  end

  assign snr = snr_pipe_reg[SNR_DELAY-1];

endmodule
