// Loading-table banks
`include "pvl_defs.vh"

module pvl_demapper_table (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         window_bank,
    input  wire                         tbl_wr,
    input  wire                         tbl_rd,
    input  wire [`PVL_TABLE_ADDR_W-1:0] tbl_addr,
    input  wire [                 31:0] tbl_wdata,
    output wire [                 31:0] tbl_rdata,
    input  wire                         read_request,
    input  wire                         read_bank,
    input  wire [`PVL_TABLE_ADDR_W-1:0] read_addr,
    output wire                         read_grant,
    output wire [                 31:0] read_data
);

  localparam BANKS = 2;

  // Arbitrate each bank, window first
  wire window_access;
  wire [BANKS-1:0] bank_enable;
  wire [BANKS-1:0] bank_write;
  wire [`PVL_TABLE_ADDR_W-1:0] bank_addr[0:BANKS-1];
  wire [31:0] bank_rdata[0:BANKS-1];

  assign window_access = tbl_wr || tbl_rd;
  assign read_grant    = read_request && !(window_access && (window_bank == read_bank));

  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      wire window_hit;

      assign window_hit     = window_access && (window_bank == g[0]);
      assign bank_enable[g] = window_hit || (read_grant && (read_bank == g[0]));
      assign bank_write[g]  = window_hit && tbl_wr;
      assign bank_addr[g]   = window_hit ? tbl_addr : read_addr;

      pvl_ram_1p #(
          .DEPTH(`PVL_TABLE_WORDS),
          .WIDTH(32)
      ) u_ram (
          .clk  (clk),
          .en   (bank_enable[g]),
          .we   (bank_write[g]),
          .addr (bank_addr[g]),
          .wdata(tbl_wdata),
          .rdata(bank_rdata[g])
      );
    end
  endgenerate

  // Steer the read data
  reg window_bank_reg;
  reg read_bank_reg;
  reg [31:0] read_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_bank_reg <= 1'b0;
      read_bank_reg   <= 1'b0;
    end else begin
      if (tbl_rd) begin
        window_bank_reg <= window_bank;
      end
      if (read_grant) begin
        read_bank_reg <= read_bank;
      end
    end
  end

  always @(posedge clk) begin
    read_data_reg <= bank_rdata[read_bank_reg];
  end

  assign tbl_rdata = bank_rdata[window_bank_reg];
  assign read_data = read_data_reg;

endmodule
