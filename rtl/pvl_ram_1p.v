// One-port RAM wrapper
module pvl_ram_1p #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_LIMIT_BITS);

  // Macro shapes
  localparam NARROW_WIDTH = 16;
  localparam USE_NARROW = (WIDTH <= NARROW_WIDTH);
  localparam TILE_DEPTH = USE_NARROW ? 512 : 256;
  localparam TILE_WIDTH = USE_NARROW ? 8 : 32;
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam FULL_ADDR_W = TILE_ADDR_W + ROW_W;
  localparam PADDED_WIDTH = COLUMNS * TILE_WIDTH;

  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] memory    [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          memory[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= memory[addr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      wire [ FULL_ADDR_W-1:0] addr_full;
      wire [       ROW_W-1:0] row;
      wire [PADDED_WIDTH-1:0] wdata_padded;
      wire [PADDED_WIDTH-1:0] row_data     [0:(1<<ROW_W)-1];
      reg  [       ROW_W-1:0] read_row_reg;

      // Split the address into tile row and word
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
        assign addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_exact
        assign addr_full = addr;
      end
      assign row = addr_full[FULL_ADDR_W-1:TILE_ADDR_W];

      // Pad the last column with zeros
      if (PADDED_WIDTH > WIDTH) begin : g_data_pad
        assign wdata_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_data_exact
        assign wdata_padded = wdata;
      end

      // Remember the row being read
      always @(posedge clk) begin
        if (en && !we) begin
          read_row_reg <= row;
        end
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_enable;

        assign row_enable = en && (row == r);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          if (USE_NARROW) begin : g_narrow
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(addr_full[TILE_ADDR_W-1:0]),
                .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_wide
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(addr_full[TILE_ADDR_W-1:0]),
                .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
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
      assign rdata = selected[WIDTH-1:0];
    end
  endgenerate

endmodule
