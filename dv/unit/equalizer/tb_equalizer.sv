// Equalizer unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_equalizer;

`ifdef PVL_ACO
  localparam ACO_BUILD = 1;
`else
  localparam ACO_BUILD = 0;
`endif
  localparam LATENCY = 44;
  localparam WATCHDOG_CYCLES = 400000;
  localparam real PI = 3.14159265358979323846;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   flush = 1'b0;
  logic                   s_valid = 1'b0;
  logic [   `PVL_K_W-1:0] s_k = '0;
  logic [           15:0] s_y_re = '0;
  logic [           15:0] s_y_im = '0;
  logic [           15:0] s_h_re = '0;
  logic [           15:0] s_h_im = '0;
  logic [           15:0] s_noise = '0;
  logic                   s_first = 1'b0;
  logic                   s_last = 1'b0;
  logic [`PVL_STAG_W-1:0] s_tag = '0;
  logic                   pg_valid = 1'b0;
  logic [           15:0] pg_gain_re = '0;
  logic [           15:0] pg_gain_im = '0;
  logic [           15:0] pg_slope = '0;
  logic [ `PVL_CFG_W-1:0] cfg = '0;
  logic                   clip_valid;
  logic [           15:0] clip_ratio;
  logic [`PVL_STAG_W-1:0] clip_tag;
  logic                   m_valid;
  logic [   `PVL_K_W-1:0] m_k;
  logic [           15:0] m_re;
  logic [           15:0] m_im;
  logic [           15:0] m_snr;
  logic                   m_first;
  logic                   m_last;
  logic [`PVL_STAG_W-1:0] m_tag;

  always #0.9375 clk = ~clk;

  pvl_equalizer #(
      .ACO_BUILD(ACO_BUILD)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .cfg_new   (cfg),
      .cfg_old   ('0),
      .cfg_epoch (1'b0),
      .mv_valid  (1'b0),
      .mv_mean   (16'd0),
      .mv_var    (32'd0),
      .mv_tag    ('0),
      .s_valid   (s_valid),
      .s_k       (s_k),
      .s_y_re    (s_y_re),
      .s_y_im    (s_y_im),
      .s_h_re    (s_h_re),
      .s_h_im    (s_h_im),
      .s_noise   (s_noise),
      .s_first   (s_first),
      .s_last    (s_last),
      .s_tag     (s_tag),
      .pg_valid  (pg_valid),
      .pg_gain_re(pg_gain_re),
      .pg_gain_im(pg_gain_im),
      .pg_slope  (pg_slope),
      .m_valid   (m_valid),
      .m_k       (m_k),
      .m_re      (m_re),
      .m_im      (m_im),
      .m_snr     (m_snr),
      .m_first   (m_first),
      .m_last    (m_last),
      .m_tag     (m_tag),
      .clip_valid(clip_valid),
      .clip_ratio(clip_ratio),
      .clip_tag  (clip_tag)
  );

  // Expected bins, in order
  typedef struct {
    longint                 due;
    int                     k;
    bit                     first;
    bit                     last;
    logic [`PVL_STAG_W-1:0] tag;
    real                    eq_re;
    real                    eq_im;
    real                    snr;
    real                    heff;
    bit                     zero;
    bit                     saturated;
    logic [15:0]            inputs[7];
  } expect_t;

  expect_t expected        [$];
  longint  cycle = 0;
  int      checked = 0;
  int      errors = 0;
  real     worst_eq = 0.0;
  real     worst_snr = 0.0;
  bit      cleared = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic real to_signed16(input logic [15:0] value);
    return $itor($signed(value));
  endfunction

  // Value of the SNR float
  function automatic real snr_value(input logic [15:0] value);
    if (value[15:11] == 5'd0) return 0.0;
    return (1.0 + value[10:0] / 2048.0) * 2.0 ** (int'(value[15:11]) - 8);
  endfunction

  // Noise with the estimation error of the smoothing window, as specified
  function automatic longint noise_total(input int k, input logic [15:0] noise);
    int index, count, width, top;
    longint recip;
    if (!cfg[`PVL_CFG_MMSE_EN]) return longint'(noise);
    width = int'(cfg[`PVL_CFG_SMOOTH]);
    index = (ACO_BUILD != 0) ? (k - 1) / 2 : k - 1;
    top   = (ACO_BUILD != 0) ? 255 : 510;
    count = ((index < width) ? index : width) + (((top - index) < width) ? (top - index) : width) + 1;
    recip = longint'($floor(32768.0 / count + 0.5));
    return longint'(noise) + ((longint'(noise) * recip + 32768) >>> 16);
  endfunction

  // Double-precision reference of one bin
  function automatic expect_t reference(
      input int k, input logic [15:0] yr, input logic [15:0] yi, input logic [15:0] hr,
      input logic [15:0] hi, input logic [15:0] noise, input logic [15:0] gr, input logic [15:0] gi,
      input logic [15:0] slope, input logic [15:0] bulk);
    expect_t e;
    real g_re, g_im, tau, phi, w_re, w_im, c_re, c_im, power, y_re, y_im;
    g_re = to_signed16(gr) / 16384.0;
    g_im = to_signed16(gi) / 16384.0;
    tau = (to_signed16(slope) + to_signed16(bulk)) / 16384.0;
    phi = -2.0 * PI * k * tau / 1024.0;
    w_re = g_re * $cos(phi) - g_im * $sin(phi);
    w_im = g_re * $sin(phi) + g_im * $cos(phi);
    c_re = to_signed16(hr) * w_re - to_signed16(hi) * w_im;
    c_im = to_signed16(hr) * w_im + to_signed16(hi) * w_re;
    power = c_re * c_re + c_im * c_im;
    y_re = to_signed16(yr);
    y_im = to_signed16(yi);
    e.heff = $sqrt(power);
    e.saturated = (c_re > 32767.0 || c_re < -32768.0 || c_im > 32767.0 || c_im < -32768.0);
    e.inputs = '{yr, yi, hr, hi, noise, gr, gi};
    e.zero = (ACO_BUILD != 0 && k % 2 == 0) || e.heff < 0.5;
    if (!e.zero) begin
      e.eq_re = 4096.0 * (y_re * c_re + y_im * c_im) / power;
      e.eq_im = 4096.0 * (y_im * c_re - y_re * c_im) / power;
      e.snr   = (noise == 0) ? 1.0e12 : power / (16.0 * noise_total(k, noise));
    end else begin
      e.eq_re = 0.0;
      e.eq_im = 0.0;
      e.snr   = 0.0;
    end
    return e;
  endfunction

  // Check every output bin against the reference and the fixed latency
  always @(posedge clk) begin
    if (m_valid) begin
      expect_t e;
      real bound_eq, bound_snr, err_re, err_im, clamp_re, clamp_im, want_snr;
      if (expected.size() == 0) begin
        $error("output bin k=%0d with nothing expected", m_k);
        errors++;
      end else begin
        e = expected.pop_front();
        if (cycle != e.due) begin
          $error("bin k=%0d left at cycle %0d, expected %0d", e.k, cycle, e.due);
          errors++;
        end
        if (m_k != e.k || m_first != e.first || m_last != e.last || m_tag != e.tag) begin
          $error("sideband mismatch at k=%0d: got k=%0d first=%b last=%b", e.k, m_k, m_first,
                 m_last);
          errors++;
        end
        if (e.zero) begin
          if (m_re != 0 || m_im != 0 || m_snr != 0) begin
            $error("k=%0d should be zero, got %0d %0d snr %0d", e.k, $signed(m_re), $signed(m_im),
                   m_snr);
            errors++;
          end
        end else if (e.saturated) begin
          // The effective channel clips, so only the sideband is checked.
        end else begin
          // The bound covers the rounding of Heff (half an LSB on each axis),
          // the Q2.14 weight, the reciprocal and the final rounding.
          clamp_re = (e.eq_re > 32767.0) ? 32767.0 : (e.eq_re < -32768.0) ? -32768.0 : e.eq_re;
          clamp_im = (e.eq_im > 32767.0) ? 32767.0 : (e.eq_im < -32768.0) ? -32768.0 : e.eq_im;
          bound_eq = 1.0 +
              $sqrt(e.eq_re * e.eq_re + e.eq_im * e.eq_im) * (0.75 / e.heff + 2.0 ** -12);
          err_re = to_signed16(m_re) - clamp_re;
          err_im = to_signed16(m_im) - clamp_im;
          if (err_re > bound_eq || -err_re > bound_eq || err_im > bound_eq || -err_im > bound_eq) begin
            $error(
                "k=%0d eq %0d %0d, reference %f %f, bound %f, inputs y %0d %0d h %0d %0d n %0d g %0d %0d",
                e.k, $signed(m_re), $signed(m_im), e.eq_re, e.eq_im, bound_eq,
                $signed(e.inputs[0]), $signed(e.inputs[1]), $signed(e.inputs[2]),
                $signed(e.inputs[3]), e.inputs[4], $signed(e.inputs[5]), $signed(e.inputs[6]));
            errors++;
          end
          if (bound_eq > 0.0 && (err_re / bound_eq > worst_eq)) worst_eq = err_re / bound_eq;
          // The float covers 2^-6 to 2^24; the inverse SNR has a 2^-30 LSB.
          want_snr  = (e.snr > 2.0 ** 24) ? 2.0 ** 24 : (e.snr < 2.0 ** -6) ? 2.0 ** -6 : e.snr;
          bound_snr = e.snr * (2.0 ** -10 + 2.4 / e.heff) + e.snr * e.snr * 2.0 ** -29;
          if (e.snr > 2.0 ** 24 * 1.01) begin
            if (m_snr != 16'hFFFF) begin
              $error("k=%0d snr %h, reference %e should saturate", e.k, m_snr, e.snr);
              errors++;
            end
          end else if (e.snr >= 2.0 ** -5 && e.snr <= 2.0 ** 23) begin
            if ((snr_value(m_snr) - want_snr) > bound_snr || (want_snr - snr_value(m_snr)) > bound_snr) begin
              $error("k=%0d snr %e (%h), reference %e, bound %e", e.k, snr_value(m_snr), m_snr, e.snr,
                     bound_snr);
              errors++;
            end
            if (bound_snr > 0.0 && ((snr_value(m_snr) - want_snr) / bound_snr > worst_snr))
              worst_snr = (snr_value(m_snr) - want_snr) / bound_snr;
          end
        end
        checked++;
      end
    end
  end

  // Present the pilot values of the next symbol
  task automatic send_pilot(input logic [15:0] gr, input logic [15:0] gi, input logic [15:0] slope);
    @(negedge clk);
    cleared    = 1'b0;
    pg_valid   = 1'b1;
    pg_gain_re = gr;
    pg_gain_im = gi;
    pg_slope   = slope;
    @(negedge clk);
    pg_valid = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  // Random complex value of a given magnitude range
  function automatic logic [15:0] random16(input int limit);
    int value;
    value = $urandom_range(2 * limit) - limit;
    return value[15:0];
  endfunction

  // One symbol of bins at four in five clocks
  typedef enum int {
    MODE_RANDOM,
    MODE_WEAK,
    MODE_CONSTELLATION,
    MODE_SPECIAL,
    MODE_SWEEP
  } mode_t;

  task automatic send_symbol(input mode_t mode, input logic [15:0] gr, input logic [15:0] gi,
                             input logic [15:0] slope, input logic [15:0] bulk, input int symbol);
    for (int k = 1; k < 512; k++) begin
      expect_t e;
      logic [15:0] yr, yi, hr, hi, noise;
      real x_re, x_im, phi, c_re, c_im, g_re, g_im, w_re, w_im;
      if (k % 5 == 0) @(negedge clk);
      case (mode)
        MODE_WEAK: begin
          hr    = random16(40);
          hi    = random16(40);
          yr    = random16(60);
          yi    = random16(60);
          noise = $urandom_range(5);
        end
        MODE_CONSTELLATION: begin
          // Y is a 16-QAM point through the effective channel, so the output
          // must land on the point.
          hr = random16(6000);
          hi = random16(6000);
          x_re = (2.0 * $urandom_range(3) - 3.0) / $sqrt(10.0);
          x_im = (2.0 * $urandom_range(3) - 3.0) / $sqrt(10.0);
          g_re = to_signed16(gr) / 16384.0;
          g_im = to_signed16(gi) / 16384.0;
          phi = -2.0 * PI * k * (to_signed16(slope) + to_signed16(bulk)) / 16384.0 / 1024.0;
          w_re = g_re * $cos(phi) - g_im * $sin(phi);
          w_im = g_re * $sin(phi) + g_im * $cos(phi);
          c_re = to_signed16(hr) * w_re - to_signed16(hi) * w_im;
          c_im = to_signed16(hr) * w_im + to_signed16(hi) * w_re;
          yr = 16'($rtoi(c_re * x_re - c_im * x_im));
          yi = 16'($rtoi(c_re * x_im + c_im * x_re));
          noise = $urandom_range(200) + 1;
        end
        MODE_SPECIAL: begin
          hr    = (k % 3 == 0) ? 16'd0 : random16(3000);
          hi    = (k % 3 == 0) ? 16'd0 : random16(3000);
          yr    = random16(3000);
          yi    = random16(3000);
          noise = (k % 3 == 1) ? 16'd0 : 16'hFFFF;
          if (k % 7 == 0) begin
            hr = 16'h8000;
            hi = 16'h8000;
          end
        end
        MODE_SWEEP: begin
          // SNR from -5 to 70 dB over the symbol
          real target, amplitude;
          target    = 10.0 ** ((75.0 * k / 511.0 - 5.0) / 10.0);
          amplitude = 300.0 + 40.0 * k;
          hr        = 16'($rtoi(amplitude));
          hi        = random16(200);
          yr        = random16(20000);
          yi        = random16(20000);
          c_re      = amplitude * amplitude / (16.0 * target);
          noise     = (c_re < 1.0) ? 16'd1 : (c_re > 65535.0) ? 16'hFFFF : 16'($rtoi(c_re + 0.5));
        end
        default: begin
          hr    = random16(32767);
          hi    = random16(32767);
          yr    = random16(32767);
          yi    = random16(32767);
          noise = $urandom_range(65535);
        end
      endcase
      s_valid                 = 1'b1;
      s_k                     = k[8:0];
      s_y_re                  = yr;
      s_y_im                  = yi;
      s_h_re                  = hr;
      s_h_im                  = hi;
      s_noise                 = noise;
      s_first                 = (k == 1);
      s_last                  = (k == 511);
      s_tag                   = '0;
      s_tag[`PVL_STAG_BULK]   = bulk;
      s_tag[`PVL_STAG_SYMBOL] = symbol[10:0];
      s_tag[`PVL_STAG_TYPE]   = `PVL_TYPE_DATA;
      // A reset or flush clears the pilot values, so the rest of the
      // symbol sees a zero gain.
      if (cleared) e = reference(k, yr, yi, hr, hi, noise, 16'd0, 16'd0, 16'd0, bulk);
      else e = reference(k, yr, yi, hr, hi, noise, gr, gi, slope, bulk);
      e.due   = cycle + LATENCY;
      e.k     = k;
      e.first = (k == 1);
      e.last  = (k == 511);
      e.tag   = s_tag;
      if (mode == MODE_CONSTELLATION && !e.zero) begin
        if ((e.eq_re - 4096.0 * x_re) > 40.0 || (4096.0 * x_re - e.eq_re) > 40.0) begin
          $error("reference disagrees with the constellation point at k=%0d", k);
          errors++;
        end
      end
      expected.push_back(e);
      @(negedge clk);
      s_valid = 1'b0;
    end
    repeat (80) @(negedge clk);
  endtask

  initial begin
    logic [15:0] gr, gi, slope, bulk;
    $display("tb_equalizer: ACO_BUILD=%0d", ACO_BUILD);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    $display("unity gain, no timing offset");
    send_pilot(16'd16384, 16'd0, 16'd0);
    send_symbol(MODE_RANDOM, 16'd16384, 16'd0, 16'd0, 16'd0, 0);

    $display("bulk fraction rotation with 16-QAM points");
    send_pilot(16'd16384, 16'd0, 16'd0);
    send_symbol(MODE_CONSTELLATION, 16'd16384, 16'd0, 16'd0, 16'sd6062, 1);
    send_pilot(16'd16384, 16'd0, 16'd0);
    send_symbol(MODE_CONSTELLATION, 16'd16384, 16'd0, 16'd0, -16'sd16000, 2);

    $display("gain, slope and bulk together");
    for (int symbol = 3; symbol < 9; symbol++) begin
      gr    = random16(30000);
      gi    = random16(30000);
      slope = random16(3000);
      bulk  = random16(16000);
      send_pilot(gr, gi, slope);
      send_symbol((symbol % 2) ? MODE_RANDOM : MODE_CONSTELLATION, gr, gi, slope, bulk, symbol);
    end

    $display("SNR sweep from -5 to 70 dB");
    send_pilot(16'd16384, 16'd0, 16'd0);
    send_symbol(MODE_SWEEP, 16'd16384, 16'd0, 16'd0, 16'd0, 20);

    $display("estimation error of the smoothing window with MMSE_EN set");
    for (int width = 0; width < 8; width += 3) begin
      cfg = '0;
      cfg[`PVL_CFG_MMSE_EN] = 1'b1;
      cfg[`PVL_CFG_SMOOTH] = 3'(width);
      send_pilot(16'd16384, 16'd0, 16'd0);
      send_symbol((width == 3) ? MODE_SWEEP : MODE_RANDOM, 16'd16384, 16'd0, 16'd0, 16'd0, 21 + width);
    end
    cfg[`PVL_CFG_SMOOTH] = 3'd7;
    send_pilot(16'd16384, 16'd0, 16'd0);
    send_symbol(MODE_CONSTELLATION, 16'd16384, 16'd0, 16'd0, 16'd0, 30);
    cfg = '0;

    $display("weak channel and low noise");
    send_pilot(16'd16384, 16'd0, 16'd0);
    send_symbol(MODE_WEAK, 16'd16384, 16'd0, 16'd0, 16'd0, 9);

    $display("zero channel, zero noise and full-scale corners");
    send_pilot(16'd12000, -16'sd9000, 16'd77);
    send_symbol(MODE_SPECIAL, 16'd12000, -16'sd9000, 16'd77, 16'd300, 10);

    $display("reset in the middle of a symbol");
    fork
      send_symbol(MODE_RANDOM, 16'd12000, -16'sd9000, 16'd77, 16'd300, 11);
      begin
        repeat (200) @(posedge clk);
        #0.1 rst_n = 1'b0;
        @(posedge clk);
        #0.1 expected.delete();
        cleared = 1'b1;
        rst_n   = 1'b1;
      end
    join
    expected.delete();
    repeat (40) @(negedge clk);

    $display("pilot values after reset and the first symbol");
    send_pilot(16'd20000, 16'd5000, -16'sd500);
    send_symbol(MODE_CONSTELLATION, 16'd20000, 16'd5000, -16'sd500, 16'd1000, 12);

    $display("flush in the middle of a symbol");
    fork
      send_symbol(MODE_RANDOM, 16'd20000, 16'd5000, -16'sd500, 16'd1000, 13);
      begin
        repeat (300) @(posedge clk);
        #0.1 flush = 1'b1;
        @(posedge clk);
        #0.1 expected.delete();
        cleared = 1'b1;
        flush   = 1'b0;
      end
    join
    expected.delete();
    send_pilot(16'd16384, 16'd0, 16'd0);
    send_symbol(MODE_RANDOM, 16'd16384, 16'd0, 16'd0, 16'd0, 14);

    // Pulse flush with nonblocking assignments, as the register file does.
    // It then falls before the assertions of that clock are evaluated, so
    // they do not disable an attempt that starts with the bin.
    $display("flush in the clock that presents a bin");
    send_pilot(16'd20000, -16'sd3000, 16'sd250);
    fork
      send_symbol(MODE_RANDOM, 16'd20000, -16'sd3000, 16'sd250, -16'sd700, 15);
      begin
        @(posedge clk iff (s_valid && s_k == 9'd200));
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        if (!(s_valid && s_k == 9'd201)) begin
          $error("no bin presented with the flush");
          errors++;
        end
        #0.1 expected.delete();
        cleared = 1'b1;
      end
    join
    expected.delete();
    send_pilot(16'd16384, 16'd0, 16'd0);
    send_symbol(MODE_CONSTELLATION, 16'd16384, 16'd0, 16'd0, 16'd500, 16);

    repeat (100) @(negedge clk);
    if (expected.size() != 0) begin
      $error("%0d bins never left the equalizer", expected.size());
      errors++;
    end
    $display("checked %0d bins, worst error against bound: eq %f, snr %f", checked, worst_eq,
             worst_snr);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
