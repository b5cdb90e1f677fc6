// Synchronous FIFO
module pvl_sync_fifo #(
    parameter DEPTH = 16,
    parameter WIDTH = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH):0] level
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam LEVEL_W = ADDR_W + 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer FULL_COUNT = DEPTH;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_INDEX[ADDR_W-1:0];
  localparam [LEVEL_W-1:0] FULL_LEVEL = FULL_COUNT[LEVEL_W-1:0];
  localparam [1:0] OUTPUT_SLOTS = 2'd2;

  // Control state
  reg  [ ADDR_W-1:0] write_addr_reg;
  reg  [ ADDR_W-1:0] read_addr_reg;
  reg  [LEVEL_W-1:0] stored_reg;
  reg  [LEVEL_W-1:0] level_reg;
  reg                read_pending_reg;
  reg  [        1:0] output_count_reg;
  reg                ready_reg;

  // Output slots
  reg  [  WIDTH-1:0] head_data_reg;
  reg  [  WIDTH-1:0] next_data_reg;

  wire [  WIDTH-1:0] read_data;
  wire               push;
  wire               pop;
  wire               issue;
  wire [        1:0] output_after_pop;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign output_after_pop = output_count_reg + {1'b0, read_pending_reg} - {1'b0, pop};
  assign issue = (stored_reg != {LEVEL_W{1'b0}}) && (output_after_pop < OUTPUT_SLOTS);

  // Storage
  pvl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_storage (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push),
      .wr_addr(write_addr_reg),
      .wr_data(s_data),
      .rd_en  (issue),
      .rd_addr(read_addr_reg),
      .rd_data(read_data)
  );

  // Advance the pointers and counts
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_addr_reg   <= {ADDR_W{1'b0}};
      read_addr_reg    <= {ADDR_W{1'b0}};
      stored_reg       <= {LEVEL_W{1'b0}};
      level_reg        <= {LEVEL_W{1'b0}};
      read_pending_reg <= 1'b0;
      output_count_reg <= 2'd0;
    end else begin
      if (push) begin
        write_addr_reg <= (write_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : write_addr_reg + 1'b1;
      end
      if (issue) begin
        read_addr_reg <= (read_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : read_addr_reg + 1'b1;
      end
      stored_reg       <= stored_reg + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, issue};
      level_reg        <= level_reg + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};
      read_pending_reg <= issue;
      output_count_reg <= output_after_pop;
    end
  end

  // Accept nothing in the clock after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= 1'b1;
    end
  end

  // Shift the output slots
  always @(posedge clk) begin
    if (pop && (output_count_reg == OUTPUT_SLOTS)) begin
      head_data_reg <= next_data_reg;
    end else if (read_pending_reg && ((output_count_reg == 2'd0) || (pop && (output_count_reg == 2'd1)))) begin
      head_data_reg <= read_data;
    end
    if (read_pending_reg && (output_after_pop == OUTPUT_SLOTS)) begin
      next_data_reg <= read_data;
    end
  end

  assign s_ready = ready_reg && (level_reg != FULL_LEVEL);
  assign m_valid = (output_count_reg != 2'd0);
  assign m_data  = head_data_reg;
  assign level   = level_reg;

endmodule
