// Pilot tracker unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_eq_track;

  import "DPI-C" function void track_reset();
  import "DPI-C" function void track_bin(
    input int kind,
    input int k,
    input int h_re,
    input int h_im,
    input int noise,
    input int first
  );
  import "DPI-C" function void track_update(
    input int kind,
    input int symbol,
    input int bulk,
    input int depth,
    input int gain_re,
    input int gain_im,
    input int slope,
    output longint out[5]
  );

  localparam LATENCY = 6;
  localparam TAG_LEAD = 80;
  localparam SLOPE_LEAD = 16;
  localparam WATCHDOG_CYCLES = 2000000;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   flush = 1'b0;
  logic [ `PVL_CFG_W-1:0] cfg = '0;
  logic                   s_valid = 1'b0;
  logic [   `PVL_K_W-1:0] s_k = '0;
  logic [           15:0] s_h_re = '0;
  logic [           15:0] s_h_im = '0;
  logic [           15:0] s_noise = '0;
  logic                   s_first = 1'b0;
  logic [`PVL_STAG_W-1:0] s_tag = '0;
  logic                   pg_valid = 1'b0;
  logic [           15:0] pg_gain_re = '0;
  logic [           15:0] pg_gain_im = '0;
  logic [           15:0] pg_slope = '0;
  logic [`PVL_STAG_W-1:0] pg_tag = '0;
  logic                   ps_valid = 1'b0;
  logic [           15:0] ps_slope = '0;
  wire                    m_valid;
  wire  [           15:0] m_gain_re;
  wire  [           15:0] m_gain_im;
  wire  [           15:0] m_slope;
  wire  [           29:0] m_gain_var;
  wire  [           29:0] m_slope_var;

  longint expected[$][5];
  int updates = 0;
  int checked = 0;
  int errors = 0;
  int tracked = 0;
  int steady = 0;
  int saturated = 0;
  int cycle = 0;

  pvl_eq_track u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cfg_new    (cfg),
      .cfg_old    (cfg),
      .cfg_epoch  (1'b0),
      .s_valid    (s_valid),
      .s_k        (s_k),
      .s_h_re     (s_h_re),
      .s_h_im     (s_h_im),
      .s_noise    (s_noise),
      .s_first    (s_first),
      .s_tag      (s_tag),
      .pg_valid   (pg_valid),
      .pg_gain_re (pg_gain_re),
      .pg_gain_im (pg_gain_im),
      .pg_slope   (pg_slope),
      .pg_tag     (pg_tag),
      .ps_valid   (ps_valid),
      .ps_slope   (ps_slope),
      .m_valid    (m_valid),
      .m_gain_re  (m_gain_re),
      .m_gain_im  (m_gain_im),
      .m_slope    (m_slope),
      .m_gain_var (m_gain_var),
      .m_slope_var(m_slope_var)
  );

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("tb_eq_track: watchdog expired");
    $finish;
  end

  // Compare every output with the reference
  always @(posedge clk) begin
    longint want[5];
    if (rst_n && !flush && m_valid) begin
      if (expected.size() == 0) begin
        $error("tb_eq_track: output without an expected value");
        errors++;
      end else begin
        // Copy the front entry and then drop it, because Verilator splits an
        // unpacked-array assignment by element and would pop once per element
        want = expected[0];
        expected.delete(0);
        checked++;
        if ($signed(m_gain_re) != want[0] || $signed(m_gain_im) != want[1] ||
            $signed(m_slope) != want[2] || m_gain_var != want[3] || m_slope_var != want[4]) begin
          errors++;
          if (errors <= 10)
            $error("tb_eq_track: got gain (%0d, %0d) slope %0d terms %0d %0d, want (%0d, %0d) %0d terms %0d %0d",
                   $signed(m_gain_re), $signed(m_gain_im), $signed(m_slope), m_gain_var, m_slope_var,
                   want[0], want[1], want[2], want[3], want[4]);
        end
      end
    end
  end

  function automatic logic [`PVL_STAG_W-1:0] make_tag(input int kind, input int symbol, input int bulk);
    logic [`PVL_STAG_W-1:0] tag;
    tag = '0;
    tag[`PVL_STAG_TYPE] = 3'(kind);
    tag[`PVL_STAG_SYMBOL] = 11'(symbol);
    tag[`PVL_STAG_BULK] = 16'(bulk);
    return tag;
  endfunction

  // Send the forwarded bins of one HEADER, with random channel and noise
  task automatic send_header(input int scale);
    for (int k = 1; k <= 511; k++) begin
      @(negedge clk);
      s_valid = 1'b1;
      s_k = 9'(k);
      s_first = (k == 1);
      s_tag = make_tag(`PVL_TYPE_HEADER, 0, 0);
      s_h_re = 16'($urandom_range(2 * scale) - scale);
      s_h_im = 16'($urandom_range(2 * scale) - scale);
      s_noise = 16'($urandom_range(65535) >> $urandom_range(15));
      if ($urandom_range(9) == 0) s_h_re = 16'h8000;
      track_bin(`PVL_TYPE_HEADER, k, $signed(s_h_re), $signed(s_h_im), s_noise, k == 1);
    end
    @(negedge clk);
    s_valid = 1'b0;
    s_first = 1'b0;
  endtask

  // Present one pilot estimate after its tag, and note its expected values
  task automatic send_pilots(input int kind, input int symbol, input int bulk, input int depth,
                             input int gain_re, input int gain_im, input int slope);
    longint want[5];
    @(negedge clk);
    pg_tag = make_tag(kind, symbol, bulk);
    repeat (TAG_LEAD - SLOPE_LEAD) @(negedge clk);
    ps_valid = 1'b1;
    ps_slope = 16'(slope);
    @(negedge clk);
    ps_valid = 1'b0;
    repeat (SLOPE_LEAD - 1) @(negedge clk);
    pg_valid   = 1'b1;
    pg_gain_re = 16'(gain_re);
    pg_gain_im = 16'(gain_im);
    pg_slope   = 16'(slope);
    track_update(kind, symbol, bulk, depth, gain_re, gain_im, slope, want);
    expected.push_back(want);
    updates++;
    if (kind == `PVL_TYPE_DATA && depth != 0 && symbol > 0) tracked++;
    if (kind == `PVL_TYPE_DATA && depth != 0 && symbol >= 64) steady++;
    @(negedge clk);
    pg_valid = 1'b0;
  endtask

  function automatic int clamp16(input int value);
    return value > 32767 ? 32767 : (value < -32768 ? -32768 : value);
  endfunction

  // One frame: HEADER, then DATA symbols whose delay ramps while the bulk
  // fraction follows a loop-like phase with slips and inserts
  task automatic run_frame(input int symbols, input int depth, input int noise, input bit extreme,
                           input int flush_after = -1, input int rate_limit = 2000);
    int bulk;
    int phase;
    int rate;
    int delay;
    int gain;
    int value_re;
    int value_im;
    int value_slope;
    cfg[`PVL_CFG_TRACK_DEPTH] = 6'(depth);
    $display("[%0d] frame: %0d DATA symbols, depth %0d, noise %0d%s", cycle, symbols, depth, noise,
             extreme ? ", extreme values" : "");
    send_pilots(`PVL_TYPE_HEADER, 0, 0, depth, 16384 + $urandom_range(200) - 100, $urandom_range(200) - 100,
                $urandom_range(4000) - 2000);
    repeat (LATENCY + 2) @(negedge clk);
    send_header(1 << $urandom_range(14, 8));
    phase = $urandom_range(16000) - 8000;
    rate = $urandom_range(2 * rate_limit) - rate_limit;
    delay = phase + $urandom_range(800) - 400;
    gain = 16384 + $urandom_range(4000) - 2000;
    for (int n = 0; n < symbols; n++) begin
      bulk = phase;
      while (bulk > 8192) bulk -= 16384;
      while (bulk < -8192) bulk += 16384;
      value_re = clamp16(gain + $urandom_range(2 * noise) - noise);
      value_im = clamp16($urandom_range(2 * noise) - noise);
      value_slope = clamp16(delay - phase + $urandom_range(2 * noise) - noise);
      if (extreme && $urandom_range(3) == 0) begin
        value_re = $urandom_range(1) ? 32767 : -32768;
        value_im = $urandom_range(1) ? 32767 : -32768;
        value_slope = $urandom_range(1) ? 32767 : -32768;
        saturated++;
      end
      send_pilots(`PVL_TYPE_DATA, n, bulk, depth, value_re, value_im, value_slope);
      repeat ($urandom_range(200)) @(negedge clk);
      if (n == flush_after) begin
        repeat (LATENCY + 2) @(negedge clk);
        flush = 1'b1;
        track_reset();
        @(negedge clk);
        flush = 1'b0;
        $display("[%0d] flush after DATA %0d", cycle, n);
      end
      delay += rate;
      phase += rate + $urandom_range(600) - 300;
    end
  endtask

  // DATA updates that each start from the state a flush clears
  // Reset and flush set the gain, offset and rate to zero, and an update past
  // DATA 0 keeps part of that state, so every output here depends on it.
  // The state has 8 bits below the output's LSB, so many updates are needed
  // before one lands where a wrong cleared value changes the rounding.
  task automatic run_cleared(input int count, input int depth);
    cfg[`PVL_CFG_TRACK_DEPTH] = 6'(depth);
    $display("[%0d] cleared state: %0d DATA updates after a flush each, depth %0d", cycle, count, depth);
    for (int i = 0; i < count; i++) begin
      repeat (LATENCY + 2) @(negedge clk);
      flush = 1'b1;
      track_reset();
      @(negedge clk);
      flush = 1'b0;
      send_pilots(`PVL_TYPE_DATA, 1 + $urandom_range(2 * depth), $urandom_range(16384) - 8192, depth,
                  $urandom_range(65535) - 32768, $urandom_range(65535) - 32768, $urandom_range(8000) - 4000);
    end
  endtask

  initial begin
    static int depths[8] = '{32, 16, 8, 0, 3, 63, 24, 32};
    track_reset();
    cfg[`PVL_CFG_TRACK_DEPTH] = 6'd32;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    $display("tb_eq_track: frames at every depth class");
    foreach (depths[i]) run_frame(i == 0 ? 90 : 20 + $urandom_range(60), depths[i], 300, 1'b0);

    $display("tb_eq_track: noisy and saturating raw values");
    run_frame(70, 32, 12000, 1'b0);
    run_frame(40, 8, 2000, 1'b1);

    // Fast ramps turn the kept average by a large angle at every update
    $display("tb_eq_track: fast delay ramps");
    run_frame(60, 32, 300, 1'b0, -1, 16000);
    run_frame(40, 8, 3000, 1'b0, -1, 30000);

    $display("tb_eq_track: flush in the middle of a frame");
    run_frame(30, 16, 500, 1'b0, 12);
    run_frame(50, 32, 300, 1'b0);

    $display("tb_eq_track: updates from the cleared state");
    run_cleared(1500, 32);

    repeat (LATENCY + 5) @(negedge clk);
    $display("tb_eq_track: %0d updates, %0d checked, %0d tracked, %0d past the floor, %0d saturating",
             updates, checked, tracked, steady, saturated);
    if (checked != updates) begin
      $error("tb_eq_track: %0d of %0d updates left no output", updates - checked, updates);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
