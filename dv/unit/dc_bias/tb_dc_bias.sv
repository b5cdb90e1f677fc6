// DC-bias unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_dc_bias;

  localparam TAG_W = `PVL_STAG_W;
  localparam SAMPLE_LATENCY = 4;
  localparam STATS_LATENCY = 9;
  localparam WATCHDOG_CLOCKS = 1000000;

`include "../shared/tb_random.svh"

  reg                      clk = 1'b0;
  reg                      rst_n = 1'b0;
  reg                      flush = 1'b0;
  reg  [   `PVL_CFG_W-1:0] cfg_new = '0;
  reg  [   `PVL_CFG_W-1:0] cfg_old = '0;
  reg                      cfg_epoch = 1'b0;
  reg                      s_valid = 1'b0;
  reg  [`PVL_SAMPLE_W-1:0] s_sample = '0;
  reg                      s_first = 1'b0;
  reg                      s_last = 1'b0;
  reg  [        TAG_W-1:0] s_tag = '0;
  wire                     m_valid;
  wire [`PVL_SAMPLE_W-1:0] m_sample;
  wire                     m_first;
  wire                     m_last;
  wire [        TAG_W-1:0] m_tag;
  wire                     mv_valid;
  wire [             15:0] mv_mean;
  wire [             31:0] mv_var;
  wire [        TAG_W-1:0] mv_tag;

  always #1 clk = ~clk;

  pvl_dc_bias dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .cfg_new  (cfg_new),
      .cfg_old  (cfg_old),
      .cfg_epoch(cfg_epoch),
      .s_valid  (s_valid),
      .s_sample (s_sample),
      .s_first  (s_first),
      .s_last   (s_last),
      .s_tag    (s_tag),
      .m_valid  (m_valid),
      .m_sample (m_sample),
      .m_first  (m_first),
      .m_last   (m_last),
      .m_tag    (m_tag),
      .mv_valid (mv_valid),
      .mv_mean  (mv_mean),
      .mv_var   (mv_var),
      .mv_tag   (mv_tag)
  );

  // Expected streams, each entry stamped with the clock it must leave in
  typedef struct {
    longint         cycle;
    int sample;
    bit             first;
    bit             last;
    bit [TAG_W-1:0] tag;
  } sample_entry_t;

  typedef struct {
    longint         cycle;
    int             mean;
    longint         variance;
    bit [TAG_W-1:0] tag;
  } stats_entry_t;

  sample_entry_t samples_expected    [   $];
  stats_entry_t  stats_expected      [   $];

  longint        cycle = 0;
  int            errors = 0;
  int            samples_checked = 0;
  int            stats_checked = 0;
  int            previous_mean = 0;
  int            bias_new;
  int            bias_old;
  int            body                [1024];
  int            gap_percent = 0;
  string         mode;
  tb_random      random;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    #(2 * WATCHDOG_CLOCKS);
    $fatal(1, "watchdog: no finish after %0d clocks", WATCHDOG_CLOCKS);
  end

  function automatic int saturate16(input longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  // Reference arithmetic of the datapath specification
  function automatic longint round_shift(input longint value, input int shift);
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  // Hold the input idle
  task automatic idle(input int clocks);
    s_valid <= 1'b0;
    s_first <= 1'b0;
    s_last  <= 1'b0;
    repeat (clocks) @(posedge clk);
  endtask

  // Drive one body and queue what must come out. Every input is assigned once
  // a clock, because a second nonblocking assignment in the same time step is
  // lost in a suspended process of the Verilator build. The body leaves
  // s_valid high and the next body or idle() sets it. With flush_clock at
  // zero or above, flush is pulsed in that clock of the body, which then ends.
  task automatic send_body(input int symbol_type, input bit epoch, input int gap_after,
                           input int flush_clock = -1);
    bit [TAG_W-1:0] tag;
    longint sum;
    longint square_sum;
    int subtrahend;
    sample_entry_t sample_entry;
    stats_entry_t stats_entry;

    int clocks;
    tag = {random.next(), random.next()};
    tag[`PVL_STAG_TYPE] = symbol_type[2:0];
    tag[`PVL_STAG_EPOCH] = epoch;
    if (symbol_type == `PVL_TYPE_FLUSH) subtrahend = 0;
    else if (symbol_type == `PVL_TYPE_TRAIN1)
      subtrahend = (epoch == cfg_epoch) ? bias_new : bias_old;
    else subtrahend = previous_mean;

    sum = 0;
    square_sum = 0;
    clocks = 0;
    for (int n = 0; n < 1024; n++) begin
      while (gap_percent != 0 && random.range(99) < gap_percent) begin
        if (clocks == flush_clock) break;
        s_valid <= 1'b0;
        @(posedge clk);
        clocks++;
      end
      if (clocks == flush_clock) begin
        // Present the sample with the flush, then drop both
        flush   <= 1'b1;
        s_valid <= 1'b1;
        s_sample <= body[n][15:0];
        s_first <= (n == 0);
        s_last  <= (n == 1023);
        s_tag   <= tag;
        @(posedge clk);
        flush <= 1'b0;
        idle(0);
        return;
      end
      s_valid  <= 1'b1;
      s_sample <= body[n][15:0];
      s_first  <= (n == 0);
      s_last   <= (n == 1023);
      s_tag    <= tag;
      // Stamp with the clock the sample is presented in, one after the current count
      sample_entry.cycle = cycle + 1 + SAMPLE_LATENCY;
      sample_entry.sample = saturate16(longint'(body[n]) - subtrahend);
      sample_entry.first = (n == 0);
      sample_entry.last = (n == 1023);
      sample_entry.tag = tag;
      samples_expected.push_back(sample_entry);
      sum += body[n];
      square_sum += longint'(body[n]) * body[n];
      @(posedge clk);
      clocks++;
    end

    if (symbol_type != `PVL_TYPE_FLUSH) begin
      stats_entry.cycle = sample_entry.cycle - SAMPLE_LATENCY + STATS_LATENCY;
      stats_entry.mean = int'(round_shift(sum, 10));
      stats_entry.variance = round_shift(square_sum, 10) -
          longint'(stats_entry.mean) * stats_entry.mean;
      if (stats_entry.variance < 0) stats_entry.variance = 0;
      stats_entry.tag = tag;
      stats_expected.push_back(stats_entry);
      previous_mean = stats_entry.mean;
    end
    if (gap_after > 0) idle(gap_after);
  endtask

  task automatic fill(input int center, input int spread);
    for (int n = 0; n < 1024; n++) begin
      body[n] = saturate16(center + $signed(random.range(2 * spread, 0)) - spread);
    end
  endtask

  // A flush or reset forgets the pipeline and the stored mean
  task automatic forget();
    samples_expected.delete();
    stats_expected.delete();
    previous_mean = 0;
  endtask

  // Compare both output streams
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (m_valid) begin
        if (samples_expected.size() == 0) begin
          $error("sample with nothing expected");
          errors++;
        end else begin
          sample_entry_t expected;
          expected = samples_expected.pop_front();
          if (expected.cycle != cycle || $signed(
                  m_sample
              ) != expected.sample || m_first != expected.first || m_last != expected.last ||
                  m_tag != expected.tag) begin
            $error(
                "sample: got %0d first=%0d last=%0d at %0d, expected %0d first=%0d last=%0d at %0d",
                $signed(m_sample), m_first, m_last, cycle, expected.sample, expected.first,
                expected.last, expected.cycle);
            errors++;
          end
          samples_checked++;
        end
      end
      if (mv_valid) begin
        if (stats_expected.size() == 0) begin
          $error("mv_valid with nothing expected");
          errors++;
        end else begin
          stats_entry_t expected;
          expected = stats_expected.pop_front();
          if (expected.cycle != cycle || $signed(
                  mv_mean
              ) != expected.mean || mv_var != expected.variance || mv_tag != expected.tag) begin
            $error("stats: got mean %0d var %0d at %0d, expected mean %0d var %0d at %0d",
                   $signed(mv_mean), mv_var, cycle, expected.mean, expected.variance,
                   expected.cycle);
            errors++;
          end
          stats_checked++;
        end
      end
    end
  end

  task automatic run_frames(input int frames);
    int types [$];
    bit epoch;
    for (int f = 0; f < frames; f++) begin
      epoch = random.range(1);
      types.delete();
      types.push_back(`PVL_TYPE_TRAIN1);
      types.push_back(`PVL_TYPE_TRAIN2);
      types.push_back(`PVL_TYPE_HEADER);
      types.push_back(`PVL_TYPE_DATA);
      types.push_back(`PVL_TYPE_DATA);
      types.push_back(`PVL_TYPE_DISCARD);
      types.push_back(`PVL_TYPE_FLUSH);
      foreach (types[i]) begin
        if (types[i] == `PVL_TYPE_FLUSH) fill(0, 0);
        else fill($signed(random.range(20000)) - 10000, 1 << random.range(14, 2));
        send_body(types[i], epoch, (gap_percent == 0) ? 0 : random.range(80));
      end
      $display("[%0d] frame %0d sent, %0d samples and %0d statistics checked", cycle, f,
               samples_checked, stats_checked);
    end
  endtask

  task automatic drain();
    idle(20);
    if (samples_expected.size() != 0 || stats_expected.size() != 0) begin
      $error("%0d samples and %0d statistics never came out", samples_expected.size(),
             stats_expected.size());
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    random = new(tb_seed());
    $display("tb_dc_bias: mode %s, seed %0d", mode, tb_seed());
    bias_new = $signed(random.range(65535)) - 32768;
    bias_old = $signed(random.range(65535)) - 32768;
    cfg_epoch = random.range(1);
    cfg_new[`PVL_CFG_BIAS] = bias_new[15:0];
    cfg_old[`PVL_CFG_BIAS] = bias_old[15:0];
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (mode == "gapfree") begin
      // Back-to-back bodies and full-scale values
      gap_percent = 0;
      run_frames(3);
      for (int n = 0; n < 1024; n++) body[n] = 32767;
      send_body(`PVL_TYPE_TRAIN1, 1'b0, 0);
      for (int n = 0; n < 1024; n++) body[n] = -32768;
      send_body(`PVL_TYPE_DATA, 1'b0, 0);
      for (int n = 0; n < 1024; n++) body[n] = (n % 2 == 0) ? 32767 : -32768;
      send_body(`PVL_TYPE_DATA, 1'b1, 0);
      send_body(`PVL_TYPE_DATA, 1'b1, 0);
      drain();
    end else begin
      gap_percent = 25;
      run_frames(3);

      // Flush in the middle of a body
      $display("random: flush in the middle of a body");
      fill(3000, 500);
      send_body(`PVL_TYPE_DATA, 1'b0, 0, 300);
      forget();
      idle(10);
      run_frames(2);

      // Reset right after a body ends, with its statistics in flight
      $display("random: reset with statistics in flight");
      fill(-2000, 4000);
      send_body(`PVL_TYPE_DATA, 1'b1, 0);
      idle(3);
      rst_n <= 1'b0;
      idle(2);
      rst_n <= 1'b1;
      forget();
      fill(1000, 100);
      send_body(`PVL_TYPE_DATA, 1'b0, 5);
      run_frames(2);
      drain();
    end

    $display("tb_dc_bias: %0d samples and %0d statistics checked", samples_checked, stats_checked);
    if (errors == 0 && stats_checked > 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
