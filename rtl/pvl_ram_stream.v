// Streaming RAM wrapper on double-width words
module pvl_ram_stream #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     restart,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  // A macro word holds the even and odd word of one pair. The macro is
  // read when a read starts a pair and written when a write ends one,
  // each at most every other clock, so both fit in one port. A write that
  // meets a read waits one clock in the pending register. Reads and writes
  // must each step through the addresses one by one. Both ports may start
  // anew after a restart. Its clock ignores the ports, so that the pending
  // pair drains before the new fetches.
  localparam ADDR_W = $clog2(DEPTH);
  localparam PAIRS = DEPTH / 2;
  localparam PAIR_W = ADDR_W - 1;
  localparam PAIR_DATA_W = 2 * WIDTH;
  localparam [1:0] OUT_HELD = 2'd0;
  localparam [1:0] OUT_LOWER = 2'd1;
  localparam [1:0] OUT_UPPER = 2'd2;

  wire              write;
  wire              read;
  wire [PAIR_W-1:0] wr_pair;
  wire [PAIR_W-1:0] rd_pair;
  wire              wr_odd;
  wire              rd_odd;

  // Ignore the accesses of a restart clock
  assign write   = wr_en && !restart;
  assign read    = rd_en && !restart;
  assign wr_pair = wr_addr[ADDR_W-1:1];
  assign rd_pair = rd_addr[ADDR_W-1:1];
  assign wr_odd  = wr_addr[0];
  assign rd_odd  = rd_addr[0];

  // Even word waiting for its partner
  reg              even_valid_reg;
  reg [PAIR_W-1:0] even_pair_reg;
  reg [ WIDTH-1:0] even_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      even_valid_reg <= 1'b0;
    end else if (write) begin
      even_valid_reg <= !wr_odd;
    end
  end

  always @(posedge clk) begin
    if (write && !wr_odd) begin
      even_pair_reg <= wr_pair;
      even_data_reg <= wr_data;
    end
  end

  // Fetch a pair for every even read and for an odd read of another pair
  reg                    held_valid_reg;
  reg  [     PAIR_W-1:0] held_pair_reg;
  wire                   fetch;
  wire                   complete;
  wire [PAIR_DATA_W-1:0] complete_data;

  assign fetch = read && (!rd_odd || !held_valid_reg || (held_pair_reg != rd_pair));
  assign complete = write && wr_odd;
  assign complete_data = {wr_data, even_data_reg};

  // Pending pair write
  reg                    pending_valid_reg;
  reg  [     PAIR_W-1:0] pending_pair_reg;
  reg  [PAIR_DATA_W-1:0] pending_data_reg;
  wire                   write_pending;
  wire                   write_complete;
  wire                   macro_write;
  wire [     PAIR_W-1:0] macro_write_pair;
  wire [PAIR_DATA_W-1:0] macro_write_data;

  assign write_pending = !fetch && pending_valid_reg;
  assign write_complete = !fetch && !pending_valid_reg && complete;
  assign macro_write = write_pending || write_complete;
  assign macro_write_pair = pending_valid_reg ? pending_pair_reg : wr_pair;
  assign macro_write_data = pending_valid_reg ? pending_data_reg : complete_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_reg <= 1'b0;
    end else if (complete && !write_complete) begin
      pending_valid_reg <= 1'b1;
    end else if (write_pending) begin
      pending_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_pair_reg <= {PAIR_W{1'b0}};
    end else if (complete && !write_complete) begin
      pending_pair_reg <= wr_pair;
    end
  end

  always @(posedge clk) begin
    if (complete && !write_complete) begin
      pending_data_reg <= complete_data;
    end
  end

  // Pair macro
  wire [PAIR_DATA_W-1:0] macro_rdata;

  pvl_ram_1p #(
      .DEPTH(PAIRS),
      .WIDTH(PAIR_DATA_W)
  ) u_pairs (
      .clk  (clk),
      .en   (fetch || macro_write),
      .we   (macro_write),
      .addr (fetch ? rd_pair : macro_write_pair),
      .wdata(macro_write_data),
      .rdata(macro_rdata)
  );

  // Forward the words written before the fetch but not yet in the macro
  reg              fetched_reg;
  reg              lower_forward_reg;
  reg  [WIDTH-1:0] lower_forward_data_reg;
  reg              upper_forward_reg;
  reg  [WIDTH-1:0] upper_forward_data_reg;
  reg              upper_late_reg;
  reg  [WIDTH-1:0] upper_late_data_reg;
  wire             even_hit;
  wire             pending_hit;

  assign even_hit    = even_valid_reg && (even_pair_reg == rd_pair);
  assign pending_hit = pending_valid_reg && (pending_pair_reg == rd_pair);

  always @(posedge clk) begin
    if (!rst_n) begin
      fetched_reg <= 1'b0;
    end else begin
      fetched_reg <= fetch;
    end
  end

  always @(posedge clk) begin
    if (fetch) begin
      lower_forward_reg      <= even_hit || pending_hit;
      lower_forward_data_reg <= even_hit ? even_data_reg : pending_data_reg[WIDTH-1:0];
      upper_forward_reg      <= pending_hit;
      upper_forward_data_reg <= pending_data_reg[PAIR_DATA_W-1:WIDTH];
      upper_late_reg         <= complete && (wr_pair == rd_pair);
      upper_late_data_reg    <= wr_data;
    end
  end

  // Pair as it was at the fetch, and its odd word with the same-clock write
  wire [WIDTH-1:0] fetched_lower;
  wire [WIDTH-1:0] fetched_upper;
  wire [WIDTH-1:0] fetched_upper_latest;

  assign fetched_lower = lower_forward_reg ? lower_forward_data_reg : macro_rdata[WIDTH-1:0];
  assign fetched_upper = upper_forward_reg ? upper_forward_data_reg
      : macro_rdata[PAIR_DATA_W-1:WIDTH];
  assign fetched_upper_latest = upper_late_reg ? upper_late_data_reg : fetched_upper;

  // Odd word of the held pair, kept up to date by later writes
  reg  [WIDTH-1:0] held_upper_reg;
  wire [WIDTH-1:0] held_upper;

  assign held_upper = fetched_reg ? fetched_upper_latest : held_upper_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
    end else if (fetch) begin
      held_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fetch) begin
      held_pair_reg <= rd_pair;
    end
    if (complete && held_valid_reg && (wr_pair == held_pair_reg)) begin
      held_upper_reg <= wr_data;
    end else if (fetched_reg) begin
      held_upper_reg <= fetched_upper_latest;
    end
  end

  // Read data, from the macro in the clock after a fetch and held after it
  reg [      1:0] out_select_reg;
  reg [WIDTH-1:0] out_reg;
  reg [WIDTH-1:0] read_word;

  always @(*) begin
    case (out_select_reg)
      OUT_LOWER: read_word = fetched_lower;
      OUT_UPPER: read_word = fetched_upper;
      default:   read_word = out_reg;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_select_reg <= OUT_HELD;
    end else if (fetch) begin
      out_select_reg <= rd_odd ? OUT_UPPER : OUT_LOWER;
    end else begin
      out_select_reg <= OUT_HELD;
    end
  end

  always @(posedge clk) begin
    if (read && !fetch) begin
      out_reg <= held_upper;
    end else begin
      out_reg <= read_word;
    end
  end

  assign rd_data = read_word;

endmodule
