// RAM wrapper unit test
module ram_1p_harness #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 30000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic en = 1'b0;
  logic we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;

  pvl_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] last_read;
  bit last_known = 1'b0;
  int reads = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32)
    word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  // Compare the held read data every clock
  always @(posedge clk) begin
    if (last_known && rdata !== last_read) begin
      $error("1p %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, last_read);
      errors++;
    end
    if (en && we) begin
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
    end
    if (en && !we) begin
      last_known <= written[addr];
      last_read <= model[addr];
      reads <= reads + 1;
    end
  end

  initial begin
    errors = 0;
    done   = 1'b0;
    $display("ram 1p %0dx%0d: fill, then random traffic", DEPTH, WIDTH);
    for (int index = 0; index < DEPTH; index++) begin
      @(posedge clk);
      en <= 1'b1;
      we <= 1'b1;
      addr <= index[ADDR_W-1:0];
      wdata <= random_word();
    end
    repeat (CYCLES) begin
      @(posedge clk);
      en <= ($urandom_range(9) != 0);
      we <= ($urandom_range(2) == 0);
      addr <= ADDR_W'($urandom_range(DEPTH - 1));
      wdata <= random_word();
    end
    @(posedge clk);
    en <= 1'b0;
    repeat (2) @(posedge clk);
    $display("ram 1p %0dx%0d: %0d reads checked", DEPTH, WIDTH, reads);
    done = 1'b1;
  end

endmodule

module ram_1r1w_harness #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 30000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;
  logic rst_n = 1'b0;

  pvl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] last_read;
  bit last_known = 1'b0;
  int reads = 0;
  int collisions = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32)
    word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  // A read in the clock of a write to the same address sees the old word
  always @(posedge clk) begin
    if (last_known && rd_data !== last_read) begin
      $error("1r1w %0dx%0d: rd_data %h, expected %h", DEPTH, WIDTH, rd_data, last_read);
      errors++;
    end
    if (rd_en) begin
      last_known <= written[rd_addr];
      last_read <= model[rd_addr];
      reads <= reads + 1;
      if (wr_en && wr_addr == rd_addr && written[rd_addr]) collisions <= collisions + 1;
    end
    if (wr_en) begin
      model[wr_addr]   <= wr_data;
      written[wr_addr] <= 1'b1;
    end
  end

  initial begin
    errors = 0;
    done   = 1'b0;
    $display("ram 1r1w %0dx%0d: fill while reading, then random traffic", DEPTH, WIDTH);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int index = 0; index < DEPTH; index++) begin
      @(posedge clk);
      wr_en   <= 1'b1;
      wr_addr <= index[ADDR_W-1:0];
      wr_data <= random_word();
      rd_en   <= 1'b1;
      rd_addr <= ADDR_W'($urandom_range(DEPTH - 1));
    end
    repeat (CYCLES) begin
      int address;
      @(posedge clk);
      address = $urandom_range(DEPTH - 1);
      wr_en <= ($urandom_range(3) != 0);
      wr_addr <= address[ADDR_W-1:0];
      wr_data <= random_word();
      rd_en <= ($urandom_range(3) != 0);
      rd_addr <= ($urandom_range(
          7
      ) == 0) ? address[ADDR_W-1:0] : ADDR_W'($urandom_range(
          DEPTH - 1
      ));
    end
    @(posedge clk);
    wr_en <= 1'b0;
    rd_en <= 1'b0;
    repeat (2) @(posedge clk);
    $display("ram 1r1w %0dx%0d: %0d reads checked, %0d in the clock of a write to the same word",
             DEPTH, WIDTH, reads, collisions);
    done = 1'b1;
  end

endmodule

