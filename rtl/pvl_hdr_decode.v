// Header soft combining and check
`include "pvl_defs.vh"

module pvl_hdr_decode #(
    parameter SUM_W = 11
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    input  wire                     s_abort,
    input  wire                     s_valid,
    input  wire [   `PVL_LLR_W-1:0] s_llr,
    input  wire [              5:0] s_index,
    input  wire                     s_last,
    output wire                     m_done,
    output wire                     m_ok,
    output wire                     m_crc_error,
    output wire                     m_field_error,
    output wire [`PVL_HDR_BITS-1:0] m_bits
);

  localparam integer NUM_BITS = `PVL_HDR_BITS;
  localparam integer LLR_W = `PVL_LLR_W;
  localparam [15:0] CRC_POLY = 16'h1021;
  localparam [15:0] CRC_INIT = 16'hFFFF;
  localparam [3:0] MAX_MOD = 4'd10;
  localparam [10:0] MAX_NSYM = `PVL_MAX_DATA_SYMBOLS;
  localparam integer PN_W = 9;
  localparam [PN_W-1:0] PN_SEED = `PVL_HDR_SCRAMBLE_SEED;

  // Header fields
  localparam integer VER_MSB = 63;
  localparam integer VER_LSB = 60;
  localparam integer MOD_MSB = 59;
  localparam integer MOD_LSB = 56;
  localparam integer NSYM_MSB = 53;
  localparam integer NSYM_LSB = 43;
  localparam integer CRC_MSB = 15;
  localparam integer CRC_LSB = 0;
  localparam integer PROTECTED_LSB = 16;

  function [15:0] crc16_ccitt;
    input [NUM_BITS-PROTECTED_LSB-1:0] data;
    integer bit_index;
    reg [15:0] crc;
    reg feedback;
    begin
      crc = CRC_INIT;
      for (bit_index = NUM_BITS - PROTECTED_LSB - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        feedback = crc[15] ^ data[bit_index];
        crc = {crc[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'h0000);
      end
      crc16_ccitt = crc;
    end
  endfunction

  reg [PN_W-1:0] pn_reg;
  reg abort_reg;
  reg in_valid_reg;
  reg in_last_reg;
  reg [LLR_W-1:0] in_llr_reg;
  reg [5:0] in_index_reg;
  reg [SUM_W-1:0] sum_reg[0:NUM_BITS-1];
  reg decide_reg;
  reg check_reg;
  reg [NUM_BITS-1:0] bits_reg;
  reg done_reg;
  reg ok_reg;
  reg crc_error_reg;
  reg field_error_reg;
  reg [NUM_BITS-1:0] out_bits_reg;

  wire [SUM_W-1:0] llr_extended = {{(SUM_W - LLR_W) {in_llr_reg[LLR_W-1]}}, in_llr_reg};

  // Clear the control at once and the 64 sums a clock later, which also drops
  // the LLR still in the input register.
  wire clear = !rst_n || flush || s_abort;
  wire clear_sums = !rst_n || flush || abort_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_reg <= 1'b0;
    end else begin
      abort_reg <= s_abort;
    end
  end

  // Step the scrambling sequence once per header LLR
  wire scramble_bit = pn_reg[PN_W-1];

  always @(posedge clk) begin
    if (clear || (s_valid && s_last)) begin
      pn_reg <= PN_SEED;
    end else if (s_valid) begin
      pn_reg <= {pn_reg[PN_W-2:0], pn_reg[PN_W-1] ^ pn_reg[4]};
    end
  end

  // Register the descrambled input beat
  always @(posedge clk) begin
    if (clear) begin
      in_valid_reg <= 1'b0;
      in_last_reg  <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
      in_last_reg  <= s_valid && s_last;
    end
  end

  always @(posedge clk) begin
    in_llr_reg   <= scramble_bit ? -s_llr : s_llr;
    in_index_reg <= s_index;
  end

  // Accumulate the copies of each bit
  wire [NUM_BITS-1:0] index_hit = {{(NUM_BITS - 1) {1'b0}}, in_valid_reg} << in_index_reg;

  genvar g;
  generate
    for (g = 0; g < NUM_BITS; g = g + 1) begin : g_sum
      always @(posedge clk) begin
        if (clear_sums) begin
          sum_reg[g] <= {SUM_W{1'b0}};
        end else if (decide_reg) begin
          sum_reg[g] <= index_hit[g] ? llr_extended : {SUM_W{1'b0}};
        end else if (index_hit[g]) begin
          sum_reg[g] <= sum_reg[g] + llr_extended;
        end
      end
    end
  endgenerate

  // Decide on the sign of each sum
  always @(posedge clk) begin
    if (clear) begin
      decide_reg <= 1'b0;
      check_reg  <= 1'b0;
    end else begin
      decide_reg <= in_last_reg;
      check_reg  <= decide_reg;
    end
  end

  integer i;
  always @(posedge clk) begin
    if (decide_reg) begin
      for (i = 0; i < NUM_BITS; i = i + 1) begin
        bits_reg[NUM_BITS-1-i] <= sum_reg[i][SUM_W-1];
      end
    end
  end

  // Check the CRC and the fields
  wire [15:0] crc_value = crc16_ccitt(bits_reg[NUM_BITS-1:PROTECTED_LSB]);
  wire crc_pass = crc_value == bits_reg[CRC_MSB:CRC_LSB];
  wire version_pass = bits_reg[VER_MSB:VER_LSB] == `PVL_HDR_VERSION;
  wire mod_pass = bits_reg[MOD_MSB:MOD_LSB] <= MAX_MOD;
  wire nsym_pass = (bits_reg[NSYM_MSB:NSYM_LSB] != 11'd0) && (bits_reg[NSYM_MSB:NSYM_LSB] <= MAX_NSYM);
  wire fields_pass = version_pass && mod_pass && nsym_pass;

  always @(posedge clk) begin
    if (clear) begin
      done_reg        <= 1'b0;
      ok_reg          <= 1'b0;
      crc_error_reg   <= 1'b0;
      field_error_reg <= 1'b0;
    end else begin
      done_reg        <= check_reg;
      ok_reg          <= check_reg && crc_pass && fields_pass;
      crc_error_reg   <= check_reg && !crc_pass;
      field_error_reg <= check_reg && crc_pass && !fields_pass;
    end
  end

  always @(posedge clk) begin
    if (check_reg) begin
      out_bits_reg <= bits_reg;
    end
  end

  assign m_done        = done_reg;
  assign m_ok          = ok_reg;
  assign m_crc_error   = crc_error_reg;
  assign m_field_error = field_error_reg;
  assign m_bits        = out_bits_reg;

endmodule
