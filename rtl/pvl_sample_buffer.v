// Sample look-ahead buffer
`include "pvl_defs.vh"

module pvl_sample_buffer (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    input  wire                     s_valid,
    input  wire [`PVL_SAMPLE_W-1:0] s_sample,
    input  wire [ `PVL_INDEX_W-1:0] s_index,
    input  wire                     s_epoch,
    output reg                      m_valid,
    output reg  [`PVL_SAMPLE_W-1:0] m_sample,
    output reg  [ `PVL_INDEX_W-1:0] m_index,
    output reg                      m_epoch
);

  localparam DEPTH = 2048;
  localparam ADDR_W = 11;
  localparam FILL_W = 12;
  localparam WORD_W = `PVL_SAMPLE_W + 1;
  localparam INDEX_HIGH_W = `PVL_INDEX_W - ADDR_W;

  reg  [      ADDR_W-1:0] pointer_reg;
  reg  [      FILL_W-1:0] fill_reg;
  reg                     read_valid_reg;
  reg  [      ADDR_W-1:0] read_index_low_reg;
  reg  [INDEX_HIGH_W-1:0] read_index_high_reg;
  wire [      WORD_W-1:0] read_word;
  wire                    full;

  assign full = fill_reg[FILL_W-1];

  // Ring of samples and epochs
  // Read the word that this write replaces, which the RAM returns as old data.
  pvl_ram_stream #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ring (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(1'b0),
      .wr_en  (s_valid),
      .wr_addr(pointer_reg),
      .wr_data({s_epoch, s_sample}),
      .rd_en  (s_valid),
      .rd_addr(pointer_reg),
      .rd_data(read_word)
  );

  // Write pointer and fill count
  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg <= {ADDR_W{1'b0}};
      fill_reg    <= {FILL_W{1'b0}};
    end else begin
      if (s_valid) begin
        pointer_reg <= pointer_reg + 1'b1;
      end
      if (flush) begin
        fill_reg <= {{(FILL_W - 1) {1'b0}}, s_valid};
      end else if (s_valid && !full) begin
        fill_reg <= fill_reg + 1'b1;
      end
    end
  end

  // Read qualifier
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= s_valid && full && !flush;
    end
  end

  // Delayed index, the low bits are unchanged by the 2048 offset
  always @(posedge clk) begin
    if (s_valid) begin
      read_index_low_reg  <= s_index[ADDR_W-1:0];
      read_index_high_reg <= s_index[`PVL_INDEX_W-1:ADDR_W] - 1'b1;
    end
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= read_valid_reg && !flush;
    end
  end

  always @(posedge clk) begin
    if (read_valid_reg) begin
      m_sample <= read_word[`PVL_SAMPLE_W-1:0];
      m_index  <= {read_index_high_reg, read_index_low_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_epoch <= 1'b0;
    end else if (read_valid_reg) begin
      m_epoch <= read_word[`PVL_SAMPLE_W];
    end
  end

endmodule
