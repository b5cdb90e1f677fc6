// FFT unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_fft;

  import "DPI-C" function void model_fft_reset();
  import "DPI-C" function void model_fft_sample(
    input int index,
    input int value
  );
  import "DPI-C" function void model_fft_run();
  import "DPI-C" function int model_fft_re(input int k);
  import "DPI-C" function int model_fft_im(input int k);
  import "DPI-C" function int model_fft_bound_errors();

  localparam TAG_W = `PVL_STAG_W;
  localparam SLOTS = 64;
  localparam BINS_PER_PASS = 16 + 511;
  localparam WATCHDOG_CLOCKS = 2000000;
  localparam real NUMPY_TOLERANCE = 5.0;
  localparam real NUMPY_RMS_TOLERANCE = 1.0;
  // Latencies stated in the datapath specification (64-clock CP gaps)
  localparam CP_GAP = 64;
  localparam LATENCY_FIRST_PILOT = 1135;
  localparam LATENCY_LAST_BIN = 1852;

  reg                      clk = 1'b0;
  reg                      rst_n = 1'b0;
  reg                      flush = 1'b0;
  reg                      s_valid = 1'b0;
  reg  [`PVL_SAMPLE_W-1:0] s_sample = '0;
  reg                      s_first = 1'b0;
  reg                      s_last = 1'b0;
  reg  [        TAG_W-1:0] s_tag = '0;
  wire                     m_valid;
  wire [     `PVL_K_W-1:0] m_k;
  wire [   `PVL_BIN_W-1:0] m_re;
  wire [   `PVL_BIN_W-1:0] m_im;
  wire                     m_pilot;
  wire                     m_first;
  wire                     m_last;
  wire [        TAG_W-1:0] m_tag;

  always #1 clk = ~clk;

  pvl_fft dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .s_valid (s_valid),
      .s_sample(s_sample),
      .s_first (s_first),
      .s_last  (s_last),
      .s_tag   (s_tag),
      .m_valid (m_valid),
      .m_k     (m_k),
      .m_re    (m_re),
      .m_im    (m_im),
      .m_pilot (m_pilot),
      .m_first (m_first),
      .m_last  (m_last),
      .m_tag   (m_tag)
  );

  // Expected passes
  int                 expect_re             [SLOTS] [512];
  int                 expect_im             [SLOTS] [512];
  real                numpy_re              [SLOTS] [512];
  real                numpy_im              [SLOTS] [512];
  bit                 has_numpy             [SLOTS];
  bit     [TAG_W-1:0] expect_tag            [SLOTS];
  longint             last_input_cycle      [SLOTS];
  int                 pending               [    $];
  int                 next_slot = 0;

  int                 body                  [ 1024];
  real                body_numpy_re         [  512];
  real                body_numpy_im         [  512];
  bit                 body_has_numpy;

  longint             cycle = 0;
  int                 errors = 0;
  int                 bins_checked = 0;
  int                 passes_checked = 0;
  int                 pass_index = 0;
  real                numpy_error_sum = 0.0;
  real                numpy_error_max = 0.0;
  int                 numpy_count = 0;
  longint             first_pilot_cycle;
  int                 latency_first         [    $];
  int                 latency_last          [    $];
  string              mode;
  int                 gap_percent = 0;

  longint             last_sample_cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (s_valid && s_last) last_sample_cycle <= cycle;
  end

  // Clock of the latest input sample x[1021], which completes the symbol before
  localparam COMPLETE_TO_PILOT = 49;
  longint complete_cycle = 0;
  int     input_index = 0;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      input_index <= 0;
    end else if (s_valid) begin
      if ((s_first ? 0 : input_index) == 1021) complete_cycle <= cycle;
      input_index <= (s_first ? 0 : input_index) + 1;
    end
  end

  // Watchdog
  initial begin
    #(2 * WATCHDOG_CLOCKS);
    $fatal(1, "watchdog: no finish after %0d clocks", WATCHDOG_CLOCKS);
  end

  function automatic bit [TAG_W-1:0] make_tag(input int symbol_type, input int number);
    bit [TAG_W-1:0] tag;
    tag = {$urandom, $urandom};
    tag[`PVL_STAG_TYPE] = symbol_type[2:0];
    tag[`PVL_STAG_SYMBOL] = number[10:0];
    return tag;
  endfunction

  function automatic bit has_bins(input int symbol_type);
    return symbol_type == `PVL_TYPE_TRAIN1 || symbol_type ==
    `PVL_TYPE_TRAIN2
    || symbol_type == `PVL_TYPE_HEADER || symbol_type == `PVL_TYPE_DATA;
  endfunction

  // Drive one body; a nonzero cut stops after that many samples
  task automatic send_body(input int symbol_type, input int number, input int gap_after,
                           input int cut);
    bit [TAG_W-1:0] tag;
    int slot;
    tag  = make_tag(symbol_type, number);
    slot = -1;
    if (has_bins(symbol_type) && cut == 0) begin
      slot = next_slot;
      next_slot = (next_slot + 1) % SLOTS;
      model_fft_reset();
      for (int n = 0; n < 1024; n++) model_fft_sample(n, body[n]);
      model_fft_run();
      for (int k = 1; k < 512; k++) begin
        expect_re[slot][k] = model_fft_re(k);
        expect_im[slot][k] = model_fft_im(k);
        numpy_re[slot][k]  = body_numpy_re[k];
        numpy_im[slot][k]  = body_numpy_im[k];
      end
      has_numpy[slot]  = body_has_numpy;
      expect_tag[slot] = tag;
    end
    for (int n = 0; n < 1024; n++) begin
      if (cut != 0 && n == cut) break;
      while (gap_percent != 0 && $urandom_range(
          99
      ) < gap_percent) begin
        s_valid <= 1'b0;
        @(posedge clk);
      end
      s_valid  <= 1'b1;
      s_sample <= body[n][15:0];
      s_first  <= (n == 0);
      s_last   <= (n == 1023);
      s_tag    <= tag;
      @(posedge clk);
    end
    s_valid <= 1'b0;
    s_first <= 1'b0;
    s_last  <= 1'b0;
    #0.1;
    if (slot >= 0) begin
      last_input_cycle[slot] = last_sample_cycle;
      pending.push_back(slot);
    end
    repeat (gap_after) @(posedge clk);
  endtask

  task automatic fill_random(input int level);
    body_has_numpy = 1'b0;
    for (int n = 0; n < 1024; n++) body[n] = $signed($urandom_range(2 * level, 0)) - level;
  endtask

  task automatic fill_tone(input int k, input real amplitude, input real phase);
    real value;
    body_has_numpy = 1'b1;
    for (int n = 0; n < 1024; n++) begin
      value   = amplitude * $cos(2.0 * 3.14159265358979 * k * n / 1024.0 + phase);
      body[n] = (value > 32767.0) ? 32767 : ((value < -32768.0) ? -32768 : int'(value));
    end
    for (int b = 1; b < 512; b++) begin
      body_numpy_re[b] = 0.0;
      body_numpy_im[b] = 0.0;
      for (int n = 0; n < 1024; n++) begin
        body_numpy_re[b] += body[n] * $cos(2.0 * 3.14159265358979 * b * n / 1024.0) / 32.0;
        body_numpy_im[b] -= body[n] * $sin(2.0 * 3.14159265358979 * b * n / 1024.0) / 32.0;
      end
    end
  endtask

  task automatic fill_constant(input int value);
    body_has_numpy = 1'b0;
    for (int n = 0; n < 1024; n++) body[n] = value;
  endtask

  // Forget every pass that a flush or reset ends
  task automatic drop_pending();
    $display("[%0d] dropped %0d pending passes, the current one after %0d bins", cycle,
             pending.size(), pass_index);
    pending.delete();
    pass_index = 0;
  endtask

  task automatic pulse_flush();
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    drop_pending();
  endtask

  task automatic pulse_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    drop_pending();
  endtask

  // Check the control sidebands after a reset clock edge
  // The house rule resets control state to zero, so these registers hold
  // zero from the first reset edge on, whatever their start-up value.
  bit reset_edge = 1'b0;

  always @(posedge clk) reset_edge <= !rst_n;

  always @(negedge clk) begin
    if (reset_edge) begin
      if ({dut.upper_half_reg, dut.mirror_half_reg, dut.in_first_reg} !== 3'b000 ||
          dut.in_tag_reg !== '0 || dut.tag_queue_reg[0] !== '0 || dut.tag_queue_reg[1] !== '0 ||
          dut.tag_queue_reg[2] !== '0 || dut.tag_queue_reg[3] !== '0 ||
          dut.u_pipeline.u_stage1.m_pos !== '0 || dut.u_pipeline.u_rotate2.m_pos !== '0 ||
          dut.u_pipeline.u_rotate8.pos_pipe_reg[0] !== '0 || dut.u_pipeline.u_stage9.m_pos !== '0) begin
        $error("control sideband not zero after a reset edge: halves %b%b, first %b, tag %h",
               dut.upper_half_reg, dut.mirror_half_reg, dut.in_first_reg, dut.in_tag_reg);
        errors++;
      end
    end
  end

  // Check every bin against the model
  always @(posedge clk) begin
    if (rst_n && !flush && m_valid) begin
      int  slot;
      int  k_expected;
      real error_re;
      real error_im;
      if (pending.size() == 0) begin
        $error("bin k=%0d with no pass expected", m_k);
        errors++;
      end else begin
        slot = pending[0];
        k_expected = (pass_index < 16) ? 17 + 32 * pass_index : pass_index - 15;
        if (m_k != k_expected || m_pilot != (pass_index < 16) || m_first != (pass_index == 0)
            || m_last != (pass_index == BINS_PER_PASS - 1)) begin
          $error("order: got k=%0d pilot=%0d first=%0d last=%0d, expected k=%0d at index %0d", m_k,
                 m_pilot, m_first, m_last, k_expected, pass_index);
          errors++;
        end
        if (m_tag != expect_tag[slot]) begin
          $error("tag mismatch at k=%0d", m_k);
          errors++;
        end
        if ($signed(
                m_re
            ) != expect_re[slot][k_expected] || $signed(
                m_im
            ) != expect_im[slot][k_expected]) begin
          $error("k=%0d got (%0d, %0d) expected (%0d, %0d)", k_expected, $signed(m_re),
                 $signed(m_im), expect_re[slot][k_expected], expect_im[slot][k_expected]);
          errors++;
        end
        if (has_numpy[slot] && numpy_re[slot][k_expected] < 32000.0 && numpy_re[slot][k_expected] > -32000.0
            && numpy_im[slot][k_expected] < 32000.0 && numpy_im[slot][k_expected] > -32000.0) begin
          error_re = $signed(m_re) - numpy_re[slot][k_expected];
          error_im = $signed(m_im) - numpy_im[slot][k_expected];
          if (error_re < 0) error_re = -error_re;
          if (error_im < 0) error_im = -error_im;
          if (error_re > numpy_error_max) numpy_error_max = error_re;
          if (error_im > numpy_error_max) numpy_error_max = error_im;
          numpy_error_sum += error_re * error_re + error_im * error_im;
          numpy_count += 2;
          if (error_re > NUMPY_TOLERANCE || error_im > NUMPY_TOLERANCE) begin
            $error("k=%0d differs from the double-precision DFT by (%f, %f)", k_expected, error_re,
                   error_im);
            errors++;
          end
        end
        if (pass_index == 0) begin
          first_pilot_cycle = cycle;
          if (cycle - complete_cycle != COMPLETE_TO_PILOT) begin
            $error("first pilot %0d clocks after x[1021] of the next body, expected %0d",
                   cycle - complete_cycle, COMPLETE_TO_PILOT);
            errors++;
          end
          latency_first.push_back(int'(cycle - last_input_cycle[slot]));
        end
        bins_checked++;
        pass_index++;
        if (pass_index == BINS_PER_PASS) begin
          latency_last.push_back(int'(cycle - last_input_cycle[slot]));
          pass_index = 0;
          void'(pending.pop_front());
          passes_checked++;
          if (passes_checked % 5 == 0) $display("[%0d] %0d passes checked", cycle, passes_checked);
        end
      end
    end
  end

  task automatic wait_drain();
    int guard;
    guard = 0;
    while (pending.size() != 0 && guard < 4000) begin
      @(posedge clk);
      guard++;
    end
    if (pending.size() != 0) begin
      $error("%0d passes never came out", pending.size());
      errors++;
    end
  endtask

  // Random symbols, gaps, flushes and a reset in mid-traffic
  task automatic run_random();
    int symbol_type;
    $display("random: %0d symbols with valid gaps", 40);
    gap_percent = 20;
    for (int s = 0; s < 40; s++) begin
      case ($urandom_range(
          9
      ))
        0: symbol_type = `PVL_TYPE_FLUSH;
        1: symbol_type = `PVL_TYPE_DISCARD;
        2: symbol_type = `PVL_TYPE_TRAIN1;
        3: symbol_type = `PVL_TYPE_HEADER;
        default: symbol_type = `PVL_TYPE_DATA;
      endcase
      if (symbol_type == `PVL_TYPE_FLUSH) fill_constant(0);
      else fill_random(1 << $urandom_range(15, 8));
      if (s == 13) begin
        $display("random: flush in the middle of a body");
        send_body(symbol_type, s, 0, 1 + $urandom_range(1000));
        pulse_flush();
      end else if (s == 25) begin
        $display("random: reset in the middle of a pass");
        send_body(`PVL_TYPE_DATA, s, 0, 0);
        fill_constant(0);
        send_body(`PVL_TYPE_FLUSH, 0, 200 + $urandom_range(500), 0);
        pulse_reset();
      end else if (s == 30) begin
        $display("random: flush between the pilots and the data of a pass");
        gap_percent = 0;
        send_body(`PVL_TYPE_DATA, s, 0, 0);
        repeat (76) @(posedge clk);
        pulse_flush();
        gap_percent = 20;
      end else begin
        send_body(symbol_type, s, $urandom_range(100), 0);
      end
    end
    fill_constant(0);
    send_body(`PVL_TYPE_FLUSH, 0, 0, 0);
    wait_drain();
  endtask

  // NumPy vectors, tones, saturation and back-to-back bodies
  task automatic run_numpy();
    int file;
    int status;
    int k;
    real re;
    real im;
    string line;
    string cases_path;
    if (!$value$plusargs("CASES=%s", cases_path))
      cases_path = "../../../dv/tests/cases/fft_numpy.txt";
    file = $fopen(cases_path, "r");
    if (file == 0) begin
      $error("cannot open dv/tests/cases/fft_numpy.txt");
      errors++;
      return;
    end
    gap_percent = 10;
    while ($fgets(
        line, file
    )) begin
      if (line.substr(0, 5) != "symbol") continue;
      for (int n = 0; n < 1024; n++) status = $fscanf(file, "%d\n", body[n]);
      for (int b = 1; b < 512; b++) begin
        status = $fscanf(file, "%d %f %f\n", k, re, im);
        body_numpy_re[k] = re;
        body_numpy_im[k] = im;
      end
      body_has_numpy = 1'b1;
      send_body(`PVL_TYPE_DATA, 0, $urandom_range(64), 0);
    end
    $fclose(file);
    fill_constant(0);
    send_body(`PVL_TYPE_FLUSH, 0, 0, 0);
    wait_drain();
  endtask

  task automatic run_tones();
    int tones[5] = '{1, 17, 255, 256, 511};
    $display("tones: k = 1, 17, 255, 256, 511 and full-scale bodies back to back");
    gap_percent = 0;
    foreach (tones[i]) begin
      fill_tone(tones[i], 1900.0, 0.3);
      send_body(`PVL_TYPE_DATA, i, 0, 0);
      fill_tone(tones[i], 40000.0, 1.1);
      body_has_numpy = 1'b0;
      send_body(`PVL_TYPE_TRAIN2, i, 0, 0);
    end
    fill_constant(32767);
    send_body(`PVL_TYPE_HEADER, 0, 0, 0);
    fill_constant(-32768);
    send_body(`PVL_TYPE_DATA, 1, 0, 0);
    for (int n = 0; n < 1024; n++) body[n] = (n % 2 == 0) ? 32767 : -32768;
    body_has_numpy = 1'b0;
    send_body(`PVL_TYPE_DATA, 2, 0, 0);
    fill_random(32767);
    send_body(`PVL_TYPE_DATA, 3, 0, 0);
    fill_constant(0);
    send_body(`PVL_TYPE_FLUSH, 0, 0, 0);
    wait_drain();
  endtask

  // Bodies with CP gaps, where the stated latencies apply
  task automatic run_cp();
    $display("cp: latency with a %0d-clock gap between bodies", CP_GAP);
    gap_percent = 0;
    for (int s = 0; s < 6; s++) begin
      fill_random(4096);
      send_body(`PVL_TYPE_DATA, s, CP_GAP, 0);
    end
    fill_constant(0);
    send_body(`PVL_TYPE_FLUSH, 0, CP_GAP, 0);
    wait_drain();
    foreach (latency_first[i]) begin
      $display("cp: symbol %0d first pilot after %0d clocks, bin 511 after %0d", i,
               latency_first[i], latency_last[i]);
      if (latency_first[i] != LATENCY_FIRST_PILOT || latency_last[i] != LATENCY_LAST_BIN) begin
        $error("latency differs from the stated %0d and %0d", LATENCY_FIRST_PILOT,
               LATENCY_LAST_BIN);
        errors++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    $display("tb_fft: mode %s", mode);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (mode)
      "numpy": run_numpy();
      "tones": run_tones();
      "cp":    run_cp();
      default: run_random();
    endcase
    repeat (20) @(posedge clk);
    if (model_fft_bound_errors() != 0) begin
      $error("the model found %0d values outside their stated widths", model_fft_bound_errors());
      errors++;
    end
    if (numpy_count != 0) begin
      $display("numpy: %0d bins, largest error %f LSB, RMS %f LSB", numpy_count, numpy_error_max,
               $sqrt(numpy_error_sum / numpy_count));
      if ($sqrt(numpy_error_sum / numpy_count) > NUMPY_RMS_TOLERANCE) begin
        $error("RMS error against the double-precision DFT is above %f", NUMPY_RMS_TOLERANCE);
        errors++;
      end
    end
    if (mode == "tones") begin
      foreach (latency_first[i]) begin
        $display("tones: gap-free symbol %0d first pilot after %0d clocks", i, latency_first[i]);
      end
    end
    $display("tb_fft: %0d passes, %0d bins checked", passes_checked, bins_checked);
    if (errors == 0 && passes_checked > 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