module ram_banked_harness #(
    parameter int DEPTH  = 512,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 30000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int BLOCK = 600;

  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;
  logic rst_n = 1'b0;

  pvl_ram_banked #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] last_read;
  bit last_known = 1'b0;
  int reads = 0;
  int collisions = 0;
  int waits = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32)
    word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  // Compare with a one-read one-write memory, and count waiting writes
  always @(posedge clk) begin
    if (last_known && rd_data !== last_read) begin
      $error("banked %0dx%0d: rd_data %h, expected %h", DEPTH, WIDTH, rd_data, last_read);
      errors++;
    end
    if (dut.write_lost != 2'b00) begin
      $error("banked %0dx%0d: write lost at address %0d", DEPTH, WIDTH, wr_addr);
      errors++;
    end
    if (rd_en) begin
      last_known <= written[rd_addr];
      last_read <= model[rd_addr];
      reads <= reads + 1;
      if (wr_en && wr_addr == rd_addr && written[rd_addr]) collisions <= collisions + 1;
    end
    if (wr_en) begin
      model[wr_addr]   <= wr_data;
      written[wr_addr] <= 1'b1;
      if (rd_en && rd_addr[0] == wr_addr[0]) waits <= waits + 1;
    end
  end

  initial begin
    int write_pointer;
    int read_pointer;
    errors = 0;
    done   = 1'b0;
    $display("ram banked %0dx%0d: fill with a read one word behind, then two streams in order",
             DEPTH, WIDTH);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Fill in order, reading the word written in the clock before
    for (int index = 0; index < DEPTH; index++) begin
      @(posedge clk);
      wr_en   <= 1'b1;
      wr_addr <= index[ADDR_W-1:0];
      wr_data <= random_word();
      rd_en   <= (index > 0);
      rd_addr <= ADDR_W'(index - 1);
    end

    // Step both streams through the addresses, with gaps and a new lag each block
    write_pointer = 0;
    read_pointer  = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      bit write_now;
      bit read_now;
      @(posedge clk);
      if (cycle % BLOCK == 0) begin
        case ($urandom_range(3))
          0: read_pointer = write_pointer;
          1: read_pointer = write_pointer - 1;
          2: read_pointer = write_pointer - DEPTH / 2;
          default: read_pointer = $urandom_range(DEPTH - 1);
        endcase
      end
      // Leave a read gap where the lag changes, so that the read port
      // never takes one bank in two clocks in a row
      write_now = ($urandom_range(3) != 0);
      read_now  = ($urandom_range(3) != 0) && (cycle % BLOCK != 0);
      wr_en <= write_now;
      wr_addr <= ADDR_W'(write_pointer);
      wr_data <= random_word();
      rd_en <= read_now;
      rd_addr <= ADDR_W'(read_pointer);
      if (write_now) write_pointer = (write_pointer + 1) % DEPTH;
      if (read_now) read_pointer = (read_pointer + 1 + DEPTH) % DEPTH;
    end
    @(posedge clk);
    wr_en <= 1'b0;
    rd_en <= 1'b0;
    repeat (3) @(posedge clk);
    $display("ram banked %0dx%0d: %0d reads checked, %0d in the clock of a write to the same word, %0d writes waited",
             DEPTH, WIDTH, reads, collisions, waits);
    done = 1'b1;
  end

endmodule

module ram_stream_harness #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int LAG    = 0,
    parameter int CYCLES = 30000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic rst_n = 1'b0;
  logic restart = 1'b0;
  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;

  pvl_ram_stream #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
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

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] last_read;
  bit last_known = 1'b0;
  int reads = 0;
  int restarts = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32)
    word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  // Held read data against a model with old data on a same-word write.
  // A restart ignores the accesses of its clock and leaves every word
  // unknown until it is written again.
  always @(posedge clk) begin
    if (last_known && rd_data !== last_read) begin
      $error("stream %0dx%0d lag %0d: rd_data %h, expected %h", DEPTH, WIDTH, LAG, rd_data,
             last_read);
      errors++;
    end
    if (restart) begin
      last_known <= 1'b0;
      for (int word = 0; word < DEPTH; word++) written[word] <= 1'b0;
    end else if (rd_en) begin
      last_known <= written[rd_addr];
      last_read <= model[rd_addr];
      reads <= reads + 1;
    end
    if (wr_en && !restart) begin
      model[wr_addr]   <= wr_data;
      written[wr_addr] <= 1'b1;
    end
  end

  // Delay line: each step reads a word and writes it LAG clocks later, or a
  // FIFO when LAG is negative. Restarts come every few thousand clocks, with
  // random accesses in their clock. After one, the writes start at an even
  // address and the delay line's reads at any address.
  initial begin
    int restart_in;
    int level;
    logic [ADDR_W-1:0] write_pointer;
    logic [ADDR_W-1:0] read_pointer;
    bit step_queue[$];
    errors = 0;
    done   = 1'b0;
    level = 0;
    write_pointer = '0;
    read_pointer = '0;
    restart_in = $urandom_range(1000, 4000);
    $display("ram stream %0dx%0d lag %0d: random steps and restarts", DEPTH, WIDTH, LAG);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) begin
      bit step;
      bit push;
      bit pop;
      @(posedge clk);
      restart_in--;
      if (restart_in == 0) begin
        restart_in = $urandom_range(1000, 4000);
        restarts++;
        restart <= 1'b1;
        wr_en <= 1'b1;
        wr_addr <= ADDR_W'($urandom_range(DEPTH - 1));
        wr_data <= random_word();
        rd_en <= 1'b1;
        rd_addr <= ADDR_W'($urandom_range(DEPTH - 1));
        step_queue.delete();
        level = 0;
        write_pointer = ADDR_W'(2 * $urandom_range(DEPTH / 2 - 1));
        read_pointer = (LAG >= 0) ? ADDR_W'($urandom_range(DEPTH - 1)) : write_pointer;
        continue;
      end
      restart <= 1'b0;
      if (LAG >= 0) begin
        step = ($urandom_range(4) != 0);
        step_queue.push_back(step);
        rd_en <= step;
        rd_addr <= read_pointer;
        if (step) read_pointer = ADDR_W'((read_pointer + 1) % DEPTH);
        push = (step_queue.size() > LAG) ? step_queue.pop_front() : 1'b0;
        wr_en <= push;
        wr_addr <= write_pointer;
        wr_data <= random_word();
        if (push) write_pointer = ADDR_W'((write_pointer + 1) % DEPTH);
      end else begin
        push = (level < DEPTH) && ($urandom_range(3) != 0);
        pop = (level > 0) && ($urandom_range(3) != 0);
        wr_en <= push;
        wr_addr <= write_pointer;
        wr_data <= random_word();
        rd_en <= pop;
        rd_addr <= read_pointer;
        if (push) write_pointer = ADDR_W'((write_pointer + 1) % DEPTH);
        if (pop) read_pointer = ADDR_W'((read_pointer + 1) % DEPTH);
        level += int'(push) - int'(pop);
      end
    end
    @(posedge clk);
    wr_en <= 1'b0;
    rd_en <= 1'b0;
    repeat (2) @(posedge clk);
    $display("ram stream %0dx%0d lag %0d: %0d reads checked, %0d restarts", DEPTH, WIDTH, LAG,
             reads, restarts);
    done = 1'b1;
  end

