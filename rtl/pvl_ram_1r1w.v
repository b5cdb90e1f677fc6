// One-read one-write RAM wrapper
module pvl_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter FLOP_LIMIT_BITS = 4096
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_LIMIT_BITS);

  // Accesses of each one-port copy, watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] copy_read;
  wire [1:0] copy_write;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] memory      [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      assign copy_read  = 2'b00;
      assign copy_write = 2'b00;

      // The flip-flop form has no copy table to reset
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_rst_n = rst_n;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (wr_en) begin
          memory[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= memory[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_copies
      // Keep two one-port copies and a table of the copy that holds each
      // word. The read goes to the copy named by the table and the write to
      // the other one, so no macro is read and written in the same clock, and
      // a read of the word being written returns the old word.
      reg              live_reg      [0:DEPTH-1];
      reg              read_copy;
      wire             write_copy;
      reg              read_copy_reg;
      wire [WIDTH-1:0] copy_rdata    [      0:1];

      // Choose the copies
      always @(*) begin
        read_copy = 1'b0;
        if (live_reg[rd_addr]) begin
          read_copy = 1'b1;
        end
      end

      assign write_copy = !read_copy;

      // Record the copy of each write
      // Reset points every word at copy 0, so the table is never unknown.
      integer word;

      always @(posedge clk) begin
        if (!rst_n) begin
          for (word = 0; word < DEPTH; word = word + 1) begin
            live_reg[word] <= 1'b0;
          end
        end else if (wr_en) begin
          live_reg[wr_addr] <= write_copy;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          read_copy_reg <= read_copy;
        end
      end

      genvar c;
      for (c = 0; c < 2; c = c + 1) begin : g_copy
        assign copy_read[c]  = rd_en && (read_copy == c);
        assign copy_write[c] = wr_en && (write_copy == c);

        pvl_ram_1p #(
            .DEPTH(DEPTH),
            .WIDTH(WIDTH)
        ) u_copy (
            .clk  (clk),
            .en   (copy_read[c] || copy_write[c]),
            .we   (copy_write[c]),
            .addr (copy_write[c] ? wr_addr : rd_addr),
            .wdata(wr_data),
            .rdata(copy_rdata[c])
        );
      end

      assign rd_data = copy_rdata[read_copy_reg];
    end
  endgenerate

endmodule
