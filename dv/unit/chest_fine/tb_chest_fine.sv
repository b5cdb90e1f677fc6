// Fine-offset fit unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_chest_fine;

  localparam int FRAMES = 300;
  localparam int CLAMP_FRAMES = 12;
  localparam int WATCHDOG = 400000;
  localparam real TWO_PI = 6.283185307179586;
  // Rounding once gives half a unit. The CORDIC angles are within 2 units of
  // 2^-16 turn, which moves the result by at most 0.06/64 through the
  // header's lag-32 angle and less through the training angles.
  localparam real FINE_BOUND = 0.5 + 0.1;
  // fine_valid after the header angle and the end pulse: the angle unit, the
  // fit and the 64 clocks that the specification allows
  localparam int ANGLE_CLOCKS = 40;
  localparam int FIT_CLOCKS = 64;
  // Limits of the fit rate, sat22 in 2^-30 samples per sample
  localparam longint FIT_RATE_MAX = (longint'(1) << 21) - 1;
  localparam longint FIT_RATE_MIN = -(longint'(1) << 21);

  // Clock and DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic        rst_n = 1'b0;
  logic        flush = 1'b0;
  logic        slope_valid = 1'b0;
  logic [ 1:0] slope_source = 2'd0;
  logic [39:0] slope_re = '0;
  logic [39:0] slope_im = '0;
  logic        span_valid = 1'b0;
  logic [39:0] span_re = '0;
  logic [39:0] span_im = '0;
  logic        fit = 1'b0;
  logic        frame_end = 1'b0;
  logic [23:0] rate = '0;
  logic [15:0] weight = '0;
  logic [15:0] train_weight = '0;
  logic [ 5:0] backoff = '0;
  wire         angles_valid;
  wire  [15:0] angle1;
  wire  [15:0] delta;
  wire         init_valid;
  wire  [23:0] init_rate;
  wire         fine_valid;
  wire  [15:0] fine_offset;
  wire  [15:0] fine_rate;

  pvl_chest_fine dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .s_slope_valid (slope_valid),
      .s_slope_source(slope_source),
      .s_slope_re    (slope_re),
      .s_slope_im    (slope_im),
      .s_span_valid  (span_valid),
      .s_span_re     (span_re),
      .s_span_im     (span_im),
      .s_fit         (fit),
      .s_end         (frame_end),
      .s_rate        (rate),
      .s_weight      (weight),
      .s_train_weight(train_weight),
      .s_backoff     (backoff),
      .m_angles_valid(angles_valid),
      .m_angle1      (angle1),
      .m_delta       (delta),
      .m_init_valid  (init_valid),
      .m_init_rate   (init_rate),
      .m_fine_valid  (fine_valid),
      .m_fine_offset (fine_offset),
      .m_fine_rate   (fine_rate)
  );

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  // Outputs
  int     fine_count = 0;
  int     fine = 0;
  longint fine_cycle = 0;
  bit     init_seen = 1'b0;

  int     pulse_values[$];
  int     pulse_rates[$];
  int     rates_saturated = 0;
  longint pulse_cycles[$];

  always @(posedge clk) begin
    if (fine_valid) begin
      fine_count++;
      fine = $signed(fine_offset);
      fine_cycle = cycle;
      pulse_values.push_back($signed(fine_offset));
      pulse_rates.push_back($signed(fine_rate));
      pulse_cycles.push_back(cycle);
    end
    if (init_valid) init_seen = 1'b1;
  end

  // A correlation of the given magnitude whose angle a lag-L slope gives for
  // this delay
  task automatic correlation(input real delay, input int lag, input real magnitude,
                             output logic [39:0] re, output logic [39:0] im);
    real phase;
    phase = -TWO_PI * lag * delay / 1024.0;
    re = 40'(longint'(magnitude * $cos(phase)));
    im = 40'(longint'(magnitude * $sin(phase)));
  endtask

  function automatic real magnitude();
    return 2.0 ** (16 + $urandom_range(21)) * (1.0 + $urandom_range(1000) / 1000.0);
  endfunction

  function automatic real uniform(input real low, input real high);
    return low + (high - low) * $urandom_range(1000000) / 1000000.0;
  endfunction

  task automatic present_training(input logic [1:0] source, input real lag32_delay,
                                  input real lag256_delay);
    @(negedge clk);
    correlation(lag256_delay, 256, magnitude(), span_re, span_im);
    span_valid   = 1'b1;
    slope_source = source;
    @(negedge clk);
    span_valid = 1'b0;
    correlation(lag32_delay, 32, magnitude(), slope_re, slope_im);
    slope_valid = 1'b1;
    @(negedge clk);
    slope_valid = 1'b0;
  endtask

  // Wrap a delay in samples to the 32-sample range of the result
  function automatic real wrap32(input real value);
    real wrapped;
    wrapped = value - 32.0 * $floor((value + 16.0) / 32.0);
    return wrapped;
  endfunction

  int errors = 0;
  real worst = 0.0;
  int exact_checked = 0;
  string mode;
  int fit_rates_low = 0;
  int fit_rates_high = 0;
  longint last_fit_rate = 0;

  // Integer helpers of the specification
  function automatic longint wrap(input longint value, input int width);
    longint modulus;
    modulus = longint'(1) << width;
    wrap = value & (modulus - 1);
    if (wrap >= modulus / 2) wrap -= modulus;
  endfunction

  function automatic longint round_shift(input longint value, input int shift);
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint saturate(input longint value, input int width);
    longint limit;
    limit = (longint'(1) << (width - 1)) - 1;
    if (value > limit) return limit;
    if (value < -limit - 1) return -limit - 1;
    return value;
  endfunction

  // The fit of the specification, step by step, from the angles that the
  // angle unit gave
  function automatic int spec_fine(input logic [15:0] lag32[3], input logic [15:0] lag256[2],
                                   input bit header, input int backoff_value, input int weight_value,
                                   input longint loop_rate, output int report_rate);
    longint y[3], residual, blend, first, step2, step3, slope_sum, fit_rate, rate_value, centre,
        referral;
    for (int i = 0; i < 2; i++) begin
      residual = wrap(longint'($signed(lag256[i])) - 8 * longint'($signed(lag32[i])), 16);
      blend = residual - (residual >>> 3);
      y[i] = wrap(8 * longint'($signed(lag32[i])) + blend, 19);
    end
    y[2] = wrap(8 * longint'($signed(lag32[2])), 19);
    first = wrap(-y[0] - 16384 * backoff_value, 19);
    step2 = wrap(y[0] - y[1], 19);
    step3 = header ? wrap(y[0] - y[2], 19) : wrap(3 * step2, 19);
    slope_sum = 3 * step2 + 10 * step3;
    fit_rate = saturate(round_shift(119622 * slope_sum, 16), 22);
    last_fit_rate = fit_rate;
    rate_value = fit_rate + round_shift(weight_value * (saturate(loop_rate, 22) - fit_rate), 15);
    centre = 32 * first + 14 * step2 + 4 * step3;
    referral = (rate_value * (5095 - 2 * backoff_value)) >>> 12;
    report_rate = int'(saturate(round_shift(rate_value, 3), 16));
    return int'(round_shift(wrap(centre - referral, 24), 13));
  endfunction

  // Compare one fine offset with the specification's integer fit
  task automatic check_exact(input int index, input string which, input int value,
                             input int rate_value, input bit header, input int weight_value,
                             input longint loop_rate);
    logic [15:0] lag32[3];
    logic [15:0] lag256[2];
    int want, want_rate;
    lag32  = '{dut.m_angle1, dut.angle2_reg, dut.angle3_reg};
    lag256 = '{dut.span_angle1_reg, dut.span_angle2_reg};
    want = spec_fine(lag32, lag256, header, backoff, weight_value, loop_rate, want_rate);
    exact_checked++;
    if (value != want) begin
      $error("frame %0d: %s fine offset %0d/64, the specification's integer fit gives %0d/64", index,
             which, value, want);
      errors++;
    end
    if (rate_value != want_rate) begin
      $error("frame %0d: %s fit rate %0d, the specification's integer fit gives %0d (2^-27)", index,
             which, rate_value, want_rate);
      errors++;
    end
    if (want_rate == 32767 || want_rate == -32768) rates_saturated++;
    if (last_fit_rate == FIT_RATE_MIN) fit_rates_low++;
    if (last_fit_rate == FIT_RATE_MAX) fit_rates_high++;
  endtask

  // Training delays of a failed header in the rate clamp mode. A lag-32
  // delay more than 2 samples from its lag-256 delay slips the unwrap by 4
  // samples, so the blended delay of TRAIN2 moves by 3.5 samples; noise
  // correlations, as from a false detection, give unrelated delays.
  task automatic clamp_frame(input int index, inout real lag32[3], inout real lag256[2],
                             output bit compare_double);
    compare_double = 1'b1;
    case (index % 3)
      0: lag32[1] = lag256[1] - uniform(2.05, 2.45);
      1: lag32[1] = lag256[1] + uniform(2.05, 2.45);
      default: begin
        for (int i = 0; i < 2; i++) begin
          lag256[i] = uniform(-16.0, 16.0);
          lag32[i]  = uniform(-16.0, 16.0);
        end
        compare_double = 1'b0;
      end
    endcase
    train_weight = (index % 2 == 0) ? 16'd0 : 16'd32768;
  endtask

  // Clamped fit rate and the reported rate that follows from it
  task automatic check_clamp(input int index, input int rate_value, input bit slipped);
    longint want_fit;
    int want_rate;
    if (!slipped) return;
    want_fit = (index % 3 == 0) ? FIT_RATE_MIN : FIT_RATE_MAX;
    if (last_fit_rate != want_fit) begin
      $error("frame %0d: fit rate %0d of the slipped unwrap, expected the limit %0d", index,
             last_fit_rate, want_fit);
      errors++;
    end
    // W = 0 keeps the clamped rate, W = 32768 takes the loop's zero rate
    want_rate = 0;
    if (train_weight == 16'd0) want_rate = (index % 3 == 0) ? -32768 : 32767;
    if (rate_value != want_rate) begin
      $error("frame %0d: reported rate %0d with W = %0d, expected %0d", index, rate_value,
             train_weight, want_rate);
      errors++;
    end
  endtask

  task automatic run_frame(input int index);
    real ppm, first, noise, step2, step3;
    real lag32[3], lag256[2], blended[2];
    real loop_rate, fit_rate, combined, start, expected, early, miss;
    bit header_good, end_first, compare_double;
    real unwrapped;
    int end_delay;
    longint last_event;
    int count_before;

    backoff = 6'($urandom_range(63));
    if (index % 4 == 0) backoff = 6'd8;
    ppm = uniform(-120.0, 120.0);
    // Rates beyond the report field's range
    if (index % 11 == 5) ppm = (index % 2 == 1) ? 290.0 : -290.0;
    first = uniform(-3.4, 3.4);
    noise = (index % 3 == 0) ? 0.0 : 0.02;
    header_good = (index % 5 != 1);
    end_first = (index % 2 == 0);

    // Delays against the windows; the lag-32 and lag-256 sums see different
    // noise
    lag256[0] = backoff + first + uniform(-noise, noise);
    lag256[1] = backoff + first + 1088.0 * ppm * 1.0e-6 + uniform(-noise, noise);
    lag32[0] = lag256[0] + uniform(-0.3, 0.3);
    lag32[1] = lag256[1] + uniform(-0.3, 0.3);
    lag32[2] = backoff + first + 3264.0 * ppm * 1.0e-6 + uniform(-4.0 * noise, 4.0 * noise);

    // Loop rate and its weight
    loop_rate = ppm * 1.0e-6 + uniform(-5.0e-6, 5.0e-6);
    rate = 24'($rtoi(loop_rate * 1073741824.0));
    weight = 16'($urandom_range(32768));
    if (index % 7 == 0) weight = 16'd0;
    if (index % 7 == 3) weight = 16'd32768;
    // The fits without the end-of-frame rate take the rate as zero when the
    // loop is off
    train_weight = (index % 3 == 2) ? 16'd32768 : 16'd0;
    compare_double = 1'b1;

    // Failed headers whose training delays lie far apart
    if (mode == "rate_clamp") clamp_frame(index, lag32, lag256, compare_double);
    if (mode == "rate_clamp") header_good = 1'b0;

    // Double-precision fit
    for (int i = 0; i < 2; i++) begin
      unwrapped  = lag256[i] + 4.0 * $floor((lag32[i] - lag256[i]) / 4.0 + 0.5);
      blended[i] = 0.875 * unwrapped + 0.125 * lag32[i];
    end
    step2 = blended[1] - blended[0];
    step3 = header_good ? lag32[2] - blended[0] : 3.0 * step2;
    fit_rate = (3.0 * step2 + 10.0 * step3) / 35904.0;
    if (fit_rate > FIT_RATE_MAX / 1073741824.0) fit_rate = FIT_RATE_MAX / 1073741824.0;
    if (fit_rate < FIT_RATE_MIN / 1073741824.0) fit_rate = FIT_RATE_MIN / 1073741824.0;
    combined = fit_rate - train_weight / 32768.0 * fit_rate;
    start = blended[0] - backoff + (7.0 * step2 + 2.0 * step3) / 16.0 - combined * (2547.5 - backoff);
    early = 64.0 * wrap32(start);
    if (header_good)
      combined = fit_rate + weight / 32768.0 * ($signed(rate) / 1073741824.0 - fit_rate);
    start = blended[0] - backoff + (7.0 * step2 + 2.0 * step3) / 16.0 - combined * (2547.5 - backoff);
    expected = 64.0 * wrap32(start);

    // Training symbols
    init_seen = 1'b0;
    count_before = fine_count;
    pulse_values.delete();
    pulse_rates.delete();
    pulse_cycles.delete();
    present_training(2'd0, lag32[0], lag256[0]);
    repeat (60) @(negedge clk);
    present_training(2'd1, lag32[1], lag256[1]);
    while (!init_seen) @(negedge clk);
    repeat (40) @(negedge clk);
    if (fine_count != count_before) begin
      $error("frame %0d: fine offset before the header decision", index);
      errors++;
    end

    if (!header_good) begin
      // A failed header gives the training fit in the next clock
      fit = 1'b1;
      @(negedge clk);
      fit = 1'b0;
      last_event = cycle;
      @(negedge clk);
      if (fine_count != count_before + 1 || fine_cycle != last_event) begin
        $error("frame %0d: no fine offset in the clock after a failed header", index);
        errors++;
      end
    end else begin
      // Header angle and the frame's end in either order
      end_delay = $urandom_range(200);
      if (end_first) begin
        frame_end = 1'b1;
        @(negedge clk);
        frame_end = 1'b0;
        repeat (end_delay) @(negedge clk);
      end
      correlation(lag32[2], 32, magnitude(), slope_re, slope_im);
      slope_source = 2'd2;
      slope_valid  = 1'b1;
      @(negedge clk);
      slope_valid = 1'b0;
      last_event  = cycle + ANGLE_CLOCKS;
      // The fit with the header comes first, without the end-of-frame rate
      repeat (ANGLE_CLOCKS + FIT_CLOCKS) @(negedge clk);
      if (pulse_values.size() < 1 || pulse_cycles[0] > last_event + FIT_CLOCKS) begin
        $error("frame %0d: no fine offset within %0d clocks of the header angle", index,
               FIT_CLOCKS);
        errors++;
      end
      if (!end_first) begin
        repeat (end_delay) @(negedge clk);
        if (pulse_values.size() != 1) begin
          $error("frame %0d: %0d fine offsets before the frame's end", index, pulse_values.size());
          errors++;
        end
        frame_end = 1'b1;
        @(negedge clk);
        frame_end = 1'b0;
        if (cycle > last_event) last_event = cycle;
      end
      while (pulse_values.size() < 2 && cycle < last_event + FIT_CLOCKS + 10) @(negedge clk);
      if (pulse_values.size() < 2 || pulse_cycles[1] > last_event + FIT_CLOCKS) begin
        $error("frame %0d: no final fine offset within %0d clocks of the header angle and the end",
               index, FIT_CLOCKS);
        errors++;
      end else begin
        miss = pulse_values[0] - early;
        if (miss > 1024.0) miss -= 2048.0;
        if (miss < -1024.0) miss += 2048.0;
        if (miss < 0.0) miss = -miss;
        if (miss > worst) worst = miss;
        if (miss > FINE_BOUND) begin
          $error("frame %0d: fine offset at the header %0d/64 is %0.3f/64 from the double-precision fit %0.3f/64",
                 index, pulse_values[0], miss, early);
          errors++;
        end
      end
    end

    // No further fine offset may follow
    repeat (200) @(negedge clk);
    if (fine_count != count_before + (header_good ? 2 : 1)) begin
      $error("frame %0d: %0d fine offsets", index, fine_count - count_before);
      errors++;
    end

    // Bit for bit against the specification
    if (!header_good && pulse_values.size() == 1)
      check_exact(index, "training", pulse_values[0], pulse_rates[0], 1'b0, train_weight, 0);
    if (header_good && pulse_values.size() == 2) begin
      check_exact(index, "header", pulse_values[0], pulse_rates[0], 1'b1, train_weight, 0);
      check_exact(index, "final", pulse_values[1], pulse_rates[1], 1'b1, weight, $signed(rate));
    end

    miss = fine - expected;
    if (miss > 1024.0) miss -= 2048.0;
    if (miss < -1024.0) miss += 2048.0;
    if (miss < 0.0) miss = -miss;
    if (!compare_double) miss = 0.0;
    if (miss > worst) worst = miss;
    if (index % 25 == 0 || miss > FINE_BOUND || mode == "rate_clamp")
      $display("frame %0d: backoff %0d, %0.1f ppm, header %0d, weights %0d %0d: fine %0d/64, expected %0.3f/64",
               index, backoff, ppm, header_good, weight, train_weight, fine, expected);
    if (mode == "rate_clamp" && pulse_values.size() == 1)
      check_clamp(index, pulse_rates[0], compare_double);
    if (miss > FINE_BOUND) begin
      $error("frame %0d: fine offset %0d/64 is %0.3f/64 from the double-precision fit", index, fine,
             miss);
      errors++;
    end
  endtask

  initial begin
    int frames;
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    frames = (mode == "rate_clamp") ? CLAMP_FRAMES : FRAMES;
    $display("tb_chest_fine: mode %s, %0d frames", mode, frames);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    for (int index = 0; index < frames; index++) run_frame(index);

    // A flush in the wait for the frame's end leaves no final fine offset
    $display("frame: flush before the frame's end");
    begin
      int count_before;
      count_before = fine_count;
      init_seen = 1'b0;
      present_training(2'd0, 8.1, 8.1);
      repeat (60) @(negedge clk);
      present_training(2'd1, 8.1, 8.1);
      while (!init_seen) @(negedge clk);
      repeat (40) @(negedge clk);
      correlation(8.1, 32, 1.0e9, slope_re, slope_im);
      slope_source = 2'd2;
      slope_valid  = 1'b1;
      @(negedge clk);
      slope_valid = 1'b0;
      repeat (60) @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush     = 1'b0;
      frame_end = 1'b1;
      @(negedge clk);
      frame_end = 1'b0;
      repeat (200) @(negedge clk);
      // Only the fit with the header, from before the flush
      if (fine_count != count_before + 1) begin
        $error("%0d fine offsets around a flush, expected the one before it",
               fine_count - count_before);
        errors++;
      end
    end

    $display("worst distance from the double-precision fit: %0.3f/64 (bound %0.2f/64)", worst,
             FINE_BOUND);
    $display("%0d fine offsets compared bit for bit with the specification's integer fit",
             exact_checked);
    if (exact_checked < frames) begin
      $error("only %0d fine offsets compared bit for bit", exact_checked);
      errors++;
    end
    $display("%0d fit rates at the limits of the report field", rates_saturated);
    if (rates_saturated == 0) begin
      $error("no fit rate reached the limits of the report field");
      errors++;
    end
    if (mode == "rate_clamp") begin
      $display("%0d fit rates at the lower limit and %0d at the upper limit of sat22",
               fit_rates_low, fit_rates_high);
      if (fit_rates_low == 0 || fit_rates_high == 0) begin
        $error("the fit rate did not reach both limits");
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
