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

  pvl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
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

module tb_ram;

  localparam int SHAPES_1P = 5;
  localparam int SHAPES_1R1W = 7;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic [SHAPES_1P-1:0] done_1p;
  logic [SHAPES_1R1W-1:0] done_1r1w;
  int errors_1p[SHAPES_1P];
  int errors_1r1w[SHAPES_1R1W];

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

  initial begin
    int errors;
    wait (&done_1p && &done_1r1w);
    errors = 0;
    foreach (errors_1p[index]) errors += errors_1p[index];
    foreach (errors_1r1w[index]) errors += errors_1r1w[index];
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
