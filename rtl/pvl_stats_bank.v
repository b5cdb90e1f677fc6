// Statistics banks
`include "pvl_defs.vh"

module pvl_stats_bank (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire                s_acc_valid,
    input  wire                s_acc_bank,
    input  wire [`PVL_K_W-1:0] s_acc_k,
    input  wire [        37:0] s_acc_energy,
    input  wire                s_snr_valid,
    input  wire                s_snr_bank,
    input  wire [`PVL_K_W-1:0] s_snr_k,
    input  wire [        15:0] s_snr_value,
    input  wire                s_rd_valid,
    input  wire                s_rd_bank,
    input  wire [`PVL_K_W-1:0] s_rd_k,
    output wire                m_rd_touched,
    output wire [        28:0] m_rd_sum,
    output wire [        15:0] m_rd_snr,
    input  wire [         1:0] scrub_request,
    output wire [         1:0] scrub_done
);

  localparam integer NUM_BANKS = 2;
  localparam integer DEPTH = 512;
  localparam integer K_W = `PVL_K_W;
  localparam integer SUM_W = 29;
  localparam integer ENERGY_W = 38;
  localparam integer MANT_W = 23;
  localparam integer POS_W = 6;
  localparam [POS_W-1:0] MANT_TOP = 6'd22;
  localparam integer WORD_W = SUM_W + 1;
  localparam integer SNR_W = 16;
  localparam integer TOUCHED = SUM_W;
  localparam [K_W-1:0] LAST_ADDRESS = 9'd511;

  // Accumulation pipeline: read, register, add, write
  reg                 a1_valid_reg;
  reg                 a1_bank_reg;
  reg  [     K_W-1:0] a1_k_reg;
  reg  [ENERGY_W-1:0] a1_energy_reg;
  reg                 a2_valid_reg;
  reg                 a2_bank_reg;
  reg  [     K_W-1:0] a2_k_reg;
  reg  [   SUM_W-1:0] a2_energy_reg;
  reg  [   SUM_W-1:0] a2_word_reg;
  reg                 a3_valid_reg;
  reg                 a3_bank_reg;
  reg  [     K_W-1:0] a3_k_reg;
  reg  [  WORD_W-1:0] a3_word_reg;
  reg                 w1_valid_reg;
  reg                 w1_bank_reg;
  reg  [     K_W-1:0] w1_k_reg;
  reg  [   SUM_W-1:0] w1_word_reg;
  reg                 w2_valid_reg;
  reg                 w2_bank_reg;
  reg  [     K_W-1:0] w2_k_reg;
  reg  [   SUM_W-1:0] w2_word_reg;

  // Report read pipeline
  reg                 r1_valid_reg;
  reg                 r1_bank_reg;
  reg  [  WORD_W-1:0] r2_word_reg;
  reg  [   SNR_W-1:0] r2_snr_reg;

  wire [  WORD_W-1:0] word_rd_data       [0:NUM_BANKS-1];
  wire [   SNR_W-1:0] snr_rd_data        [0:NUM_BANKS-1];
  reg  [     K_W-1:0] scrub_address_reg  [0:NUM_BANKS-1];
  reg  [         1:0] scrub_finished_reg;
  reg  [         1:0] scrub_done_reg;
  wire [         1:0] scrub_write;

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      wire acc_read = s_acc_valid && s_acc_bank == b;
      wire report_read = s_rd_valid && s_rd_bank == b;
      wire acc_write = a3_valid_reg && a3_bank_reg == b;
      wire snr_write = s_snr_valid && s_snr_bank == b;

      // Hold the scrub while an update to this bank is in flight
      wire bank_in_flight = (a1_valid_reg && a1_bank_reg == b) || (a2_valid_reg && a2_bank_reg == b) || acc_write ||
          snr_write;
      assign scrub_write[b] = scrub_request[b] && !scrub_finished_reg[b] && !bank_in_flight;

      pvl_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) u_word_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (acc_write || scrub_write[b]),
          .wr_addr(acc_write ? a3_k_reg : scrub_address_reg[b]),
          .wr_data(acc_write ? a3_word_reg : {WORD_W{1'b0}}),
          .rd_en  (acc_read || report_read),
          .rd_addr(acc_read ? s_acc_k : s_rd_k),
          .rd_data(word_rd_data[b])
      );

      // The report reads the other bank while this one collects or is
      // scrubbed, so the SNR words need only one port
      pvl_ram_1p #(
          .DEPTH(DEPTH),
          .WIDTH(SNR_W)
      ) u_snr_ram (
          .clk  (clk),
          .en   (snr_write || scrub_write[b] || report_read),
          .we   (snr_write || scrub_write[b]),
          .addr (snr_write ? s_snr_k : (scrub_write[b] ? scrub_address_reg[b] : s_rd_k)),
          .wdata(snr_write ? s_snr_value : {SNR_W{1'b0}}),
          .rdata(snr_rd_data[b])
      );

      // Scrub one word a clock
      always @(posedge clk) begin
        if (!rst_n) begin
          scrub_address_reg[b]  <= {K_W{1'b0}};
          scrub_finished_reg[b] <= 1'b0;
          scrub_done_reg[b]     <= 1'b0;
        end else begin
          scrub_done_reg[b] <= scrub_write[b] && scrub_address_reg[b] == LAST_ADDRESS;
          if (!scrub_request[b]) begin
            scrub_address_reg[b]  <= {K_W{1'b0}};
            scrub_finished_reg[b] <= 1'b0;
          end else if (scrub_write[b]) begin
            scrub_address_reg[b] <= scrub_address_reg[b] + 1'b1;
            if (scrub_address_reg[b] == LAST_ADDRESS) begin
              scrub_finished_reg[b] <= 1'b1;
            end
          end
        end
      end
    end
  endgenerate

  // Forward the newest update of the same word
  reg [SUM_W-1:0] a2_old_word;
  always @(*) begin
    if (a3_valid_reg && a3_bank_reg == a2_bank_reg && a3_k_reg == a2_k_reg) begin
      a2_old_word = a3_word_reg[SUM_W-1:0];
    end else if (w1_valid_reg && w1_bank_reg == a2_bank_reg && w1_k_reg == a2_k_reg) begin
      a2_old_word = w1_word_reg;
    end else if (w2_valid_reg && w2_bank_reg == a2_bank_reg && w2_k_reg == a2_k_reg) begin
      a2_old_word = w2_word_reg;
    end else begin
      a2_old_word = a2_word_reg;
    end
  end

  // Turn the energy into a float
  function [POS_W-1:0] leading_one;
    input [ENERGY_W-1:0] value;
    integer i;
    begin
      leading_one = {POS_W{1'b0}};
      for (i = 0; i < ENERGY_W; i = i + 1) begin
        if (value[i]) leading_one = i[POS_W-1:0];
      end
    end
  endfunction

  function [SUM_W-1:0] float_of;
    input [ENERGY_W-1:0] value;
    reg [POS_W-1:0] position;
    reg [POS_W-1:0] shift;
    // Only the mantissa bits of the shifted energy are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [ENERGY_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      position = leading_one(value);
      shift = (position > MANT_TOP) ? position - MANT_TOP : {POS_W{1'b0}};
      shifted = value >> shift;
      float_of = {shift[SUM_W-MANT_W-1:0], shifted[MANT_W-1:0]};
    end
  endfunction

  // Add the float energy
  wire [SUM_W-1:0] a2_sum;

  pvl_stats_fadd u_add (
      .s_a  (a2_old_word),
      .s_b  (a2_energy_reg),
      .m_sum(a2_sum)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      a1_valid_reg <= 1'b0;
      a2_valid_reg <= 1'b0;
      a3_valid_reg <= 1'b0;
      w1_valid_reg <= 1'b0;
      w2_valid_reg <= 1'b0;
      r1_valid_reg <= 1'b0;
    end else begin
      a1_valid_reg <= s_acc_valid;
      a2_valid_reg <= a1_valid_reg;
      a3_valid_reg <= a2_valid_reg;
      w1_valid_reg <= a3_valid_reg;
      w2_valid_reg <= w1_valid_reg;
      r1_valid_reg <= s_rd_valid;
    end
  end

  // Carry the bank and address of each update and read
  always @(posedge clk) begin
    if (!rst_n) begin
      a1_bank_reg <= 1'b0;
      a1_k_reg    <= {K_W{1'b0}};
      a2_bank_reg <= 1'b0;
      a2_k_reg    <= {K_W{1'b0}};
      a3_bank_reg <= 1'b0;
      a3_k_reg    <= {K_W{1'b0}};
      w1_bank_reg <= 1'b0;
      w1_k_reg    <= {K_W{1'b0}};
      w2_bank_reg <= 1'b0;
      w2_k_reg    <= {K_W{1'b0}};
      r1_bank_reg <= 1'b0;
    end else begin
      a1_bank_reg <= s_acc_bank;
      a1_k_reg    <= s_acc_k;
      a2_bank_reg <= a1_bank_reg;
      a2_k_reg    <= a1_k_reg;
      a3_bank_reg <= a2_bank_reg;
      a3_k_reg    <= a2_k_reg;
      w1_bank_reg <= a3_bank_reg;
      w1_k_reg    <= a3_k_reg;
      w2_bank_reg <= w1_bank_reg;
      w2_k_reg    <= w1_k_reg;
      r1_bank_reg <= s_rd_bank;
    end
  end

  always @(posedge clk) begin
    a1_energy_reg <= s_acc_energy;
    a2_energy_reg <= float_of(a1_energy_reg);
    a2_word_reg   <= word_rd_data[a1_bank_reg][SUM_W-1:0];
    a3_word_reg   <= {1'b1, a2_sum};
    w1_word_reg   <= a3_word_reg[SUM_W-1:0];
    w2_word_reg   <= w1_word_reg;
    if (r1_valid_reg) begin
      r2_word_reg <= word_rd_data[r1_bank_reg];
      r2_snr_reg  <= snr_rd_data[r1_bank_reg];
    end
  end

  assign m_rd_touched = r2_word_reg[TOUCHED];
  assign m_rd_sum     = r2_word_reg[SUM_W-1:0];
  assign m_rd_snr     = r2_snr_reg;
  assign scrub_done   = scrub_done_reg;

endmodule
