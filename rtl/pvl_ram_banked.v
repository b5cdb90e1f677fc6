// Even and odd bank RAM wrapper
module pvl_ram_banked #(
    parameter DEPTH = 512,
    parameter WIDTH = 32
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

  // Even words sit in one one-port bank and odd words in the other. A read
  // takes its bank for the clock, and a write that meets a read of its own
  // bank waits in the pending register until that bank is free. Neither
  // port may take one bank in two clocks in a row. The waiting write then
  // reaches its bank in the next clock, in which no read can ask for it, so
  // the wrapper reads like pvl_ram_1r1w without forwarding and never loses
  // a write. The checker watches for a lost write.
  localparam ADDR_W = $clog2(DEPTH);
  localparam ROW_W = ADDR_W - 1;
  localparam BANK_DEPTH = DEPTH / 2;

  wire             rd_bank;
  wire             wr_bank;
  wire [ROW_W-1:0] rd_row;
  wire [ROW_W-1:0] wr_row;

  assign rd_bank = rd_addr[0];
  assign wr_bank = wr_addr[0];
  assign rd_row  = rd_addr[ADDR_W-1:1];
  assign wr_row  = wr_addr[ADDR_W-1:1];

  // Pending write
  reg               pending_valid_reg;
  reg  [ADDR_W-1:0] pending_addr_reg;
  reg  [ WIDTH-1:0] pending_data_reg;
  wire              pending_bank;
  wire              drain;
  wire              direct;
  wire              defer;

  // Watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire              write_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pending_bank = pending_addr_reg[0];
  assign drain = pending_valid_reg && !(rd_en && (rd_bank == pending_bank));
  assign direct = wr_en && !(rd_en && (rd_bank == wr_bank)) && !(drain && (pending_bank == wr_bank));
  assign defer = wr_en && !direct;
  assign write_lost = defer && pending_valid_reg && !drain && (pending_addr_reg != wr_addr);

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_reg <= 1'b0;
    end else if (defer) begin
      pending_valid_reg <= 1'b1;
    end else if (drain) begin
      pending_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_addr_reg <= {ADDR_W{1'b0}};
    end else if (defer) begin
      pending_addr_reg <= wr_addr;
    end
  end

  always @(posedge clk) begin
    if (defer) begin
      pending_data_reg <= wr_data;
    end
  end

  // Banks
  wire [WIDTH-1:0] bank_rdata[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire bank_read;
      wire bank_pending_write;
      wire bank_direct_write;

      assign bank_read          = rd_en && (rd_bank == b);
      assign bank_pending_write = drain && (pending_bank == b);
      assign bank_direct_write  = direct && (wr_bank == b);

      pvl_ram_1p #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WIDTH)
      ) u_bank (
          .clk  (clk),
          .en   (bank_read || bank_pending_write || bank_direct_write),
          .we   (bank_pending_write || bank_direct_write),
          .addr (bank_read ? rd_row : (bank_pending_write ? pending_addr_reg[ADDR_W-1:1] : wr_row)),
          .wdata(bank_pending_write ? pending_data_reg : wr_data),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // Read data
  reg read_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_bank_reg <= 1'b0;
    end else if (rd_en) begin
      read_bank_reg <= rd_bank;
    end
  end

  assign rd_data = bank_rdata[read_bank_reg];

endmodule
