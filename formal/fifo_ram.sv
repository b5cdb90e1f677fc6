// FIFO order proof harness
module pvl_fifo_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       flush,
    input wire       s_valid,
    input wire [1:0] s_data,
    input wire       m_ready
);

  localparam DEPTH = 4;
  localparam WIDTH = 2;
  localparam [WIDTH-1:0] MARK_A = 2'd1;
  localparam [WIDTH-1:0] MARK_B = 2'd2;

  wire             s_ready;
  wire             m_valid;
  wire [WIDTH-1:0] m_data;
  wire [      2:0] level;

  pvl_sync_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (level)
  );

  // Start in reset
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  wire push = s_valid && s_ready && rst_n && !flush;
  // A word taken in the flush clock is a transfer, so it is judged too
  wire pop = m_valid && m_ready && rst_n;

  // Track the two marked words
  reg a_in_reg = 1'b0;
  reg b_in_reg = 1'b0;
  reg a_out_reg = 1'b0;
  reg b_out_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      a_in_reg  <= 1'b0;
      b_in_reg  <= 1'b0;
      a_out_reg <= 1'b0;
      b_out_reg <= 1'b0;
    end else begin
      if (push && s_data == MARK_A) a_in_reg <= 1'b1;
      if (push && s_data == MARK_B) b_in_reg <= 1'b1;
      if (pop && m_data == MARK_A) a_out_reg <= 1'b1;
      if (pop && m_data == MARK_B) b_out_reg <= 1'b1;
    end
  end

  // Write each mark once, A before B
  always @(*) begin
    if (push && s_data == MARK_A) assume (!a_in_reg);
    if (push && s_data == MARK_B) assume (a_in_reg && !b_in_reg);
    if (push) assume (s_data != 2'd3);
  end

  // Read each mark once, after it was written, A before B
  always @(*) begin
    if (started_reg && rst_n) begin
      if (pop && m_data == MARK_A) assert (a_in_reg && !a_out_reg);
      if (pop && m_data == MARK_B) assert (b_in_reg && !b_out_reg && a_out_reg);
      if (level == 0) assert (a_in_reg == a_out_reg && b_in_reg == b_out_reg);
    end
  end

  // Hold a presented word until it is taken
  reg             held_reg = 1'b0;
  reg [WIDTH-1:0] held_data_reg;

  always @(posedge clk) begin
    held_reg      <= rst_n && !flush && m_valid && !m_ready;
    held_data_reg <= m_data;
  end

  always @(*) begin
    if (started_reg && rst_n && !flush && held_reg) assert (m_valid && m_data == held_data_reg);
  end

endmodule

// Stream RAM order proof harness
module pvl_ram_stream_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       restart,
    input wire       wr_en,
    input wire [2:0] wr_addr,
    input wire [1:0] wr_data,
    input wire       rd_en,
    input wire [2:0] rd_addr
);

  localparam DEPTH = 8;
  localparam WIDTH = 2;

  wire [WIDTH-1:0] rd_data;

  pvl_ram_stream #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(restart),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Start in reset, then run
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Keep the macro port to one access a clock and the pending pair free
  always @(*) begin
    if (started_reg && rst_n) begin
      assert (!(u_dut.fetch && u_dut.macro_write));
      assert (!(u_dut.complete && u_dut.fetch && u_dut.pending_valid_reg));
    end
  end

  // Step each port through the words one by one, from any start after reset
  // or a restart
  reg             wr_seen_reg = 1'b0;
  reg             rd_seen_reg = 1'b0;
  reg [      2:0] wr_next_reg;
  reg [      2:0] rd_next_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      wr_seen_reg <= 1'b0;
      rd_seen_reg <= 1'b0;
    end else begin
      if (wr_en) begin
        wr_seen_reg <= 1'b1;
        wr_next_reg <= wr_addr + 3'd1;
      end
      if (rd_en) begin
        rd_seen_reg <= 1'b1;
        rd_next_reg <= rd_addr + 3'd1;
      end
    end
  end

  always @(*) begin
    if (rst_n && !restart && wr_en && wr_seen_reg) assume (wr_addr == wr_next_reg);
    if (rst_n && !restart && rd_en && rd_seen_reg) assume (rd_addr == rd_next_reg);
  end

  // Watch one word at any address
  pvl_ram_watch_formal #(
      .ADDR_W(3),
      .WIDTH (WIDTH)
  ) u_watch (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(restart),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

endmodule

// Banked RAM order proof harness
module pvl_ram_banked_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       wr_en,
    input wire [2:0] wr_addr,
    input wire [1:0] wr_data,
    input wire       rd_en,
    input wire [2:0] rd_addr
);

  localparam DEPTH = 8;
  localparam WIDTH = 2;

  wire [WIDTH-1:0] rd_data;

  pvl_ram_banked #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Start in reset, then run
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Keep each port off the bank it took in the clock before
  reg wr_last_reg = 1'b0;
  reg rd_last_reg = 1'b0;
  reg wr_last_bank_reg;
  reg rd_last_bank_reg;

  always @(posedge clk) begin
    wr_last_reg      <= rst_n && wr_en;
    rd_last_reg      <= rst_n && rd_en;
    wr_last_bank_reg <= wr_addr[0];
    rd_last_bank_reg <= rd_addr[0];
  end

  always @(*) begin
    if (rst_n && wr_en && wr_last_reg) assume (wr_addr[0] != wr_last_bank_reg);
    if (rst_n && rd_en && rd_last_reg) assume (rd_addr[0] != rd_last_bank_reg);
  end

  // Never lose a waiting write
  always @(*) begin
    if (started_reg && rst_n) assert (!u_dut.write_lost);
  end

  // Watch one word at any address
  pvl_ram_watch_formal #(
      .ADDR_W(3),
      .WIDTH (WIDTH)
  ) u_watch (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(1'b0),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

endmodule

// One-read one-write RAM order proof harness, two-copy form
module pvl_ram_1r1w_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       wr_en,
    input wire [1:0] wr_addr,
    input wire [1:0] wr_data,
    input wire       rd_en,
    input wire [1:0] rd_addr
);

  localparam DEPTH = 4;
  localparam WIDTH = 2;

  wire [WIDTH-1:0] rd_data;

  pvl_ram_1r1w #(
      .DEPTH          (DEPTH),
      .WIDTH          (WIDTH),
      .FLOP_LIMIT_BITS(0)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Start in reset, then run
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Watch one word at any address
  pvl_ram_watch_formal #(
      .ADDR_W(2),
      .WIDTH (WIDTH)
  ) u_watch (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(1'b0),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Never read and write one copy in the same clock
  always @(*) begin
    assert (!(u_dut.copy_read[0] && u_dut.copy_write[0]));
    assert (!(u_dut.copy_read[1] && u_dut.copy_write[1]));
  end

endmodule

// Watched word of a RAM: a read returns the word last written at its address,
// the old word on a write in the same clock, and holds it until the next read.
// A restart ignores the accesses of its clock and forgets the word.
module pvl_ram_watch_formal #(
    parameter ADDR_W = 2,
    parameter WIDTH  = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              restart,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_data,
    input wire              rd_en,
    input wire [ADDR_W-1:0] rd_addr,
    input wire [ WIDTH-1:0] rd_data
);

  // Keep an unset register, so its start value is any address
  reg [ADDR_W-1:0] watch_addr;

  always @(posedge clk) begin
    watch_addr <= watch_addr;
  end

  reg             watch_written_reg = 1'b0;
  reg [WIDTH-1:0] watch_data_reg;
  reg             expect_reg = 1'b0;
  reg [WIDTH-1:0] expect_data_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      watch_written_reg <= 1'b0;
      expect_reg        <= 1'b0;
    end else begin
      if (wr_en && wr_addr == watch_addr) begin
        watch_written_reg <= 1'b1;
        watch_data_reg    <= wr_data;
      end
      if (rd_en) begin
        expect_reg      <= (rd_addr == watch_addr) && watch_written_reg;
        expect_data_reg <= watch_data_reg;
      end
    end
  end

  always @(*) begin
    if (rst_n && expect_reg) assert (rd_data == expect_data_reg);
  end

endmodule
