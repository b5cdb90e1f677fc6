// FIFO unit test
module fifo_harness #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8,
    parameter int WORDS = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  logic flush = 1'b0;
  logic s_valid = 1'b0;
  logic s_ready;
  logic [WIDTH-1:0] s_data = '0;
  logic m_valid;
  logic m_ready = 1'b0;
  logic [WIDTH-1:0] m_data;
  logic [$clog2(DEPTH):0] level;

  pvl_sync_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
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

  logic [WIDTH-1:0] expected[$];
  int received = 0;
  int full_seen = 0;
  int idle_with_words = 0;
  int push_percent = 50;
  int pop_percent = 50;
  int full_rate_start;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Scoreboard and level check
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      expected.delete();
      idle_with_words <= 0;
    end else begin
      if (int'(level) != expected.size()) begin
        $error("depth %0d: level %0d, expected %0d", DEPTH, level, expected.size());
        errors++;
      end
      if (m_valid && m_ready) begin
        if (expected.size() == 0) begin
          $error("depth %0d: read from an empty FIFO", DEPTH);
          errors++;
        end else if (m_data !== expected[0]) begin
          $error("depth %0d: read %h, expected %h", DEPTH, m_data, expected[0]);
          errors++;
          void'(expected.pop_front());
        end else begin
          void'(expected.pop_front());
          received++;
        end
      end
      if (s_valid && s_ready) expected.push_back(s_data);
      if (int'(level) == DEPTH) full_seen++;
      idle_with_words <= (expected.size() != 0 && !m_valid) ? idle_with_words + 1 : 0;
      if (idle_with_words > 3) begin
        $error("depth %0d: words held without m_valid", DEPTH);
        errors++;
      end
    end
  end

  // Drive random traffic with a stable producer and random back-pressure
  always @(posedge clk) begin
    if (!rst_n) begin
      s_valid <= 1'b0;
      m_ready <= 1'b0;
    end else begin
      if (!s_valid || s_ready || flush) begin
        s_valid <= ($urandom_range(99) < push_percent);
        s_data  <= random_word();
      end
      m_ready <= ($urandom_range(99) < pop_percent);
    end
  end

  initial begin
    errors = 0;
    done   = 1'b0;
    @(posedge rst_n);
    repeat (2) @(posedge clk);

    $display("fifo %0dx%0d: balanced traffic", DEPTH, WIDTH);
    wait (received >= WORDS / 4);

    $display("fifo %0dx%0d: slow reader", DEPTH, WIDTH);
    push_percent = 90;
    pop_percent  = 20;
    wait (received >= WORDS / 2);

    $display("fifo %0dx%0d: full rate both sides", DEPTH, WIDTH);
    push_percent = 100;
    pop_percent  = 100;
    repeat (DEPTH + 10) @(posedge clk);
    full_rate_start = received;
    repeat (1000) @(posedge clk);
    if (received - full_rate_start < 1000) begin
      $error("depth %0d: %0d words in 1000 clocks at full rate", DEPTH, received - full_rate_start);
      errors++;
    end
    wait (received >= 3 * WORDS / 4);

    $display("fifo %0dx%0d: flushes in traffic", DEPTH, WIDTH);
    push_percent = 70;
    pop_percent  = 50;
    repeat (8) begin
      repeat ($urandom_range(3 * DEPTH, 5)) @(posedge clk);
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
    end
    wait (received >= WORDS);

    if (full_seen == 0) begin
      $error("depth %0d: never full", DEPTH);
      errors++;
    end
    $display("fifo %0dx%0d: %0d words checked, full for %0d clocks", DEPTH, WIDTH, received,
             full_seen);
    done = 1'b1;
  end

endmodule

module tb_fifo;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic small_done;
  logic large_done;
  int   small_errors;
  int   large_errors;

  always #1 clk = ~clk;

  fifo_harness #(
      .DEPTH(4),
      .WIDTH(8)
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (small_done),
      .errors(small_errors)
  );

  fifo_harness #(
      .DEPTH(5),
      .WIDTH(12)
  ) u_odd (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (odd_done),
      .errors(odd_errors)
  );

  fifo_harness #(
      .DEPTH(300),
      .WIDTH(76)
  ) u_large (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (large_done),
      .errors(large_errors)
  );

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in mid-traffic, then traffic again from the first clock
    repeat (3000) @(posedge clk);
    $display("fifo: reset in mid-traffic");
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;

    wait (small_done && odd_done && large_done);
    if (small_errors + odd_errors + large_errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", small_errors + odd_errors + large_errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
