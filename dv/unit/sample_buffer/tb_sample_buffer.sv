// Sample buffer testbench
`include "pvl_defs.vh"

module tb_sample_buffer;

  localparam DELAY = 2048;
  localparam LATENCY = `PVL_LAT_BUF;
  localparam WATCHDOG_CLOCKS = 200000;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     flush;
  logic                     s_valid;
  logic [`PVL_SAMPLE_W-1:0] s_sample;
  logic [ `PVL_INDEX_W-1:0] s_index;
  logic                     s_epoch;
  logic                     m_valid;
  logic [`PVL_SAMPLE_W-1:0] m_sample;
  logic [ `PVL_INDEX_W-1:0] m_index;
  logic                     m_epoch;

  pvl_sample_buffer dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .s_valid (s_valid),
      .s_sample(s_sample),
      .s_index (s_index),
      .s_epoch (s_epoch),
      .m_valid (m_valid),
      .m_sample(m_sample),
      .m_index (m_index),
      .m_epoch (m_epoch)
  );

  always #5 clk = ~clk;

  typedef struct {
    int                  due;
    logic [15:0] sample;
    logic [31:0]         index;
    logic                epoch;
  } expect_t;

  typedef struct {
    logic [15:0] sample;
    logic                epoch;
  } word_t;

  word_t written[$];
  expect_t expect_queue[$];
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int valid_percent = 100;
  logic [31:0] next_index = 32'h0000_0000;
  logic stream_epoch = 1'b0;

  // Reference: the output is the input written 2048 inputs earlier since reset or flush
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: no finish after %0d clocks", cycle);
    if (!rst_n) begin
      written.delete();
      expect_queue.delete();
    end else begin
      if (flush) begin
        written.delete();
        // Outputs of reads before the flush are cancelled
        while (expect_queue.size() != 0 && expect_queue[$].due > cycle)
        void'(expect_queue.pop_back());
      end
      if (s_valid) begin
        word_t w;
        if (written.size() >= DELAY && !flush) begin
          expect_t e;
          e.due = cycle + LATENCY;
          e.sample = written[written.size()-DELAY].sample;
          e.epoch = written[written.size()-DELAY].epoch;
          e.index = s_index - DELAY;
          expect_queue.push_back(e);
        end
        w.sample = s_sample;
        w.epoch  = s_epoch;
        written.push_back(w);
        if (written.size() > DELAY + 4) void'(written.pop_front());
      end
    end
  end

  // Output checker
  always @(posedge clk) begin
    if (rst_n) begin
      while (expect_queue.size() != 0 && expect_queue[0].due < cycle) begin
        $error("output due in cycle %0d is missing", expect_queue[0].due);
        errors++;
        void'(expect_queue.pop_front());
      end
      if (m_valid) begin
        if (expect_queue.size() == 0 || expect_queue[0].due != cycle) begin
          $error("unexpected output in cycle %0d", cycle);
          errors++;
        end else begin
          expect_t e;
          e = expect_queue.pop_front();
          if (e.sample !== m_sample || e.index !== m_index || e.epoch !== m_epoch) begin
            if (errors < 20)
              $error(
                  "cycle %0d: got %h index %h epoch %b, expected %h index %h epoch %b",
                  cycle,
                  m_sample,
                  m_index,
                  m_epoch,
                  e.sample,
                  e.index,
                  e.epoch
              );
            errors++;
          end
          checked++;
        end
      end
    end
  end

  task automatic run_clocks(input int count);
    repeat (count) begin
      s_valid  = ($urandom_range(99) < valid_percent);
      s_sample = $urandom();
      s_index  = next_index;
      s_epoch  = stream_epoch;
      if ($urandom_range(999) == 0) stream_epoch = ~stream_epoch;
      @(posedge clk);
      #1;
      if (s_valid) next_index = next_index + 1;
      flush = 1'b0;
    end
  endtask

  initial begin
    s_valid = 1'b0;
    flush   = 1'b0;
    rst_n   = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    $display("tb_sample_buffer: fill with a sample in every clock");
    run_clocks(5000);
    $display("tb_sample_buffer: random gaps, %0d checked", checked);
    valid_percent = 70;
    run_clocks(8000);
    $display("tb_sample_buffer: flush during traffic, %0d checked", checked);
    for (int k = 0; k < 6; k++) begin
      valid_percent = $urandom_range(100, 50);
      run_clocks($urandom_range(4000, 10));
      flush = 1'b1;
      run_clocks($urandom_range(2100, 1));
      if (k == 3) begin
        flush = 1'b1;
        run_clocks(1);
        flush = 1'b1;
        run_clocks(1);
      end
    end
    $display("tb_sample_buffer: reset during traffic, %0d checked", checked);
    for (int k = 0; k < 3; k++) begin
      run_clocks($urandom_range(5000, 2100));
      rst_n = 1'b0;
      next_index = 32'h0;
      run_clocks($urandom_range(4, 1));
      rst_n = 1'b1;
    end
    next_index = 32'hFFFF_F700;
    run_clocks(6000);
    valid_percent = 0;
    run_clocks(LATENCY + 4);

    if (expect_queue.size() != 0) begin
      $error("%0d outputs never came", expect_queue.size());
      errors++;
    end
    $display("tb_sample_buffer: %0d samples checked, %0d errors", checked, errors);
    // The phases with a fixed share of valid clocks alone give more than 8,000 outputs on
    // any seed; the flush and reset phases add a random number
    if (errors == 0 && checked > 8000) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
