// Equalizer unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_equalizer;

  import "DPI-C" function int eq_clip_frame(
    input longint power_sum,
    input longint band_sum,
    input longint noise_sum,
    input int aco
  );
  import "DPI-C" function int eq_clip_train(
    input longint variance,
    input int upper,
    input int lower,
    input int bias
  );
  import "DPI-C" function void eq_clip_data(
    input longint variance,
    input int upper,
    input int lower,
    input int bias,
    input int mmse,
    output int ratio,
    output longint kq
  );
  import "DPI-C" function int eq_clip_bound_misses();
  import "DPI-C" function real eq_clip_worst_alpha();
  import "DPI-C" function real eq_clip_worst_clip();
  import "DPI-C" function real eq_clip_worst_ratio();
  import "DPI-C" function int pvl_model_fixed_equalize_bulk(
    input int k,
    input int y_re,
    input int y_im,
    input int h_re,
    input int h_im,
    input int noise,
    input int gain_re,
    input int gain_im,
    input int slope,
    input int bulk,
    output int eq_re,
    output int eq_im
  );

`ifdef PVL_ACO
  localparam ACO_BUILD = 1;
`else
  localparam ACO_BUILD = 0;
`endif
  localparam LATENCY = 48;
  localparam WATCHDOG_CYCLES = 400000;
  localparam real PI = 3.14159265358979323846;

`include "../shared/tb_random.svh"
  tb_random random;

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
  logic                   mv_valid = 1'b0;
  logic [           31:0] mv_var = '0;
  logic [`PVL_STAG_W-1:0] mv_tag = '0;
  logic [ `PVL_CFG_W-1:0] cfg = '0;
  logic [           23:0] sco_rate = '0;
  longint                 rate_square = 0;
  bit                     rate_negative = 1'b0;
  logic [            2:0] rate_kind = '0;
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
      .mv_valid  (mv_valid),
      .mv_mean   (16'd0),
      .mv_var    (mv_var),
      .mv_tag    (mv_tag),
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
      .pg_gain_var (30'd0),
      .pg_slope_var(30'd0),
      .sco_rate  (sco_rate),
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
    real                    heff_re;
    real                    heff_im;
    bit                     zero;
    bit                     saturated;
    logic [15:0]            inputs[7];
    bit                     exact;
    logic [15:0]            model_re;
    logic [15:0]            model_im;
    logic [15:0]            model_snr;
    logic [15:0]            slope;
    logic [15:0]            bulk;
  } expect_t;

  expect_t expected        [$];
  longint  header_power = 0;
  longint  header_band = 0;
  longint  header_noise = 0;
  longint  header_done = 0;
  int      clip_ratios   [$];
  longint  clip_terms    [$];
  longint  clip_cycles   [$];
  logic [`PVL_STAG_W-1:0] clip_tags[$];
  longint  cycle = 0;
  int      checked = 0;
  int      errors = 0;
  real     worst_eq = 0.0;
  real     worst_snr = 0.0;
  int      clips_checked = 0;
  int      test_rates[3] = '{107374, -128849, 21475};
  longint  worst_clip_delay = 0;
  bit      cleared = 1'b0;
  int      strong_compared = 0;
  int      strong_differ = 0;
  int      strong_saturated = 0;
  int      strong_scale[5] = '{0, 0, 0, 0, 0};

  // Directed bins of the next strong-channel symbol, in k order
  typedef struct {
    int          k;
    logic [15:0] yr;
    logic [15:0] yi;
    logic [15:0] hr;
    logic [15:0] hi;
  } directed_t;

  directed_t directed[$];

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // Check the rate slots after a reset or flush clock edge
  // Every header bin reads the header's squared rate after its first bin has
  // written it, so its cleared value is checked here and not at the output.
  bit rate_clear_edge = 1'b0;

  always @(posedge clk) rate_clear_edge <= !rst_n || flush;

  always @(negedge clk) begin
    if (rate_clear_edge) begin
      if (dut.rate_header_reg !== '0 || dut.rate_slot_reg[0] !== '0 || dut.rate_slot_reg[1] !== '0 ||
          dut.rate_negative_slot_reg !== 2'b00) begin
        $error("rate slots not cleared by reset or flush: header sr %0d, slot sr %0d %0d, sign %b",
               dut.rate_header_reg, dut.rate_slot_reg[0], dut.rate_slot_reg[1], dut.rate_negative_slot_reg);
        errors++;
      end
    end
  end

  function automatic real magnitude(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real to_signed16(input logic [15:0] value);
    return $itor($signed(value));
  endfunction

  // Value of the SNR float
  function automatic real snr_value(input logic [15:0] value);
    if (value[15:11] == 5'd0) return 0.0;
    return (1.0 + value[10:0] / 2048.0) * 2.0 ** (value[15:11] - 8.0);
  endfunction

  // Farrow subfilter 1 of the resampler, to form the interpolation error independently
  `include "pvl_farrow_coeffs.vh"

  // round(16 M2 |a1(k)|^2) from the quantized subfilter 1
  function automatic longint interp_entry(input int k);
    real w, response;
    w = 2.0 * PI * k / 1024.0;
    response = 2.0 * 16.0 / (2.0 ** FARROW_FRAC1) * (FARROW_C1_1 * $sin(w) + FARROW_C1_2 * $sin(2.0 * w) +
                                                    FARROW_C1_3 * $sin(3.0 * w) + FARROW_C1_4 * $sin(4.0 * w));
    return longint'($floor(16.0 * (1024.0 * 1024.0 - 1.0) / 12.0 * (response - w) * (response - w) + 0.5));
  endfunction

  // Drift leakage tables of the specification, from their generator
  `include "pvl_eq_leak_table.vh"

  // Table of the rate term of a bin, as specified
  function automatic longint rate_table(input int k);
    logic [9:0] index;
    index = {(rate_kind == `PVL_TYPE_DATA) && rate_negative, 9'(k)};
    if (rate_kind == `PVL_TYPE_DATA)
      return interp_entry(k) + longint'((ACO_BUILD != 0) ? leak_residual_aco(index) : leak_residual_dco(index));
    if (rate_kind == `PVL_TYPE_HEADER)
      return longint'((ACO_BUILD != 0) ? header_drift_aco(index) : header_drift_dco(index));
    return 0;
  endfunction

  // Squared rate of a symbol, as specified
  function automatic longint square_rate(input logic [23:0] rate);
    longint magnitude, square;
    if (!cfg[`PVL_CFG_MMSE_EN] || !cfg[`PVL_CFG_SCO_EN]) return 0;
    magnitude = (rate[23]) ? -longint'($signed(rate)) : longint'(rate);
    square = (magnitude * magnitude) >>> 18;
    return (square > 262143) ? 262143 : square;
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
      input logic [15:0] slope, input logic [15:0] bulk, input int ratio = 16384,
      input longint kq = 0);
    expect_t e;
    real g_re, g_im, tau, phi, w_re, w_im, c_re, c_im, power, y_re, y_im;
    g_re = to_signed16(gr) / 16384.0;
    g_im = to_signed16(gi) / 16384.0;
    tau = (to_signed16(slope) + to_signed16(bulk)) / 16384.0;
    phi = -2.0 * PI * k * tau / 1024.0;
    w_re = g_re * $cos(phi) - g_im * $sin(phi);
    w_im = g_re * $sin(phi) + g_im * $cos(phi);
    // The rotated gain saturates to 16 bits, as specified
    w_re = (w_re > 32767.0 / 16384.0) ? 32767.0 / 16384.0 : (w_re < -2.0) ? -2.0 : w_re;
    w_im = (w_im > 32767.0 / 16384.0) ? 32767.0 / 16384.0 : (w_im < -2.0) ? -2.0 : w_im;
    // Scale the weight by the clip ratio, saturated to Q2.22 as specified
    w_re = w_re * ratio / 16384.0;
    w_im = w_im * ratio / 16384.0;
    w_re = (w_re > 2.0 - 2.0 ** -22) ? 2.0 - 2.0 ** -22 : (w_re < -2.0) ? -2.0 : w_re;
    w_im = (w_im > 2.0 - 2.0 ** -22) ? 2.0 - 2.0 ** -22 : (w_im < -2.0) ? -2.0 : w_im;
    c_re = to_signed16(hr) * w_re - to_signed16(hi) * w_im;
    c_im = to_signed16(hr) * w_im + to_signed16(hi) * w_re;
    power = c_re * c_re + c_im * c_im;
    y_re = to_signed16(yr);
    y_im = to_signed16(yi);
    e.heff = $sqrt(power);
    e.heff_re = c_re;
    e.heff_im = c_im;
    e.saturated = (c_re > 32767.0 || c_re < -32768.0 || c_im > 32767.0 || c_im < -32768.0);
    e.inputs = '{yr, yi, hr, hi, noise, gr, gi};
    e.zero = (ACO_BUILD != 0 && k % 2 == 0) || e.heff < 0.5;
    if (!e.zero) begin
      e.eq_re = 4096.0 * (y_re * c_re + y_im * c_im) / power;
      e.eq_im = 4096.0 * (y_im * c_re - y_re * c_im) / power;
      if (noise == 0 && kq == 0) e.snr = 1.0e12;
      else e.snr = 1.0 / ($itor(kq + ((rate_table(k) * rate_square) >>> 16)) * 2.0 ** -30 +
                          16.0 * noise_total(k, noise) / power);
    end else begin
      e.eq_re = 0.0;
      e.eq_im = 0.0;
      e.snr   = 0.0;
    end
    return e;
  endfunction

  // Note the first reset clock
  // The outputs hold their start-up values until the first clock edge in
  // reset, so bins are checked only after that edge.
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Check every output bin against the reference and the fixed latency
  always @(posedge clk) begin
    if (reset_seen && m_valid) begin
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
        if (e.exact) begin
          strong_compared++;
          if (e.model_re == 16'h7FFF || e.model_re == 16'h8000 || e.model_im == 16'h7FFF ||
              e.model_im == 16'h8000)
            strong_saturated++;
          if (m_re !== e.model_re || m_im !== e.model_im || m_snr !== e.model_snr) begin
            $error("k=%0d eq %0d %0d snr %h, model %0d %0d snr %h, inputs y %0d %0d h %0d %0d n %0d g %0d %0d slope %0d bulk %0d",
                   e.k, $signed(m_re), $signed(m_im), m_snr, $signed(e.model_re), $signed(e.model_im),
                   e.model_snr, $signed(e.inputs[0]), $signed(e.inputs[1]), $signed(e.inputs[2]),
                   $signed(e.inputs[3]), e.inputs[4], $signed(e.inputs[5]), $signed(e.inputs[6]),
                   $signed(e.slope), $signed(e.bulk));
            strong_differ++;
            errors++;
          end
        end
        checked++;
      end
    end
  end

  // Collect the clip unit's pulses
  always @(posedge clk) begin
    if (reset_seen && clip_valid) begin
      clip_ratios.push_back(int'(clip_ratio));
      clip_terms.push_back(longint'(dut.eq_clip_kq));
      clip_cycles.push_back(cycle);
      clip_tags.push_back(clip_tag);
    end
  end

  // Present the window variance of one symbol
  task automatic send_variance(input logic [2:0] kind, input int symbol, input longint variance);
    @(negedge clk);
    mv_valid = 1'b1;
    mv_var = 32'(variance);
    mv_tag = '0;
    mv_tag[`PVL_STAG_TYPE] = kind;
    mv_tag[`PVL_STAG_SYMBOL] = 11'(symbol);
    @(negedge clk);
    mv_valid = 1'b0;
  endtask

  // Wait for one clip pulse and check it against the model
  task automatic expect_clip(input logic [2:0] kind, input int symbol, input int ratio,
                             input longint kq, input longint start, input int limit,
                             output int got_ratio, output longint got_kq);
    int waited = 0;
    while (clip_ratios.size() == 0 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    got_ratio = 16384;
    got_kq = 0;
    if (clip_ratios.size() == 0) begin
      $error("no clip pulse for symbol %0d", symbol);
      errors++;
      return;
    end
    got_ratio = clip_ratios.pop_front();
    got_kq = clip_terms.pop_front();
    if (clip_tags[0][`PVL_STAG_TYPE] != kind || clip_tags[0][`PVL_STAG_SYMBOL] != 11'(symbol)) begin
      $error("clip pulse for type %0d symbol %0d, expected %0d %0d", clip_tags[0][`PVL_STAG_TYPE],
             clip_tags[0][`PVL_STAG_SYMBOL], kind, symbol);
      errors++;
    end
    if (clip_cycles[0] - start > limit) begin
      $error("clip pulse of symbol %0d %0d clocks after its start, limit %0d", symbol,
             clip_cycles[0] - start, limit);
      errors++;
    end
    if (clip_cycles[0] - start > worst_clip_delay) worst_clip_delay = clip_cycles[0] - start;
    void'(clip_tags.pop_front());
    void'(clip_cycles.pop_front());
    if (got_ratio != ratio || got_kq != kq) begin
      $error("symbol %0d: clip ratio %0d term %0d, model %0d %0d", symbol, got_ratio, got_kq, ratio, kq);
      errors++;
    end
    clips_checked++;
  endtask

  // One frame through the clip unit: training variances, HEADER bins, DATA symbols
  task automatic clip_frame(input int scale, input int upper, input int lower, input int bias,
                            input bit mmse, input longint train_var, input longint data_var[],
                            input bit early_data);
    int ratio, got_ratio;
    longint kq, got_kq, start;
    cfg = '0;
    cfg[`PVL_CFG_MMSE_EN] = mmse;
    cfg[`PVL_CFG_SMOOTH] = 3'd2;
    cfg[`PVL_CFG_CLIP_HIGH] = 16'(upper);
    cfg[`PVL_CFG_CLIP_LOW] = 16'(lower);
    cfg[`PVL_CFG_BIAS] = 16'(bias);
    header_power = 0;
    header_band = 0;
    header_noise = 0;
    send_variance(`PVL_TYPE_TRAIN1, 0, train_var);
    send_variance(`PVL_TYPE_TRAIN2, 0, train_var + 3);
    send_variance(`PVL_TYPE_HEADER, 0, train_var * 4);
    start = cycle;
    expect_clip(`PVL_TYPE_HEADER, 0, 16384, 0, start, 2, got_ratio, got_kq);
    send_pilot(16'd16384, 16'd0, 16'd0);
    fork
      send_symbol(MODE_CHANNEL, 16'd16384, 16'd0, 16'd0, 16'd0, 0, 16384, 0, `PVL_TYPE_HEADER, scale);
      if (early_data) begin
        repeat (300) @(negedge clk);
        send_variance(`PVL_TYPE_DATA, 0, data_var[0]);
      end
    join
    void'(eq_clip_frame(header_power, header_band, header_noise, ACO_BUILD));
    void'(eq_clip_train((2 * train_var + 3 + 1) / 2, upper, lower, bias));
    for (int n = 0; n < data_var.size(); n++) begin
      if (n > 0 || !early_data) begin
        send_variance(`PVL_TYPE_DATA, n, data_var[n]);
        start = cycle;
      end else begin
        start = header_done;
      end
      eq_clip_data(data_var[n], upper, lower, bias, mmse, ratio, kq);
      expect_clip(`PVL_TYPE_DATA, n, ratio, kq, start, (n == 0 && early_data) ? 300 : 250, got_ratio,
                  got_kq);
      send_pilot(16'd15000, 16'd2000, 16'd40);
      send_symbol(MODE_RANDOM, 16'd15000, 16'd2000, 16'd40, 16'd0, n, got_ratio, got_kq);
    end
    cfg = '0;
  endtask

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
    value = random.range(2 * limit) - limit;
    return value[15:0];
  endfunction

  // Queue a directed bin for the next strong-channel symbol
  task automatic add_directed(input int k, input logic [15:0] hr, input logic [15:0] hi,
                              input logic [15:0] yr, input logic [15:0] yi);
    directed_t bin;
    bin.k  = k;
    bin.hr = hr;
    bin.hi = hi;
    bin.yr = yr;
    bin.yi = yi;
    directed.push_back(bin);
  endtask

  // Scale q of the rounded channel, 4 for any q above 3
  function automatic int channel_scale(input real re, input real im);
    longint value[2];
    longint bits;
    int     q;
    value[0] = longint'($floor(re + 0.5));
    value[1] = longint'($floor(im + 0.5));
    bits = 0;
    foreach (value[i]) begin
      if (value[i] > 32767) value[i] = 32767;
      if (value[i] < -32768) value[i] = -32768;
      bits |= (value[i] < 0) ? -value[i] - 1 : value[i];
    end
    q = 15 - $clog2(bits + 1);
    return (q > 4) ? 4 : q;
  endfunction

  // One bin of a strong channel
  // A queued directed bin for k is taken as it is. Otherwise the larger axis of
  // the target Heff has a bit length of 12 to 15 (q = 3 to 0) with a random
  // sign, and H is the target divided by the symbol's rotated gain.
  function automatic void strong_bin(input int k, input logic [15:0] gr, input logic [15:0] gi,
                                     input logic [15:0] slope, input logic [15:0] bulk,
                                     output logic [15:0] yr, output logic [15:0] yi,
                                     output logic [15:0] hr, output logic [15:0] hi,
                                     output logic [15:0] noise);
    directed_t bin;
    int width, top, leading, other, limit, shift;
    real phi, g_re, g_im, w_re, w_im, power, target_re, target_im, h_re, h_im;

    // Draw a noise spread over every octave
    noise = 16'(random.range(65535));
    shift = random.range(16);
    noise = noise >> shift;
    if (directed.size() != 0 && directed[0].k == k) begin
      bin = directed.pop_front();
      yr  = bin.yr;
      yi  = bin.yi;
      hr  = bin.hr;
      hi  = bin.hi;
      return;
    end

    // Draw the target channel
    width = 15 - random.range(3);
    top   = random.range(1 << (width - 1), (1 << width) - 1);
    leading = random.range(1) ? top : -top - 1;
    other = int'(random.range((1 << (width + 1)) - 1)) - (1 << width);
    if (random.range(1)) begin
      target_re = leading;
      target_im = other;
    end else begin
      target_re = other;
      target_im = leading;
    end

    // Divide by the rotated gain, saturated as the reference does
    g_re = to_signed16(gr) / 16384.0;
    g_im = to_signed16(gi) / 16384.0;
    phi = -2.0 * PI * k * (to_signed16(slope) + to_signed16(bulk)) / 16384.0 / 1024.0;
    w_re = g_re * $cos(phi) - g_im * $sin(phi);
    w_im = g_re * $sin(phi) + g_im * $cos(phi);
    w_re = (w_re > 32767.0 / 16384.0) ? 32767.0 / 16384.0 : (w_re < -2.0) ? -2.0 : w_re;
    w_im = (w_im > 32767.0 / 16384.0) ? 32767.0 / 16384.0 : (w_im < -2.0) ? -2.0 : w_im;
    power = w_re * w_re + w_im * w_im;
    h_re = $floor((target_re * w_re + target_im * w_im) / power + 0.5);
    h_im = $floor((target_im * w_re - target_re * w_im) / power + 0.5);
    hr = 16'((h_re > 32767.0) ? 32767 : (h_re < -32768.0) ? -32768 : $rtoi(h_re));
    hi = 16'((h_im > 32767.0) ? 32767 : (h_im < -32768.0) ? -32768 : $rtoi(h_im));

    // Draw Y at full scale, which often saturates the point, or near the channel
    limit = random.range(1) ? 32767 : ((2 * top < 32767) ? 2 * top : 32767);
    yr = random16(limit);
    yi = random16(limit);
  endfunction

  // One symbol of bins at four in five clocks
  typedef enum int {
    MODE_RANDOM,
    MODE_WEAK,
    MODE_CONSTELLATION,
    MODE_SPECIAL,
    MODE_SWEEP,
    MODE_CHANNEL,
    MODE_STRONG
  } mode_t;

  task automatic send_symbol(input mode_t mode, input logic [15:0] gr, input logic [15:0] gi,
                             input logic [15:0] slope, input logic [15:0] bulk, input int symbol,
                             input int ratio = 16384, input longint kq = 0,
                             input logic [2:0] kind = `PVL_TYPE_DATA, input int scale = 0);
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
          noise = random.range(5);
        end
        MODE_CONSTELLATION: begin
          // Y is a 16-QAM point through the effective channel, so the output
          // must land on the point.
          hr = random16(6000);
          hi = random16(6000);
          x_re = (2.0 * random.range(3) - 3.0) / $sqrt(10.0);
          x_im = (2.0 * random.range(3) - 3.0) / $sqrt(10.0);
          g_re = to_signed16(gr) / 16384.0;
          g_im = to_signed16(gi) / 16384.0;
          phi = -2.0 * PI * k * (to_signed16(slope) + to_signed16(bulk)) / 16384.0 / 1024.0;
          w_re = g_re * $cos(phi) - g_im * $sin(phi);
          w_im = g_re * $sin(phi) + g_im * $cos(phi);
          w_re = (w_re > 32767.0 / 16384.0) ? 32767.0 / 16384.0 : (w_re < -2.0) ? -2.0 : w_re;
          w_im = (w_im > 32767.0 / 16384.0) ? 32767.0 / 16384.0 : (w_im < -2.0) ? -2.0 : w_im;
          c_re = to_signed16(hr) * w_re - to_signed16(hi) * w_im;
          c_im = to_signed16(hr) * w_im + to_signed16(hi) * w_re;
          yr = 16'($rtoi(c_re * x_re - c_im * x_im));
          yi = 16'($rtoi(c_re * x_im + c_im * x_re));
          noise = random.range(200) + 1;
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
        MODE_CHANNEL: begin
          // LED low-pass at fs/8 with a fixed noise
          hr    = 16'($rtoi(scale / $sqrt(1.0 + (k / 128.0) ** 2)));
          hi    = random16(scale / 64);
          yr    = random16(scale);
          yi    = random16(scale);
          noise = 16'(scale / 100 + 1);
        end
        MODE_STRONG: strong_bin(k, gr, gi, slope, bulk, yr, yi, hr, hi, noise);
        default: begin
          hr    = random16(32767);
          hi    = random16(32767);
          yr    = random16(32767);
          yi    = random16(32767);
          noise = random.range(65535);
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
      s_tag[`PVL_STAG_TYPE]   = kind;
      if (k == 1) begin
        rate_kind = kind;
        rate_square = (kind == `PVL_TYPE_DATA || kind == `PVL_TYPE_HEADER) ? square_rate(sco_rate) : 0;
        rate_negative = sco_rate[23] && rate_square != 0;
      end
      if (kind == `PVL_TYPE_HEADER && (ACO_BUILD == 0 || k % 2 == 1)) begin
        header_power += longint'($signed(hr)) * longint'($signed(hr)) + longint'($signed(hi)) * longint'($signed(hi));
        header_noise += longint'(noise);
        if (k <= ((ACO_BUILD != 0) ? 15 : 8))
          header_band += longint'($signed(hr)) * longint'($signed(hr)) + longint'($signed(hi)) * longint'($signed(hi));
        if (k == 511) header_done = cycle;
      end
      // A reset or flush clears the pilot values, so the rest of the
      // symbol sees a zero gain.
      if (cleared) e = reference(k, yr, yi, hr, hi, noise, 16'd0, 16'd0, 16'd0, bulk);
      else e = reference(k, yr, yi, hr, hi, noise, gr, gi, slope, bulk, ratio, kq);
      if (mode == MODE_STRONG && !cleared && !e.zero) begin
        int model_re, model_im;
        e.exact = 1'b1;
        e.slope = slope;
        e.bulk  = bulk;
        e.model_snr = 16'(pvl_model_fixed_equalize_bulk(
            k, int'($signed(yr)), int'($signed(yi)), int'($signed(hr)), int'($signed(hi)), int'(noise),
            int'($signed(gr)), int'($signed(gi)), int'($signed(slope)), int'($signed(bulk)), model_re,
            model_im));
        e.model_re = 16'(model_re);
        e.model_im = 16'(model_im);
        strong_scale[channel_scale(e.heff_re, e.heff_im)]++;
      end
      e.due   = cycle + LATENCY;
      e.k     = k;
      e.first = (k == 1);
      e.last  = (k == 511);
      e.tag   = s_tag;
      // A point beyond 16 bits wraps in the stimulus, so only the reference checks it.
      if (mode == MODE_CONSTELLATION && !e.zero && !e.saturated && magnitude(c_re * x_re - c_im * x_im) < 32767.0 &&
          magnitude(c_re * x_im + c_im * x_re) < 32767.0) begin
        // Y is rounded to integers, which moves the point by up to 0.71 / |Heff| per axis.
        if (magnitude(e.eq_re - 4096.0 * x_re) > 40.0 + 4096.0 / e.heff) begin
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
    random = new(tb_seed());
    $display("tb_equalizer: ACO_BUILD=%0d, seed %0d", ACO_BUILD, tb_seed());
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

    $display("interpolation error and drift leakage at +100, -120 and +20 ppm, and with SCO_EN clear");
    cfg[`PVL_CFG_SCO_EN] = 1'b1;
    foreach (test_rates[i]) begin
      sco_rate = 24'(test_rates[i]);
      send_pilot(16'd16384, 16'd0, 16'd0);
      send_symbol(MODE_SWEEP, 16'd16384, 16'd0, 16'd0, 16'd0, 31 + i);
      send_pilot(16'd16384, 16'd0, 16'd0);
      send_symbol(MODE_SWEEP, 16'd16384, 16'd0, 16'd0, 16'd0, 0, 16384, 0, `PVL_TYPE_HEADER);
    end
    cfg[`PVL_CFG_SCO_EN] = 1'b0;
    send_pilot(16'd16384, 16'd0, 16'd0);
    send_symbol(MODE_SWEEP, 16'd16384, 16'd0, 16'd0, 16'd0, 35);
    send_pilot(16'd16384, 16'd0, 16'd0);
    send_symbol(MODE_SWEEP, 16'd16384, 16'd0, 16'd0, 16'd0, 0, 16384, 0, `PVL_TYPE_HEADER);
    sco_rate = '0;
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

    $display("clip unit: moderate clipping, data clipped harder than the training");
    clip_frame(3000, 8192, -8192, 0, 1'b1, 2400000, '{2400000, 4000000, 9000000, 2000000}, 1'b1);
    $display("clip unit: biased rails, light and heavy clipping");
    clip_frame(6000, 12000, -6000, 1500, 1'b1, 1000000, '{700000, 20000000, 300, 60000000}, 1'b0);
    $display("clip unit: flush while a data symbol is computed, then a clean frame");
    begin
      int got_ratio;
      longint got_kq;
      send_variance(`PVL_TYPE_TRAIN1, 0, 2400000);
      send_variance(`PVL_TYPE_TRAIN2, 0, 2400000);
      send_variance(`PVL_TYPE_HEADER, 0, 9600000);
      expect_clip(`PVL_TYPE_HEADER, 0, 16384, 0, cycle, 2, got_ratio, got_kq);
      cfg[`PVL_CFG_MMSE_EN] = 1'b1;
      send_pilot(16'd16384, 16'd0, 16'd0);
      send_symbol(MODE_CHANNEL, 16'd16384, 16'd0, 16'd0, 16'd0, 0, 16384, 0, `PVL_TYPE_HEADER, 3000);
      send_variance(`PVL_TYPE_DATA, 0, 4000000);
      repeat (60) @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      repeat (400) @(negedge clk);
      if (clip_ratios.size() != 0) begin
        $error("clip pulse after a flush abandoned its computation");
        errors++;
        clip_ratios.delete();
        clip_terms.delete();
        clip_cycles.delete();
        clip_tags.delete();
      end
      cfg = '0;
    end
    clip_frame(3000, 8192, -8192, 0, 1'b1, 2400000, '{4000000, 2400000}, 1'b1);
    $display("clip unit: MMSE_EN clear");
    clip_frame(3000, 8192, -8192, 0, 1'b0, 2400000, '{4000000, 9000000}, 1'b1);
    $display("clip unit: rail on the wrong side and a weak channel");
    clip_frame(400, -100, -8192, 0, 1'b1, 50000, '{80000, 10}, 1'b0);
    // Draw each value in its own statement, so the order of the draws does not
    // depend on how a simulator evaluates arguments
    for (int trial = 0; trial < 6; trial++) begin
      longint variances[];
      int rail, scale, lower, bias;
      longint train_var;
      variances = new[3];
      rail = random.range(2000, 30000);
      for (int n = 0; n < 3; n++) variances[n] = random.range(1000, 2000000000);
      scale = random.range(200, 20000);
      lower = -int'(random.range(2000, 30000));
      bias = int'(random.range(0, 600)) - 300;
      train_var = random.range(1000, 200000000);
      $display("clip unit: random frame %0d", trial);
      clip_frame(scale, rail, lower, bias, 1'b1, train_var, variances, trial % 2);
    end
    if (eq_clip_bound_misses() != 0) begin
      $error("%0d clip terms outside the specified bounds against double precision", eq_clip_bound_misses());
      errors++;
    end
    $display("checked %0d clip pulses, worst delay %0d clocks, worst against bound: alpha %f, kc %f, rho %f",
             clips_checked, worst_clip_delay, eq_clip_worst_alpha(), eq_clip_worst_clip(),
             eq_clip_worst_ratio());

    $display("strong channels with Heff from 2048 on an axis, bit for bit against the model");

    // Flush first, so that the clip slots hold rho = 1 and kq = 0 again
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    repeat (4) @(negedge clk);

    // Queue the power cap, the q edges and both signs, with unity gain so that Heff is H
    add_directed(1, 16'h8000, 16'h8000, 16'h8000, 16'h8000);
    add_directed(3, 16'h8000, 16'h7FFF, 16'sd20000, -16'sd15000);
    add_directed(5, 16'h7FFF, 16'h7FFF, 16'h7FFF, 16'h7FFF);
    add_directed(7, 16'h7FFF, 16'h8000, -16'sd1, 16'sd1);
    add_directed(9, -16'sd16384, -16'sd16384, 16'sd30000, 16'sd3000);
    add_directed(11, -16'sd4096, -16'sd4096, 16'h8000, 16'h7FFF);
    add_directed(13, -16'sd4096, 16'sd4095, 16'sd4096, -16'sd4096);
    add_directed(15, 16'sd2048, 16'sd0, 16'h7FFF, 16'h8000);
    add_directed(17, 16'sd0, -16'sd2049, -16'sd2049, 16'sd2049);
    add_directed(19, -16'sd2048, 16'sd2047, 16'sd1000, -16'sd1000);
    add_directed(21, 16'sd16384, 16'sd1, -16'sd30000, 16'sd25000);
    add_directed(23, -16'sd8193, 16'sd8191, 16'sd12000, 16'sd7000);
    add_directed(25, 16'sd4095, -16'sd4097, -16'sd7000, -16'sd7000);
    add_directed(27, 16'sd3000, -16'sd2500, 16'sd5000, 16'sd9000);
    send_pilot(16'd16384, 16'd0, 16'd0);
    send_symbol(MODE_STRONG, 16'd16384, 16'd0, 16'd0, 16'd0, 40);

    // Queue a bin whose point a floored channel power moves by one LSB
    add_directed(379, 16'sd5943, 16'sd1468, -16'sd5261, 16'sd3126);
    send_pilot(16'd16380, 16'd22, 16'd7);
    send_symbol(MODE_STRONG, 16'd16380, 16'd22, 16'd7, 16'd0, 41);

    // Draw gains of at least one half, slopes and bulk fractions
    for (int symbol = 42; symbol < 46; symbol++) begin
      do begin
        gr = random16(30000);
        gi = random16(30000);
      end while (to_signed16(gr) ** 2 + to_signed16(gi) ** 2 < 8192.0 ** 2);
      slope = random16(3000);
      bulk  = random16(16000);
      send_pilot(gr, gi, slope);
      send_symbol(MODE_STRONG, gr, gi, slope, bulk, symbol);
    end
    if (directed.size() != 0) begin
      $error("%0d directed strong-channel bins were never sent", directed.size());
      errors++;
    end
    repeat (100) @(negedge clk);
    $display("strong channels: %0d bins compared with the model, %0d differ, %0d points saturated",
             strong_compared, strong_differ, strong_saturated);
    $display("strong channels by q of the double-precision Heff: q=0 %0d, q=1 %0d, q=2 %0d, q=3 %0d, above 3 %0d",
             strong_scale[0], strong_scale[1], strong_scale[2], strong_scale[3], strong_scale[4]);
    if (strong_compared == 0) begin
      $error("no strong-channel bin compared with the model");
      errors++;
    end
    for (int q = 0; q < 4; q++) begin
      if (strong_scale[q] == 0) begin
        $error("no strong-channel bin with q=%0d", q);
        errors++;
      end
    end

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