endmodule

module tb_ram;

  localparam int SHAPES_1P = 5;
  localparam int SHAPES_1R1W = 7;
  localparam int SHAPES_STREAM = 6;
  localparam int SHAPES_BANKED = 2;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic [SHAPES_1P-1:0] done_1p;
  logic [SHAPES_1R1W-1:0] done_1r1w;
  logic [SHAPES_STREAM-1:0] done_stream;
  logic [SHAPES_BANKED-1:0] done_banked;
  int errors_1p[SHAPES_1P];
  int errors_1r1w[SHAPES_1R1W];
  int errors_stream[SHAPES_STREAM];
  int errors_banked[SHAPES_BANKED];

  always #1 clk = ~clk;

  // Shapes the units use
  ram_1p_harness #(
      .DEPTH(1024),
      .WIDTH(32)
  ) u_lut (
      .clk(clk),
      .done(done_1p[0]),
      .errors(errors_1p[0])
  );
  ram_1p_harness #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_table (
      .clk(clk),
      .done(done_1p[1]),
      .errors(errors_1p[1])
  );
  ram_1p_harness #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_channel (
      .clk(clk),
      .done(done_1p[2]),
      .errors(errors_1p[2])
  );
  ram_1p_harness #(
      .DEPTH(512),
      .WIDTH(16)
  ) u_noise (
      .clk(clk),
      .done(done_1p[3]),
      .errors(errors_1p[3])
  );
  ram_1p_harness #(
      .DEPTH(512),
      .WIDTH(36)
  ) u_stash (
      .clk(clk),
      .done(done_1p[4]),
      .errors(errors_1p[4])
  );

  ram_1r1w_harness #(
      .DEPTH(2048),
      .WIDTH(17)
  ) u_buffer (
      .clk(clk),
      .done(done_1r1w[0]),
      .errors(errors_1r1w[0])
  );
  ram_1r1w_harness #(
      .DEPTH(512),
      .WIDTH(36)
  ) u_reorder (
      .clk(clk),
      .done(done_1r1w[1]),
      .errors(errors_1r1w[1])
  );
  ram_1r1w_harness #(
      .DEPTH(640),
      .WIDTH(76)
  ) u_llr (
      .clk(clk),
      .done(done_1r1w[2]),
      .errors(errors_1r1w[2])
  );
  ram_1r1w_harness #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_stats (
      .clk(clk),
      .done(done_1r1w[3]),
      .errors(errors_1r1w[3])
  );
  ram_1r1w_harness #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_delay (
      .clk(clk),
      .done(done_1r1w[4]),
      .errors(errors_1r1w[4])
  );
  ram_1r1w_harness #(
      .DEPTH(128),
      .WIDTH(32)
  ) u_delay_short (
      .clk(clk),
      .done(done_1r1w[5]),
      .errors(errors_1r1w[5])
  );
  ram_1r1w_harness #(
      .DEPTH(512),
      .WIDTH(8)
  ) u_detect (
      .clk(clk),
      .done(done_1r1w[6]),
      .errors(errors_1r1w[6])
  );

  // Streams as the units use them
  ram_stream_harness #(
      .DEPTH(2048),
      .WIDTH(17),
      .LAG  (0)
  ) u_stream_buffer (
      .clk(clk),
      .done(done_stream[0]),
      .errors(errors_stream[0])
  );
  ram_stream_harness #(
      .DEPTH(512),
      .WIDTH(24),
      .LAG  (2)
  ) u_stream_detect (
      .clk(clk),
      .done(done_stream[1]),
      .errors(errors_stream[1])
  );
  ram_stream_harness #(
      .DEPTH(256),
      .WIDTH(36),
      .LAG  (1)
  ) u_stream_line (
      .clk(clk),
      .done(done_stream[2]),
      .errors(errors_stream[2])
  );
  ram_stream_harness #(
      .DEPTH(128),
      .WIDTH(36),
      .LAG  (1)
  ) u_stream_line_short (
      .clk(clk),
      .done(done_stream[3]),
      .errors(errors_stream[3])
  );
  ram_stream_harness #(
      .DEPTH(640),
      .WIDTH(76),
      .LAG  (-1)
  ) u_stream_llr (
      .clk(clk),
      .done(done_stream[4]),
      .errors(errors_stream[4])
  );
  ram_stream_harness #(
      .DEPTH(128),
      .WIDTH(36),
      .LAG  (-1)
  ) u_stream_fifo_short (
      .clk(clk),
      .done(done_stream[5]),
      .errors(errors_stream[5])
  );

  ram_banked_harness #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_banked_stash (
      .clk(clk),
      .done(done_banked[0]),
      .errors(errors_banked[0])
  );
  ram_banked_harness #(
      .DEPTH(128),
      .WIDTH(20)
  ) u_banked_small (
      .clk(clk),
      .done(done_banked[1]),
      .errors(errors_banked[1])
  );

  initial begin
    int errors;
    wait (&done_1p && &done_1r1w && &done_stream && &done_banked);
    errors = 0;
    foreach (errors_1p[index]) errors += errors_1p[index];
    foreach (errors_1r1w[index]) errors += errors_1r1w[index];
    foreach (errors_stream[index]) errors += errors_stream[index];
    foreach (errors_banked[index]) errors += errors_banked[index];
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
