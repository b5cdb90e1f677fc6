// FFT delay-feedback butterfly stage
module pvl_fft_stage #(
    parameter HALF   = 256,
    parameter IN_W   = 16,
    parameter OUT_W  = 18,
    parameter SCALE  = 0,
    parameter ROTATE = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             s_valid,
    input  wire [      8:0] s_pos,
    input  wire [ IN_W-1:0] s_re,
    input  wire [ IN_W-1:0] s_im,
    output reg              m_valid,
    output reg  [      8:0] m_pos,
    output reg  [OUT_W-1:0] m_re,
    output reg  [OUT_W-1:0] m_im
);

  localparam HALF_W = (HALF > 1) ? $clog2(HALF) : 1;
  localparam SPAN_BIT = $clog2(HALF);
  localparam EXT_W = OUT_W + 1;
  localparam LINE_W = 2 * OUT_W;
  localparam USE_RAM = (HALF >= 128);
  localparam [8:0] HALF_POS = HALF[8:0];

  // Butterfly
  wire [LINE_W-1:0] line_out;
  wire [ EXT_W-1:0] held_re;
  wire [ EXT_W-1:0] held_im;
  wire [ EXT_W-1:0] in_re;
  wire [ EXT_W-1:0] in_im;
  // Full-precision stages drop the guard bit, which the value bounds make a sign copy
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ EXT_W-1:0] sum_re;
  wire [ EXT_W-1:0] sum_im;
  wire [ EXT_W-1:0] diff_re;
  wire [ EXT_W-1:0] diff_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ OUT_W-1:0] sum_out_re;
  wire [ OUT_W-1:0] sum_out_im;
  wire [ OUT_W-1:0] diff_out_re;
  wire [ OUT_W-1:0] diff_out_im;
  wire              upper;
  wire [LINE_W-1:0] line_in;

  assign upper   = s_pos[SPAN_BIT];
  assign held_re = {line_out[LINE_W-1], line_out[LINE_W-1:OUT_W]};
  assign held_im = {line_out[OUT_W-1], line_out[OUT_W-1:0]};
  assign in_re   = {{(EXT_W - IN_W) {s_re[IN_W-1]}}, s_re};
  assign in_im   = {{(EXT_W - IN_W) {s_im[IN_W-1]}}, s_im};

  // Multiply the input by -j in the last quarter of the span
  // Both orders are added and the turn picks one after the adders, because
  // the position bit drives every bit of the butterfly and would start the
  // carry chains late.
  generate
    if (ROTATE != 0) begin : g_turn
      wire             turn;
      wire [EXT_W-1:0] turned_sum_re;
      wire [EXT_W-1:0] turned_diff_re;
      wire [EXT_W-1:0] turned_sum_im;
      wire [EXT_W-1:0] turned_diff_im;

      assign turn           = s_pos[SPAN_BIT+1];
      assign turned_sum_re  = held_re + in_im;
      assign turned_diff_re = held_re - in_im;
      assign turned_sum_im  = held_im - in_re;
      assign turned_diff_im = held_im + in_re;
      assign sum_re         = turn ? turned_sum_re : held_re + in_re;
      assign diff_re        = turn ? turned_diff_re : held_re - in_re;
      assign sum_im         = turn ? turned_sum_im : held_im + in_im;
      assign diff_im        = turn ? turned_diff_im : held_im - in_im;
    end else begin : g_no_turn
      assign sum_re  = held_re + in_re;
      assign diff_re = held_re - in_re;
      assign sum_im  = held_im + in_im;
      assign diff_im = held_im - in_im;
    end
  endgenerate

  // Halve with rounding on scaled stages
  generate
    if (SCALE != 0) begin : g_scale
      // Bit 0 is shifted out by the halving
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EXT_W-1:0] sum_round_re;
      wire [EXT_W-1:0] sum_round_im;
      wire [EXT_W-1:0] diff_round_re;
      wire [EXT_W-1:0] diff_round_im;
      /* verilator lint_on UNUSEDSIGNAL */

      assign sum_round_re  = sum_re + {{(EXT_W - 1) {1'b0}}, 1'b1};
      assign sum_round_im  = sum_im + {{(EXT_W - 1) {1'b0}}, 1'b1};
      assign diff_round_re = diff_re + {{(EXT_W - 1) {1'b0}}, 1'b1};
      assign diff_round_im = diff_im + {{(EXT_W - 1) {1'b0}}, 1'b1};
      assign sum_out_re    = sum_round_re[OUT_W:1];
      assign sum_out_im    = sum_round_im[OUT_W:1];
      assign diff_out_re   = diff_round_re[OUT_W:1];
      assign diff_out_im   = diff_round_im[OUT_W:1];
    end else begin : g_full
      assign sum_out_re  = sum_re[OUT_W-1:0];
      assign sum_out_im  = sum_im[OUT_W-1:0];
      assign diff_out_re = diff_re[OUT_W-1:0];
      assign diff_out_im = diff_im[OUT_W-1:0];
    end
  endgenerate

  assign line_in = upper ? {diff_out_re, diff_out_im} : {in_re[OUT_W-1:0], in_im[OUT_W-1:0]};

  // Stage output
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_pos <= 9'd0;
    end else if (s_valid) begin
      m_pos <= s_pos - HALF_POS;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      m_re <= upper ? sum_out_re : line_out[LINE_W-1:OUT_W];
      m_im <= upper ? sum_out_im : line_out[OUT_W-1:0];
    end
  end

  // Delay line
  generate
    if (USE_RAM) begin : g_ram
      reg               write_reg;
      reg  [HALF_W-1:0] write_addr_reg;
      reg  [LINE_W-1:0] write_data_reg;
      reg               read_reg;
      reg  [LINE_W-1:0] held_reg;
      wire [HALF_W-1:0] read_addr;
      wire [LINE_W-1:0] read_data;

      // Fetch the entry of the next position ahead of its input
      assign read_addr = s_pos[HALF_W-1:0] + {{(HALF_W - 1) {1'b0}}, 1'b1};

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          write_reg <= 1'b0;
          read_reg  <= 1'b0;
        end else begin
          write_reg <= s_valid;
          read_reg  <= s_valid;
        end
      end

      always @(posedge clk) begin
        write_addr_reg <= s_pos[HALF_W-1:0];
        write_data_reg <= line_in;
        if (read_reg) begin
          held_reg <= read_data;
        end
      end

      pvl_ram_stream #(
          .DEPTH(HALF),
          .WIDTH(LINE_W)
      ) u_line (
          .clk    (clk),
          .rst_n  (rst_n),
          .restart(flush),
          .wr_en  (write_reg),
          .wr_addr(write_addr_reg),
          .wr_data(write_data_reg),
          .rd_en  (s_valid),
          .rd_addr(read_addr),
          .rd_data(read_data)
      );

      assign line_out = held_reg;
    end else begin : g_flops
      reg [LINE_W-1:0] line_reg[0:HALF-1];
      integer i;

      always @(posedge clk) begin
        if (s_valid) begin
          line_reg[0] <= line_in;
          for (i = 1; i < HALF; i = i + 1) begin
            line_reg[i] <= line_reg[i-1];
          end
        end
      end

      assign line_out = line_reg[HALF-1];
    end
  endgenerate

endmodule
