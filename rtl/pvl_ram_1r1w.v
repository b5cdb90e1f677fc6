// One-read one-write RAM wrapper
module pvl_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_LIMIT_BITS);

  // Register file tiles
  localparam TILE_DEPTH = 128;
  localparam TILE_WIDTH = 64;
  localparam TILE_ADDR_W = 7;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam FULL_ADDR_W = TILE_ADDR_W + ROW_W;
  localparam PADDED_WIDTH = COLUMNS * TILE_WIDTH;

  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] memory      [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          memory[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= memory[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macro
      wire [ FULL_ADDR_W-1:0] wr_addr_full;
      wire [ FULL_ADDR_W-1:0] rd_addr_full;
      wire [       ROW_W-1:0] wr_row;
      wire [       ROW_W-1:0] rd_row;
      wire [PADDED_WIDTH-1:0] wr_data_padded;
      wire [PADDED_WIDTH-1:0] row_data       [0:(1<<ROW_W)-1];
      reg  [       ROW_W-1:0] read_row_reg;

      // Split the addresses into tile row and word
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
        assign wr_addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      end else begin : g_addr_exact
        assign wr_addr_full = wr_addr;
        assign rd_addr_full = rd_addr;
      end
      assign wr_row = wr_addr_full[FULL_ADDR_W-1:TILE_ADDR_W];
      assign rd_row = rd_addr_full[FULL_ADDR_W-1:TILE_ADDR_W];

      // Pad the last column with zeros
      if (PADDED_WIDTH > WIDTH) begin : g_data_pad
        assign wr_data_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_data};
      end else begin : g_data_exact
        assign wr_data_padded = wr_data;
      end

      // Remember the row being read
      always @(posedge clk) begin
        if (rd_en) begin
          read_row_reg <= rd_row;
        end
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_write;
        wire row_read;

        assign row_write = wr_en && (wr_row == r);
        assign row_read  = rd_en && (rd_row == r);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (wr_addr_full[TILE_ADDR_W-1:0]),
              .wdata_in (wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
              .rdata_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // Rows past the last tile read as zero
      for (r = ROWS; r < (1 << ROW_W); r = r + 1) begin : g_unused_row
        assign row_data[r] = {PADDED_WIDTH{1'b0}};
      end

      // Select the row read in the previous clock
      // The pad bits of the last column are written as zero and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PADDED_WIDTH-1:0] selected;
      /* verilator lint_on UNUSEDSIGNAL */
      assign selected = row_data[read_row_reg];
      assign rd_data  = selected[WIDTH-1:0];
    end
  endgenerate

endmodule
