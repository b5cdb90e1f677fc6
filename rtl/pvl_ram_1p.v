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

  // Macro shapes, with the placed footprint of each including its halo
  localparam integer SHAPES = 6;
  localparam integer SHAPE_256X32 = 0;
  localparam integer SHAPE_256X34 = 1;
  localparam integer SHAPE_512X8 = 2;
  localparam integer SHAPE_256X64 = 3;
  localparam integer SHAPE_128X64 = 4;
  localparam integer SHAPE_64X25 = 5;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        SHAPE_512X8:  shape_depth = 512;
        SHAPE_128X64: shape_depth = 128;
        SHAPE_64X25:  shape_depth = 64;
        SHAPE_256X32: shape_depth = 256;
        default:      shape_depth = 256;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        SHAPE_256X34: shape_width = 34;
        SHAPE_512X8:  shape_width = 8;
        SHAPE_256X64: shape_width = 64;
        SHAPE_128X64: shape_width = 64;
        SHAPE_64X25:  shape_width = 25;
        default:      shape_width = 32;
      endcase
    end
  endfunction

  function integer shape_footprint;
    input integer shape;
    begin
      case (shape)
        SHAPE_256X34: shape_footprint = 595;
        SHAPE_512X8:  shape_footprint = 376;
        SHAPE_256X64: shape_footprint = 953;
        SHAPE_128X64: shape_footprint = 530;
        SHAPE_64X25:  shape_footprint = 171;
        default:      shape_footprint = 569;
      endcase
    end
  endfunction

  function integer tiling_footprint;
    input integer shape;
    begin
      tiling_footprint = ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((WIDTH + shape_width(shape) - 1) / shape_width(shape)) * shape_footprint(shape);
    end
  endfunction

  // Pick the shape whose tiling takes the least placed area
  function integer best_shape;
    input integer unused;
    integer shape;
    begin
      best_shape = 0;
      for (shape = 1; shape < SHAPES; shape = shape + 1) begin
        if (tiling_footprint(shape) < tiling_footprint(best_shape)) begin
          best_shape = shape;
        end
      end
    end
  endfunction

  localparam SHAPE = best_shape(0);
  localparam TILE_DEPTH = shape_depth(SHAPE);
  localparam TILE_WIDTH = shape_width(SHAPE);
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
      wire [ TILE_ADDR_W-1:0] word;
      wire [PADDED_WIDTH-1:0] wdata_padded;
      wire [PADDED_WIDTH-1:0] row_data     [0:(1<<ROW_W)-1];
      reg  [       ROW_W-1:0] read_row_reg;

      // Split the address into tile row and word
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
        assign addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_exact
        assign addr_full = addr;
      end
      assign row  = addr_full[FULL_ADDR_W-1:TILE_ADDR_W];
      assign word = addr_full[TILE_ADDR_W-1:0];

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
          wire [TILE_WIDTH-1:0] tile_wdata;
          wire [TILE_WIDTH-1:0] tile_rdata;

          assign tile_wdata = wdata_padded[c*TILE_WIDTH+:TILE_WIDTH];
          assign row_data[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

          if (SHAPE == SHAPE_256X34) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (SHAPE == SHAPE_512X8) begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (SHAPE == SHAPE_256X64) begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (SHAPE == SHAPE_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (SHAPE == SHAPE_64X25) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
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
