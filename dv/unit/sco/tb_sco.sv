// SCO loop unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_sco;

  localparam int LATENCY = 11;
  localparam int SPACING = 64;
  // Initial rate after the header update ends, well inside the compressed header body
  localparam int HEADER_INIT_DELAY = 30;
  localparam int RATE_LIMIT = 128849;
  localparam int PPM100 = 107374;
  localparam int WATCHDOG = 2000000;

  // Clock and DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                   rst_n;
  logic                   flush;
  logic [ `PVL_CFG_W-1:0] cfg_new;
  logic [ `PVL_CFG_W-1:0] cfg_old;
  logic                   cfg_epoch;
  logic                   frame_start;
  logic                   body_valid;
  logic                   body_first;
  logic [`PVL_STAG_W-1:0] body_tag;
  logic                   sco_init_valid;
  logic [           23:0] sco_init_rate;
  logic                   sco_err_valid;
  logic [           15:0] sco_err;
  logic                   sco_valid;
  logic [           23:0] sco_phase;
  logic [           23:0] sco_rate;

  pvl_sco dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .cfg_new       (cfg_new),
      .cfg_old       (cfg_old),
      .cfg_epoch     (cfg_epoch),
      .frame_start   (frame_start),
      .body_valid    (body_valid),
      .body_first    (body_first),
      .body_tag      (body_tag),
      .sco_init_valid(sco_init_valid),
      .sco_init_rate (sco_init_rate),
      .sco_err_valid (sco_err_valid),
      .sco_err       (sco_err),
      .sco_valid     (sco_valid),
      .sco_phase     (sco_phase),
      .sco_rate      (sco_rate)
  );

  // Reference loop state
  longint ref_rate;
  longint ref_phase;
  longint ref_init;
  bit     ref_started;
  bit     ref_enable;
  int     ref_data_count;
  int     ref_error_count;
  int     ref_skip_limit;
  bit     ref_pending;
  longint ref_error;
  int     errors;
  int     outputs;
  int     event_cycle;
  int     cycle;

  typedef struct {
    int phase;
    int rate;
    int cycle;
  } expect_t;

  expect_t expected[$];

  function automatic longint clamp_rate(longint value);
    if (value > RATE_LIMIT) return RATE_LIMIT;
    if (value < -RATE_LIMIT) return -RATE_LIMIT;
    return value;
  endfunction

  function automatic longint rnd(longint value, int bits);
    return (value + (longint'(1) <<< (bits - 1))) >>> bits;
  endfunction

  function automatic void ref_restart();
    ref_rate    = 0;
    ref_phase   = 0;
    ref_init    = 0;
    ref_started = 0;
    ref_enable = 0;
    ref_data_count = 0;
    ref_error_count = 0;
    ref_skip_limit = 1;
    ref_pending = 0;
    ref_error   = 0;
    expected.delete();
  endfunction

  // Symbol boundary in the reference
  function automatic void ref_boundary(int kind, bit enable, int gain_p, int gain_i, int at_cycle);
    longint delta;
    if (kind == `PVL_TYPE_HEADER) begin
      ref_started = 1;
      ref_enable = enable;
      ref_data_count = 0;
      ref_rate = enable ? ref_init : 0;
      ref_phase = 0;
      ref_phase += ref_rate * 4352;
    end else if (kind == `PVL_TYPE_DATA && ref_started) begin
      if (!enable) begin
        ref_rate  = 0;
        ref_phase = 0;
      end else if (ref_pending) begin
        ref_phase += longint'(gain_p) * ref_error * 4;
        delta = rnd(longint'(gain_i) * ref_error, 9);
        if (delta > 262143) delta = 262143;
        if (delta < -262143) delta = -262143;
        ref_rate = clamp_rate(ref_rate + delta);
      end
      ref_pending = 0;
      ref_phase += ref_rate * 1088;
      if (ref_data_count < 2) ref_data_count++;
    end else begin
      return;
    end
    ref_output(at_cycle);
  endfunction

  function automatic void ref_output(int at_cycle);
    expect_t e;
    longint  rounded;
    rounded = rnd(ref_phase, 16);
    if (rounded > 8388607) rounded = 8388607;
    e.phase = int'(rounded);
    e.rate  = int'(ref_rate);
    e.cycle = at_cycle + LATENCY;
    expected.push_back(e);
  endfunction

  // Initial rate in the reference, restarting a loop that the header has started
  function automatic void ref_initial(longint value, int at_cycle);
    ref_init = clamp_rate(value);
    if (ref_started && ref_data_count < 2) begin
      ref_rate = ref_enable ? ref_init : 0;
      ref_phase = ref_rate * (4352 + 1088 * ref_data_count);
      ref_skip_limit = 1 + ref_data_count;
      ref_pending = 0;
      ref_output(at_cycle);
    end
  endfunction

  // Drive one symbol boundary
  task automatic boundary(int kind, int number);
    logic [`PVL_STAG_W-1:0] tag;
    tag = '0;
    tag[`PVL_STAG_TYPE] = kind[2:0];
    tag[`PVL_STAG_SYMBOL] = number[10:0];
    @(posedge clk);
    body_valid <= 1'b1;
    body_first <= 1'b1;
    body_tag   <= tag;
    ref_boundary(kind, cfg_new[`PVL_CFG_SCO_EN], cfg_new[`PVL_CFG_SCO_KP], cfg_new[`PVL_CFG_SCO_KI],
                 cycle + 1);
    @(posedge clk);
    body_first <= 1'b0;
    repeat (SPACING - 2) @(posedge clk);
  endtask

  task automatic send_error(int value);
    @(posedge clk);
    sco_err_valid <= 1'b1;
    sco_err       <= value[15:0];
    if (ref_error_count >= ref_skip_limit) begin
      ref_pending = 1;
      ref_error   = value;
    end
    ref_error_count++;
    @(posedge clk);
    sco_err_valid <= 1'b0;
  endtask

  task automatic send_init(int value);
    @(posedge clk);
    sco_init_valid <= 1'b1;
    sco_init_rate  <= value[23:0];
    ref_initial(value, cycle + 1);
    @(posedge clk);
    sco_init_valid <= 1'b0;
  endtask

  // Drive a HEADER boundary with an initial rate in the same clock or a few clocks later
  task automatic header_with_init(int value, int delay);
    logic [`PVL_STAG_W-1:0] tag;
    int header_cycle;
    tag = '0;
    tag[`PVL_STAG_TYPE] = `PVL_TYPE_HEADER;
    @(posedge clk);
    header_cycle = cycle + 1;
    body_valid <= 1'b1;
    body_first <= 1'b1;
    body_tag   <= tag;
    if (delay == 0) begin
      sco_init_valid <= 1'b1;
      sco_init_rate  <= value[23:0];
      ref_initial(value, header_cycle);
    end
    ref_boundary(`PVL_TYPE_HEADER, cfg_new[`PVL_CFG_SCO_EN], cfg_new[`PVL_CFG_SCO_KP],
                 cfg_new[`PVL_CFG_SCO_KI], header_cycle);
    @(posedge clk);
    body_first     <= 1'b0;
    sco_init_valid <= 1'b0;
    if (delay > 0) begin
      repeat (delay - 1) @(posedge clk);
      sco_init_valid <= 1'b1;
      sco_init_rate  <= value[23:0];
      // The update waits for the header's own update to finish
      ref_initial(value, header_cycle + LATENCY);
      @(posedge clk);
      sco_init_valid <= 1'b0;
    end
    repeat (SPACING - 2 - delay) @(posedge clk);
  endtask

  task automatic start_frame();
    @(posedge clk);
    frame_start <= 1'b1;
    ref_restart();
    @(posedge clk);
    frame_start <= 1'b0;
  endtask

  // Run one frame against a true offset and rate
  real residual_sum;
  int  residual_count;
  int  last_phase;

  task automatic run_frame(int true_rate, int init_rate, int symbols, real noise, int measure_from,
                           string name);
    real truth;
    real measured;
    int  error_value;
    int  phase_used  [$];
    start_frame();
    boundary(`PVL_TYPE_TRAIN1, 0);
    boundary(`PVL_TYPE_TRAIN2, 0);
    send_init(init_rate);
    boundary(`PVL_TYPE_HEADER, 0);
    phase_used.push_back($signed(sco_phase));
    send_error(1234);
    residual_sum   = 0.0;
    residual_count = 0;
    for (int n = 0; n < symbols; n++) begin
      boundary(`PVL_TYPE_DATA, n);
      phase_used.push_back($signed(sco_phase));
      if (n >= 1) begin
        truth = true_rate * (4352.0 + 1088.0 * (n - 1)) / 1073741824.0;
        measured = truth - phase_used[n-1] / 16384.0 +
            noise * ($urandom_range(0, 2000) - 1000.0) / 577.0;
        error_value = $rtoi($floor(measured * 16384.0 + 0.5));
        if (error_value > 32767) error_value = 32767;
        if (error_value < -32768) error_value = -32768;
        send_error(error_value);
        if (n - 1 >= measure_from) begin
          residual_sum += (truth - phase_used[n-1] / 16384.0) ** 2;
          residual_count++;
        end
      end
    end
    if (residual_count > 0) begin
      real rms;
      rms = $sqrt(residual_sum / residual_count);
      $display("%s: residual %0.4f samples RMS, rate %0d against %0d", name, rms,
               $signed(sco_rate), true_rate);
      if (rms > 1.0 / 32.0) begin
        $error("%s: residual timing error above 1/32 sample", name);
        errors++;
      end
    end
  endtask

  // Run one frame in the order of the full receiver: the initial rate arrives
  // during the HEADER body (or, when it comes late, during DATA 0) and each
  // error after the second body that follows its own
  task automatic run_frame_late(int true_rate, int init_rate, int symbols, real noise,
                                bit init_in_header, string name);
    longint rate_want;
    longint phase_want;
    longint rate_seen;
    longint phase_seen;
    real truth;
    real residual;
    real sum;
    real worst;
    int error_value;
    int phase_used[$];
    start_frame();
    boundary(`PVL_TYPE_TRAIN1, 0);
    boundary(`PVL_TYPE_TRAIN2, 0);
    if (init_in_header) begin
      boundary(`PVL_TYPE_FLUSH, 0);
      fork
        boundary(`PVL_TYPE_HEADER, 0);
        begin
          repeat (HEADER_INIT_DELAY) @(posedge clk);
          send_init(init_rate);
        end
      join
      phase_used.push_back($signed(sco_phase));
      rate_want  = clamp_rate(init_rate);
      phase_want = rnd(rate_want * 4352, 16);
      rate_seen  = $signed(sco_rate);
      phase_seen = $signed(sco_phase);
      if (cfg_new[`PVL_CFG_SCO_EN] && (rate_seen != rate_want || phase_seen != phase_want)) begin
        $error("%s: DATA 0 not placed at the initial rate, rate %0d phase %0d", name, rate_seen,
               phase_seen);
        errors++;
      end
      boundary(`PVL_TYPE_DATA, 0);
      phase_used.push_back($signed(sco_phase));
    end else begin
      boundary(`PVL_TYPE_HEADER, 0);
      phase_used.push_back($signed(sco_phase));
      boundary(`PVL_TYPE_DATA, 0);
      send_init(init_rate);
      repeat (LATENCY + 2) @(posedge clk);
      phase_used.push_back($signed(sco_phase));
      if (cfg_new[`PVL_CFG_SCO_EN] && $signed(sco_rate) != clamp_rate(init_rate)) begin
        $error("%s: late initial rate not applied, rate %0d", name, $signed(sco_rate));
        errors++;
      end
    end
    send_error(int'(rnd(longint'(51) * clamp_rate(init_rate), 10)));
    for (int n = 1; n < symbols; n++) begin
      boundary(`PVL_TYPE_DATA, n);
      phase_used.push_back($signed(sco_phase));
      if (n >= 2) begin
        truth = true_rate * (4352.0 + 1088.0 * (n - 2)) / 1073741824.0;
        residual = truth - phase_used[n-2] / 16384.0;
        residual += noise * ($urandom_range(0, 2000) - 1000.0) / 577.0;
        error_value = $rtoi($floor(residual * 16384.0 + 0.5));
        if (error_value > 32767) error_value = 32767;
        if (error_value < -32768) error_value = -32768;
        send_error(error_value);
      end
    end
    if (!cfg_new[`PVL_CFG_SCO_EN]) return;

    // Measure every data body of the frame
    sum   = 0.0;
    worst = 0.0;
    for (int k = 0; k < symbols; k++) begin
      truth = true_rate * (4352.0 + 1088.0 * k) / 1073741824.0;
      residual = truth - phase_used[k] / 16384.0;
      sum += residual ** 2;
      if (residual < 0.0) residual = -residual;
      if ((init_in_header || k > 0) && residual > worst) worst = residual;
    end
    $display("%s: residual %0.4f samples RMS over %0d bodies, worst %0.4f %s", name,
             $sqrt(sum / symbols), symbols, worst, init_in_header ? "from DATA 0" : "after DATA 0");
    $display("%s: rate %0d against %0d", name, $signed(sco_rate), true_rate);
    if ($sqrt(sum / symbols) > 1.0 / 32.0) begin
      $error("%s: residual timing error above 1/32 sample", name);
      errors++;
    end
  endtask

  // Compare every output
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (sco_valid) begin
      expect_t e;
      outputs++;
      if (expected.size() == 0) begin
        $error("[%0d] unexpected output", cycle);
        errors++;
      end else begin
        e = expected.pop_front();
        if ($signed(sco_phase) != e.phase || $signed(sco_rate) != e.rate || cycle != e.cycle) begin
          $error("[%0d] got phase %0d rate %0d, expected phase %0d rate %0d at %0d", cycle,
                 $signed(sco_phase), $signed(sco_rate), e.phase, e.rate, e.cycle);
          errors++;
        end
      end
    end
    if ($signed(sco_rate) > RATE_LIMIT || $signed(sco_rate) < -RATE_LIMIT) begin
      $error("[%0d] rate outside the clamp", cycle);
      errors++;
    end
  end

  initial begin
    rst_n          = 1'b0;
    flush          = 1'b0;
    cfg_new        = '0;
    cfg_old        = '0;
    cfg_epoch      = 1'b0;
    frame_start    = 1'b0;
    body_valid     = 1'b0;
    body_first     = 1'b0;
    body_tag       = '0;
    sco_init_valid = 1'b0;
    sco_init_rate  = '0;
    sco_err_valid  = 1'b0;
    sco_err        = '0;
    errors         = 0;
    outputs        = 0;
    cycle          = 0;
    ref_restart();
    cfg_new[`PVL_CFG_SCO_EN] = 1'b1;
    cfg_new[`PVL_CFG_SCO_KP] = 16'h0400;
    cfg_new[`PVL_CFG_SCO_KI] = 16'h0040;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    $display("loop at +100 ppm, initial estimate 5 ppm high");
    run_frame(PPM100, PPM100 + 5369, 300, 0.01, 150, "+100 ppm");
    $display("loop at -100 ppm, initial estimate 8 ppm low");
    run_frame(-PPM100, -PPM100 - 8590, 300, 0.01, 150, "-100 ppm");

    $display("faster gains at +100 ppm");
    cfg_new[`PVL_CFG_SCO_KP] = 16'h1000;
    cfg_new[`PVL_CFG_SCO_KI] = 16'h0400;
    run_frame(PPM100, PPM100 - 20000, 200, 0.02, 100, "fast +100 ppm");
    cfg_new[`PVL_CFG_SCO_KP] = 16'h0400;
    cfg_new[`PVL_CFG_SCO_KI] = 16'h0040;

    $display("clamp of the initial rate and of the loop");
    run_frame(200000, 300000, 40, 0.0, 1000, "clamp high");
    if ($signed(sco_rate) != RATE_LIMIT) begin
      $error("rate not clamped at the upper limit");
      errors++;
    end
    run_frame(-200000, -300000, 40, 0.0, 1000, "clamp low");
    if ($signed(sco_rate) != -RATE_LIMIT) begin
      $error("rate not clamped at the lower limit");
      errors++;
    end

    $display("initial rate during the header body, as in the full receiver");
    run_frame_late(PPM100, PPM100 + 9663, 2000, 0.045, 1'b1, "header +100 ppm");
    run_frame_late(-PPM100, -PPM100 - 9663, 2000, 0.045, 1'b1, "header -100 ppm");

    $display("initial rate after the header");
    run_frame_late(PPM100, PPM100 + 9663, 2000, 0.045, 1'b0, "late +100 ppm");
    run_frame_late(-PPM100, -PPM100 - 9663, 2000, 0.045, 1'b0, "late -100 ppm");

    $display("initial rate with the header and during the header update");
    start_frame();
    boundary(`PVL_TYPE_TRAIN1, 0);
    boundary(`PVL_TYPE_TRAIN2, 0);
    header_with_init(PPM100 + 1000, 0);
    boundary(`PVL_TYPE_DATA, 0);
    start_frame();
    boundary(`PVL_TYPE_TRAIN1, 0);
    boundary(`PVL_TYPE_TRAIN2, 0);
    header_with_init(-PPM100 - 1000, 3);
    boundary(`PVL_TYPE_DATA, 0);
    boundary(`PVL_TYPE_DATA, 1);

    $display("loop disabled");
    cfg_new[`PVL_CFG_SCO_EN] = 1'b0;
    run_frame(PPM100, PPM100, 10, 0.0, 1000, "disabled");
    run_frame_late(PPM100, PPM100, 10, 0.0, 1'b0, "disabled late");
    run_frame_late(PPM100, PPM100, 10, 0.0, 1'b1, "disabled header");
    if (sco_rate != 0 || sco_phase != 0) begin
      $error("disabled loop moved");
      errors++;
    end
    cfg_new[`PVL_CFG_SCO_EN] = 1'b1;

    $display("frame start in the middle of a frame");
    start_frame();
    boundary(`PVL_TYPE_TRAIN1, 0);
    boundary(`PVL_TYPE_TRAIN2, 0);
    send_init(50000);
    boundary(`PVL_TYPE_HEADER, 0);
    boundary(`PVL_TYPE_DATA, 0);
    start_frame();
    repeat (2) @(posedge clk);
    if (sco_rate != 0 || sco_phase != 0) begin
      $error("frame start left the loop running");
      errors++;
    end
    boundary(`PVL_TYPE_DATA, 1);
    run_frame(-PPM100, -PPM100, 20, 0.0, 1000, "after restart");

    $display("flush and reset in the middle of a frame");
    boundary(`PVL_TYPE_DATA, 20);
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    ref_restart();
    boundary(`PVL_TYPE_DATA, 21);
    run_frame(PPM100, PPM100, 20, 0.0, 1000, "after flush");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    ref_restart();
    boundary(`PVL_TYPE_DATA, 21);
    run_frame(PPM100, PPM100, 20, 0.0, 1000, "after reset");

    repeat (20) @(posedge clk);
    if (expected.size() != 0) begin
      $error("%0d outputs missing", expected.size());
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d loop outputs matched", outputs);
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog expired");
  end

endmodule
