// Equalizer tests and observation point

  import "DPI-C" function void pvl_model_set_drive(input real dco_sigma, input real aco_sigma);
  import "DPI-C" function void pvl_model_set_data_gain(input real gain);
  import "DPI-C" function real pvl_model_data_alpha();
  import "DPI-C" function real pvl_model_train_alpha();
  import "DPI-C" function real pvl_model_rx_snr_db(input int k, output real clip, output real noise,
                                                   output real interp, output real estimate);
  import "DPI-C" function real pvl_model_rx_evm_zf_db(input int frame);
  import "DPI-C" function real pvl_model_rx_k_error_db(input int frame, input int k);
  import "DPI-C" function real pvl_model_rx_evm_pilot_db(input int frame);
  import "DPI-C" function real pvl_model_rx_k_error_pilot_db(input int frame, input int k);
  import "DPI-C" function real pvl_model_rx_k_claim_db(input int frame, input int k, input int mmse);
  import "DPI-C" function real pvl_model_rx_leak_db(input int k);
  import "DPI-C" function int pvl_model_rx_k_common(input int frame, input int k, output real re,
                                                    output real im);
  import "DPI-C" function real pvl_model_rx_header_snr_db(input int k, output real clip, output real noise,
                                                          output real drift, output real estimate);
  import "DPI-C" function real pvl_model_rx_header_pilot(input int k);
  import "DPI-C" function real pvl_model_rx_header_pilot_noise(input int k);
  import "DPI-C" function real pvl_model_rx_header_leak_db(input int frame, input int k);
  import "DPI-C" function int pvl_model_header_point(input int frame, input int k, output real re,
                                                     output real im);
  import "DPI-C" function int pvl_model_loading_from_snr(input int loading, input real gap_db,
                                                         input int max_bits);
  import "DPI-C" function void pvl_model_clip_levels(output int levels, output int bias);
  import "DPI-C" function int pvl_model_tx_point(input int frame, input int symbol, input int k,
                                                 output real re, output real im);
  import "DPI-C" function int pvl_model_fixed_eq(input int frame, input int symbol, input int k,
                                                 output int re, output int im, output int snr);
  import "DPI-C" function int pvl_model_fixed_heff(input int frame, input int symbol, input int k,
                                                   output int re, output int im);

  localparam int EqFrames = 16;
  localparam int EqBands = 8;
  localparam real EqUnit = 4096.0;

  // Probe state
  bit eq_probe_seen = 1'b0;
  int eq_frame = -1;
  int eq_bins = 0;
  bit eq_verbose = 1'b0;

  // Data bins against the model's bit-exact path
  int eq_exact_checked = 0;
  int eq_exact_point_differ = 0;
  int eq_exact_snr_differ = 0;

  // Compared data bins whose Heff is strong enough that the equalizer's scale step gives q <= 3
  int eq_strong_checked = 0;
  int eq_strong_point_differ = 0;
  int eq_strong_largest = 0;
  bit eq_strong_needed = 1'b0;

  // Bins that reach the probe before the model has run their frame, kept until it has
  typedef struct {
    int frame;
    int symbol;
    int k;
    int re;
    int im;
    int snr;
  } eq_bin_t;

  bit eq_exact_defer = 1'b0;
  int eq_exact_taken = 0;
  eq_bin_t eq_deferred[$];

  // Error per frame, per subcarrier, per symbol and per band
  real eq_frame_err[EqFrames];
  real eq_frame_pow[EqFrames];
  real eq_k_err[EqFrames][512];
  real eq_k_pow[EqFrames][512];
  int eq_k_count[EqFrames][512];
  int eq_k_snr[EqFrames][512];
  real eq_k_inverse_snr[EqFrames][512];
  real eq_k_common_re[EqFrames][512];
  real eq_k_common_im[EqFrames][512];
  real eq_h_err[512];
  real eq_h_pow[512];
  real eq_h_inverse_snr[512];
  int eq_h_count[512];
  real eq_h_leak[512];
  real eq_h_block_err[EqFrames][8];
  real eq_h_frame_err[EqFrames][512];
  real eq_h_block_claim[EqFrames][8];
  real eq_sym_err[EqFrames][MaxNsym];
  real eq_sym_pow[EqFrames][MaxNsym];
  real eq_band_err[EqFrames][EqBands];
  real eq_band_pow[EqFrames][EqBands];
  int eq_frame_symbols[EqFrames];
  real eq_sym_cross_re[EqFrames][MaxNsym];
  real eq_sym_cross_im[EqFrames][MaxNsym];

  // Read the observation options, and an SCO rate that overrides the channel's
  task automatic eq_plusargs();
    real ppm;
    if ($test$plusargs("eq_verbose")) eq_verbose = 1'b1;
    if ($value$plusargs("sco_ppm=%f", ppm)) pvl_model_set_sco(ppm);
  endtask

  // Scenario settings of the equalizer tests
  bit eq_mmse = 1'b0;
  bit eq_checks = 1'b0;
  bit eq_invariant = 1'b0;
  bit eq_calibrate = 1'b0;
  bit eq_leak = 1'b0;
  bit eq_leak_band = 1'b0;
  bit eq_header = 1'b0;
  bit eq_snr_range = 1'b0;
  int eq_zf_from = -1;
  real eq_drive = 0.0;
  real eq_data_gain = 1.0;
  real eq_gap_db = 0.0;

  // Set up the equalizer scenarios, and return 0 for a name that is not one of them
  function automatic bit eq_setup();
    void'($value$plusargs("drive=%f", eq_drive));
    case (test_name)
      "top_eq_evm_clip": begin
        // Clip both rails (the upper one in ACO) with MMSE on, then zero forcing from frame 2
        num_frames = 4;
        snr_db = 30.0;
        eq_mmse = 1'b1;
        eq_checks = 1'b1;
        eq_invariant = 1'b1;
        eq_calibrate = 1'b1;
        eq_zf_from = 2;
        for (int f = 0; f < 4; f++) pvl_model_set_frame(f, 4, 0, 8, 8704);
      end
      "top_eq_dr14": begin
        // Drive the data 25% harder than the training, so the data clip and the training hardly
        num_frames = 3;
        snr_db = 30.0;
        eq_mmse = 1'b1;
        eq_checks = 1'b1;
        eq_invariant = 1'b1;
        eq_data_gain = 1.25;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 4, 0, 8, 8704);
      end
      "top_eq_mmse_sweep": begin
        // MOD 1 to 10 and a loading table with MMSE on, every LLR against the model
        num_frames = 11;
        snr_db = 45.0;
        uses_tables = 1;
        eq_mmse = 1'b1;
        for (int f = 0; f < 10; f++) pvl_model_set_frame(f, f + 1, 0, 2, 8704);
        pvl_model_set_frame(10, 0, 2, 2, 8704);
      end
      "top_eq_mmse_sco": begin
        num_frames = 2;
        snr_db = 45.0;
        channel_name = "sco_plus100ppm";
        eq_mmse = 1'b1;
        for (int f = 0; f < 2; f++) pvl_model_set_frame(f, 6, 0, 20, 8704);
      end
      "top_eq_leak": begin
        // Training drift leakage: error per block of 64 subcarriers against the drift-free model
        num_frames = 2;
        snr_db = 45.0;
        eq_leak = 1'b1;
        for (int f = 0; f < 2; f++) pvl_model_set_frame(f, 2, 0, 16, 8704);
      end
      "top_eq_leak_band": begin
        // Training drift leakage: error per block of 8 subcarriers up to k = 511 against the residual
        num_frames = 2;
        snr_db = 45.0;
        eq_leak_band = 1'b1;
        for (int f = 0; f < 2; f++) pvl_model_set_frame(f, 2, 0, 16, 8704);
      end
      "top_eq_header_sco": begin
        // Header error per subcarrier against its effective SNR with the header body's leakage
        num_frames = 12;
        snr_db = 15.0;
        eq_mmse = 1'b1;
        eq_header = 1'b1;
        for (int f = 0; f < 12; f++) pvl_model_set_frame(f, 2, 0, 1, 8704);
      end
      "top_eq_invariant_sco": begin
        // Every subcarrier's error against the effective SNR with the interpolation error
        num_frames = 2;
        snr_db = 45.0;
        eq_invariant = 1'b1;
        for (int f = 0; f < 2; f++) pvl_model_set_frame(f, 2, 0, 16, 8704);
      end
      "top_eq_snr_range": begin
        num_frames = 2;
        snr_db = 45.0;
        eq_mmse = 1'b1;
        eq_snr_range = 1'b1;
        for (int f = 0; f < 2; f++) pvl_model_set_frame(f, 6, 0, 4, 8704);
      end
      "top_eq_sco_table": begin
        // Load 1024-QAM only where the effective SNR with the interpolation error allows it
        num_frames = 3;
        snr_db = 45.0;
        channel_name = "sco_plus100ppm";
        uses_tables = 1;
        eq_mmse = 1'b1;
        eq_gap_db = 9.8;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 0, 0, f ? 30 : 1, 8704);
      end
      default: return track_setup();
    endcase
    return 1'b1;
  endfunction

  // Apply the drive, the data gain and a loading table from the effective SNR
  task automatic eq_before_build();
    int bits;
    if (eq_drive > 0.0) pvl_model_set_drive(eq_drive, eq_drive);
    pvl_model_set_data_gain(eq_data_gain);
    if (eq_gap_db > 0.0) begin
      bits = pvl_model_loading_from_snr(0, eq_gap_db, 10);
      $display("loading table 0 from the effective SNR with a %.1f dB gap: %0d bits a symbol (bits in hex, . for none)",
               eq_gap_db, bits);
      for (int k = 1; k < 512; k += 64) begin
        string line = "";
        for (int j = k; j < k + 64 && j < 512; j++)
          line = {line, pvl_model_get_table_entry(0, j) == 0 ? "." :
                        $sformatf("%1h", 4'(pvl_model_get_table_entry(0, j)))};
        $display("  k %3d: %s", k, line);
      end
    end
    if (eq_drive > 0.0 || eq_data_gain != 1.0)
      $display("drive sigma %.3f, data gain %.2f: alpha %.4f (data) and %.4f (training)",
               eq_drive, eq_data_gain, pvl_model_data_alpha(), pvl_model_train_alpha());
  endtask

  // Program MMSE_EN, the clip levels and the bias, and the switch to zero forcing
  task automatic eq_program();
    int levels;
    int bias;
    track_program();
    if (!eq_mmse) return;
    pvl_model_clip_levels(levels, bias);
    $display("[%0d] MMSE on: CLIP_LEVELS 0x%08h, BIAS 0x%04h", cycle, levels, bias);
    write_config(`PVL_REG_CLIP_LEVELS, 32'(levels));
    write_config(`PVL_REG_BIAS, 32'(bias));
    write_config(`PVL_REG_EQ_CTRL, (sco_enabled ? 32'h0000_0002 : 32'h0) | 32'h1 | track_ctrl_bits());
    if (eq_zf_from > 0) begin
      commit_at.push_back(pvl_model_frame_end(eq_zf_from - 1) + 500);
      commit_reg.push_back(`PVL_REG_EQ_CTRL);
      commit_value.push_back((sco_enabled ? 32'h0000_0002 : 32'h0) | track_ctrl_bits());
    end
  endtask

  // Take one equalized bin from the probe
  function automatic void note_eq_bin(input int frame_id, input int kind, input int symbol,
                                      input int k, input int re, input int im, input int snr,
                                      input bit first, input bit last);
    real x_re;
    real x_im;
    real e_re;
    real e_im;
    real err;
    real pow;
    int bits;
    int band;
    eq_probe_seen = 1'b1;
    eq_bins++;
    if (kind == int'(`PVL_TYPE_HEADER) && first) eq_frame++;
    if (kind == int'(`PVL_TYPE_HEADER) && eq_frame >= 0 && eq_frame < EqFrames &&
        pvl_model_header_point(eq_frame, k, x_re, x_im) > 0) begin
      e_re = real'(re) / EqUnit - x_re;
      e_im = real'(im) / EqUnit - x_im;
      eq_h_err[k] += e_re * e_re + e_im * e_im;
      eq_h_frame_err[eq_frame][k] = e_re * e_re + e_im * e_im;
      eq_h_pow[k] += x_re * x_re + x_im * x_im;
      eq_h_leak[k] += 10.0 ** (pvl_model_rx_header_leak_db(eq_frame, k) / 10.0);
      eq_h_count[k]++;
      if (eq_snr_value(snr) > 0.0) begin
        eq_h_inverse_snr[k] += 1.0 / eq_snr_value(snr);
        eq_h_block_err[eq_frame][k / 64] += e_re * e_re + e_im * e_im;
        eq_h_block_claim[eq_frame][k / 64] += 1.0 / eq_snr_value(snr);
      end
    end
    if (kind != int'(`PVL_TYPE_DATA) || eq_frame < 0 || eq_frame >= EqFrames) return;
    evm_report_note_bin(eq_frame, symbol, k, re, im);
    eq_take_exact(eq_frame, symbol, k, re, im, snr);
    bits = pvl_model_tx_point(eq_frame, symbol, k, x_re, x_im);
    if (bits <= 0) return;
    e_re = real'(re) / EqUnit - x_re;
    e_im = real'(im) / EqUnit - x_im;
    track_note_bin(eq_frame, symbol, k, e_re, e_im, x_re, x_im, first);
    err = e_re * e_re + e_im * e_im;
    pow = x_re * x_re + x_im * x_im;
    band = k * EqBands / 512;
    eq_frame_err[eq_frame] += err;
    eq_frame_pow[eq_frame] += pow;
    eq_k_err[eq_frame][k] += err;
    eq_k_pow[eq_frame][k] += pow;
    eq_k_count[eq_frame][k]++;
    eq_k_common_re[eq_frame][k] += (e_re * x_re + e_im * x_im) / pow;
    eq_k_common_im[eq_frame][k] += (e_im * x_re - e_re * x_im) / pow;
    eq_k_snr[eq_frame][k] = snr;
    if (eq_snr_value(snr) > 0.0) eq_k_inverse_snr[eq_frame][k] += 1.0 / eq_snr_value(snr);
    if (symbol < MaxNsym) begin
      eq_sym_err[eq_frame][symbol] += err;
      eq_sym_pow[eq_frame][symbol] += pow;
      eq_sym_cross_re[eq_frame][symbol] += e_re * x_re + e_im * x_im;
      eq_sym_cross_im[eq_frame][symbol] += e_im * x_re - e_re * x_im;
      if (symbol + 1 > eq_frame_symbols[eq_frame]) eq_frame_symbols[eq_frame] = symbol + 1;
    end
    eq_band_err[eq_frame][band] += err;
    eq_band_pow[eq_frame][band] += pow;
  endfunction

  // Compare a data bin now, or keep it until the stream has passed the end of its frame
  function automatic void eq_take_exact(input int frame, input int symbol, input int k,
                                        input int re, input int im, input int snr);
    eq_exact_taken++;
    if (eq_exact_defer && adc_driven <= pvl_model_frame_end(frame) + 16)
      eq_deferred.push_back('{frame, symbol, k, re, im, snr});
    else
      eq_compare_exact(frame, symbol, k, re, im, snr);
  endfunction

  // Compare the kept bins of every frame that the model has run
  function automatic void eq_compare_deferred(input bit all);
    while (eq_deferred.size() > 0 &&
           (all || adc_driven > pvl_model_frame_end(eq_deferred[0].frame) + 16)) begin
      eq_bin_t bin = eq_deferred.pop_front();
      eq_compare_exact(bin.frame, bin.symbol, bin.k, bin.re, bin.im, bin.snr);
    end
  endfunction

  always @(posedge clk) if (eq_deferred.size() > 0) eq_compare_deferred(1'b0);

  // Compare one data bin's point and eq_snr with the bit-exact path, where it has the frame
  function automatic void eq_compare_exact(input int frame, input int symbol, input int k,
                                           input int re, input int im, input int snr);
    int model_re;
    int model_im;
    int model_snr;
    int heff_re;
    int heff_im;
    bit strong_bin = 1'b0;
    if (pvl_model_fixed_eq(frame, symbol, k, model_re, model_im, model_snr) != 0) return;
    eq_exact_checked++;

    // Count the bins whose Heff leaves the scale step q <= 3
    if (pvl_model_fixed_heff(frame, symbol, k, heff_re, heff_im) == 0) begin
      if (heff_re > eq_strong_largest || -heff_re > eq_strong_largest)
        eq_strong_largest = heff_re < 0 ? -heff_re : heff_re;
      if (heff_im > eq_strong_largest || -heff_im > eq_strong_largest)
        eq_strong_largest = heff_im < 0 ? -heff_im : heff_im;
      strong_bin = eq_scale_shift(heff_re, heff_im) <= 3;
      if (strong_bin) eq_strong_checked++;
    end
    if (16'(re) != 16'(model_re) || 16'(im) != 16'(model_im)) begin
      eq_exact_point_differ++;
      if (strong_bin) eq_strong_point_differ++;
      if (eq_exact_point_differ <= 4)
        $display("  frame %0d symbol %0d k %0d: equalized point (%0d, %0d), bit-exact path (%0d, %0d)",
                 frame, symbol, k, $signed(16'(re)), $signed(16'(im)), $signed(16'(model_re)),
                 $signed(16'(model_im)));
    end
    if (16'(snr) != 16'(model_snr)) begin
      eq_exact_snr_differ++;
      if (eq_exact_snr_differ <= 4)
        $display("  frame %0d symbol %0d k %0d: eq_snr 0x%04h, bit-exact path 0x%04h", frame, symbol, k,
                 16'(snr), 16'(model_snr));
    end
  endfunction

  // Magnitude bits of a two's complement value, as ones() of the datapath specification
  function automatic int eq_ones(input int value);
    return value < 0 ? -1 - value : value;
  endfunction

  // Scale step q of the equalizer's per-bin arithmetic
  function automatic int eq_scale_shift(input int heff_re, input int heff_im);
    return 15 - $clog2((eq_ones(heff_re) | eq_ones(heff_im)) + 1);
  endfunction

  function automatic real eq_db(input real err, input real pow);
    if (pow <= 0.0) return 0.0;
    if (err <= 0.0) return -99.0;
    return 10.0 * $log10(err / pow);
  endfunction

  // Measured EVM of a frame at the observation point
  function automatic real eq_frame_evm(input int frame);
    return eq_db(eq_frame_err[frame], eq_frame_pow[frame]);
  endfunction

  // Print the measured error per symbol and per band
  task automatic eq_print_frame(input int frame);
    string line;
    $display("  frame %0d at the equalizer output: EVM %.2f dB, double-precision model %.2f dB",
             frame, eq_frame_evm(frame), pvl_model_rx_evm_db(frame));
    line = "";
    for (int b = 0; b < EqBands; b++)
      line = {line, $sformatf(" %.1f", eq_db(eq_band_err[frame][b], eq_band_pow[frame][b]))};
    $display("    EVM by band of 64 subcarriers (dB):%s", line);
    line = "";
    for (int n = 0; n < eq_frame_symbols[frame]; n++) begin
      line = {line, $sformatf(" %.1f", eq_db(eq_sym_err[frame][n], eq_sym_pow[frame][n]))};
      if (n % 15 == 14 || n + 1 == eq_frame_symbols[frame]) begin
        $display("    EVM by data symbol (dB):%s", line);
        line = "";
      end
    end
    // Split off the common complex gain error of each symbol
    line = "";
    for (int n = 0; n < eq_frame_symbols[frame]; n++) begin
      real gre = eq_sym_cross_re[frame][n] / eq_sym_pow[frame][n];
      real gim = eq_sym_cross_im[frame][n] / eq_sym_pow[frame][n];
      line = {line, $sformatf(" %.1f", eq_db(gre * gre + gim * gim, 1.0))};
      if (n % 15 == 14 || n + 1 == eq_frame_symbols[frame]) begin
        $display("    common gain error by data symbol (dB):%s", line);
        line = "";
      end
    end
  endtask

  // Value of the unsigned SNR float
  function automatic real eq_snr_value(input int word);
    int exp = (word >> 11) & 31;
    if (exp == 0) return 0.0;
    return (1.0 + real'(word & 2047) / 2048.0) * (2.0 ** (exp - 8));
  endfunction

  // Upper quantile of chi-square with dof degrees over dof, at 1e-6 (Wilson and Hilferty)
  function automatic real eq_chi2_margin(input real dof);
    real c = 2.0 / (9.0 * dof);
    real t = 1.0 - c + 4.7534 * $sqrt(c);
    return t * t * t;
  endfunction

  // Smoothing window of the channel estimate at subcarrier k
  function automatic int eq_window(input int k);
    int i = AcoBuild ? (k - 1) / 2 : k - 1;
    int na = AcoBuild ? 256 : 511;
    int w = 2;
    return (i < w ? i : w) + (na - 1 - i < w ? na - 1 - i : w) + 1;
  endfunction

  int eq_evm_checked = 0;
  real eq_evm_worst = 0.0;
  real eq_report_worst = 0.0;

  // Check a report against the probe and the model
  task automatic eq_check_report();
    real measured;
    real expected;
    real reported;
    if (rpt_frame >= EqFrames || !eq_probe_seen) return;
    measured = eq_frame_evm(rpt_frame);
    reported = real'($signed(rpt_beats[5][47:32])) / 4.0;
    if (eq_checks) begin
      expected = pvl_model_rx_evm_db(rpt_frame);
      $display("[%0d] report %0d: EVM at the equalizer output %.2f dB, double-precision model %.2f dB (%s dB), report %.2f dB",
               cycle, rpt_frame, measured, expected, signed_text(measured - expected, 2), reported);
      $display("[%0d] report %0d: double-precision model with the specified pilot gain and slope %.2f dB",
               cycle, rpt_frame, pvl_model_rx_evm_pilot_db(rpt_frame));
      eq_evm_checked++;
      if ((measured - expected > eq_evm_worst) || (expected - measured > eq_evm_worst))
        eq_evm_worst = measured > expected ? measured - expected : expected - measured;
      if ((reported - measured > eq_report_worst) || (measured - reported > eq_report_worst))
        eq_report_worst = reported > measured ? reported - measured : measured - reported;
      if (measured - expected > 0.5 || expected - measured > 0.5)
        fail($sformatf("frame %0d: equalized EVM %.2f dB is more than 0.5 dB from the model's %.2f dB",
                       rpt_frame, measured, expected));
      if (reported - measured > 0.5 || measured - reported > 0.5)
        fail($sformatf("report %0d: mean EVM %.2f dB is more than 0.5 dB from the %.2f dB measured at the equalizer",
                       rpt_frame, reported, measured));
    end
    if (eq_snr_range) eq_check_snr_range();
  endtask

  // The report's mean SNR of a 45 dB link against the model
  task automatic eq_check_snr_range();
    real reported;
    real sum = 0.0;
    real probe = 0.0;
    real probe_square = 0.0;
    int count = 0;
    real clip, noise, interp, estimate, snr_db, expected, spread, margin, inverse, tracked;
    for (int k = 1; k < 512; k++) begin
      if (eq_k_count[rpt_frame][k] == 0) continue;
      snr_db = pvl_model_rx_snr_db(k, clip, noise, interp, estimate);
      // The noise estimate of the window is a mean of 2c exponential terms, so 1/n is biased by 2c/(2c-2)
      inverse = 1.0 / ((10.0 ** (snr_db / 10.0)) * (2.0 * eq_window(k)) / (2.0 * eq_window(k) - 2.0));
      // Add the error of the tracked pilot values, which eq_snr carries as the tracking term
      tracked = 0.0;
      for (int n = 0; n < eq_frame_symbols[rpt_frame]; n++) tracked += pvl_model_rx_track_term(n, k);
      if (eq_frame_symbols[rpt_frame] > 0) inverse += tracked / eq_frame_symbols[rpt_frame];
      sum += 1.0 / inverse;
      probe += eq_snr_value(eq_k_snr[rpt_frame][k]);
      probe_square += eq_snr_value(eq_k_snr[rpt_frame][k]) ** 2;
      count++;
    end
    reported = real'($signed(rpt_beats[5][63:48])) / 4.0;
    if (count == 0) begin
      fail($sformatf("report %0d: no data subcarrier seen at the equalizer", rpt_frame));
      return;
    end
    expected = 10.0 * $log10(sum / count);

    // Allow 4.75 sigma of the mean, whose windows of five share their noise estimate
    spread = $sqrt(probe_square / count - (probe / count) ** 2) / (probe / count);
    margin = 4.75 * 4.343 * spread * $sqrt(5.0 / count);
    $display("[%0d] report %0d: mean SNR %.2f dB, equalizer output %.2f dB, model %.2f dB (margin %.2f dB)",
             cycle, rpt_frame, reported, 10.0 * $log10(probe / count + 1e-30), expected, margin);
    if (expected <= 40.0)
      fail($sformatf("report %0d: the model's SNR %.2f dB does not exceed 40 dB, so the range is not tested",
                     rpt_frame, expected));

    // The report rounds down to a quarter dB after a logarithm truncated to six bits
    if (reported <= 40.0 || reported - expected > margin || expected - reported > margin + 0.32)
      fail($sformatf("report %0d: mean SNR %.2f dB, the model gives %.2f dB (margin %.2f dB, above 40 dB)",
                     rpt_frame, reported, expected, margin));
  endtask

  // Error that every symbol of a frame shares on subcarrier k, less the same in the model's receiver
  function automatic real eq_shared_error(input int frame, input int k);
    real model_re, model_im, common_re, common_im;
    void'(pvl_model_rx_k_common(frame, k, model_re, model_im));
    common_re = eq_k_common_re[frame][k] / eq_k_count[frame][k] - model_re;
    common_im = eq_k_common_im[frame][k] / eq_k_count[frame][k] - model_im;
    return common_re * common_re + common_im * common_im;
  endfunction

  // Every subcarrier's error over a frame within the bound of its effective SNR
  task automatic eq_check_invariant(input int frame);
    int checked = 0;
    int misses = 0;
    real worst = 0.0;
    int worst_k = 0;
    real clip, noise, interp, estimate, residual, bound, mean, margin;
    for (int k = 1; k < 512; k++) begin
      int n = eq_k_count[frame][k];
      if (n == 0) continue;
      void'(pvl_model_rx_snr_db(k, clip, noise, interp, estimate));
      residual = 10.0 ** (pvl_model_rx_leak_db(k) / 10.0);
      margin = eq_chi2_margin(2.0 * n);

      // Pilot gain error adds 1/16 of the bin's noise. The estimate's error and the drift-leakage
      // residual that the kernel leaves in H are each one draw for the frame (13.8 = -ln 1e-6).
      bound = (clip + noise + interp - residual) * (1.0 + 1.0 / 16.0) * margin +
              (estimate + residual) * 13.8155 * eq_k_pow[frame][k] / n + 2.0 * (2.0 / EqUnit) ** 2;
      mean = eq_k_err[frame][k] / n;
      checked++;
      if (mean / bound > worst) begin
        worst = mean / bound;
        worst_k = k;
      end
      if (mean > bound) begin
        misses++;
        if (misses <= 5)
          fail($sformatf("frame %0d k %0d: mean error %.2f dB over %0d symbols above the bound %.2f dB (model SNR %.2f dB, shared error %.2f dB against a residual of %.2f dB)",
                         frame, k, 10.0 * $log10(mean), n, 10.0 * $log10(bound),
                         -10.0 * $log10(clip + noise + interp + estimate),
                         10.0 * $log10(eq_shared_error(frame, k) + 1e-30),
                         10.0 * $log10(residual + 1e-30)));
      end
    end
    $display("  frame %0d: %0d subcarriers within the bound of the effective SNR, %0d above, worst %.2f dB of the bound at k %0d",
             frame, checked - misses, misses, 10.0 * $log10(worst + 1e-30), worst_k);
    if (checked == 0) fail($sformatf("frame %0d: no subcarrier to check against its bound", frame));
  endtask

  // Compare the measured error with the error that eq_snr claims, frame by frame against the model's receiver
  task automatic eq_check_calibration(input int frame);
    real measured = 0.0;
    real claimed = 0.0;
    real model_measured = 0.0;
    real model_pilot = 0.0;
    real model_claimed = 0.0;
    real clip, noise, interp, estimate, ratio, expected, pilot;
    bit mmse = eq_zf_from < 0 || frame < eq_zf_from;
    int count = 0;
    for (int k = 1; k < 512; k++) begin
      int n = eq_k_count[frame][k];
      if (n == 0 || eq_k_inverse_snr[frame][k] <= 0.0) continue;
      void'(pvl_model_rx_snr_db(k, clip, noise, interp, estimate));
      measured += eq_k_err[frame][k] / n;
      claimed += eq_k_inverse_snr[frame][k] / n;

      // Take the model's error on the same samples, with the Farrow error that it leaves out
      model_measured += 10.0 ** (pvl_model_rx_k_error_db(frame, k) / 10.0) + interp;
      model_pilot += 10.0 ** (pvl_model_rx_k_error_pilot_db(frame, k) / 10.0) + interp;
      model_claimed += 10.0 ** (pvl_model_rx_k_claim_db(frame, k, int'(mmse)) / 10.0);
      count++;
    end
    if (count == 0) begin
      fail($sformatf("frame %0d: no SNR to compare", frame));
      return;
    end
    ratio = 10.0 * $log10(measured / claimed);
    expected = 10.0 * $log10(model_measured / model_claimed);
    pilot = 10.0 * $log10(model_pilot / model_claimed);
    $display("  frame %0d (%s): measured error %.2f dB above what eq_snr claims, model's receiver %.2f dB (%.2f dB with the specified pilot gain and slope)",
             frame, mmse ? "MMSE" : "zero forcing", ratio, expected, pilot);
    if (ratio - expected > 0.5 || expected - ratio > 0.5)
      fail($sformatf("frame %0d: eq_snr understates the error by %.2f dB, the model's receiver by %.2f dB",
                     frame, ratio, expected));
  endtask

  // Error per block of 64 subcarriers up to k = 400 against the drift-free model
  task automatic eq_check_leak(input int frame);
    for (int first = 1; first <= 400; first += 64) begin
      real err = 0.0;
      real allowed = 0.0;
      int count = 0;
      real clip, noise, interp, estimate, bound;
      for (int k = first; k < first + 64 && k <= 400; k++) begin
        if (eq_k_count[frame][k] == 0) continue;
        void'(pvl_model_rx_snr_db(k, clip, noise, interp, estimate));
        err += eq_k_err[frame][k];
        // Take the model receiver's own error on the same samples, with the Farrow error that it leaves
        // out; the kernel's residual is left to the -40 dB below
        interp -= 10.0 ** (pvl_model_rx_leak_db(k) / 10.0);
        allowed += (10.0 ** (pvl_model_rx_k_error_db(frame, k) / 10.0) + interp) * eq_k_count[frame][k];
        count += eq_k_count[frame][k];
      end
      if (count == 0) begin
        fail($sformatf("frame %0d: no data subcarrier in block %0d", frame, first));
        continue;
      end
      // The estimator may leave -40 dB of leakage below k = 400
      bound = (allowed / count) * eq_chi2_margin(2.0 * count) + 1.0e-4;
      $display("  frame %0d k %3d to %3d: error %.2f dB, drift-free model %.2f dB, bound %.2f dB",
               frame, first, first + 63 > 400 ? 400 : first + 63, 10.0 * $log10(err / count),
               10.0 * $log10(allowed / count), 10.0 * $log10(bound));
      if (err / count > bound)
        fail($sformatf("frame %0d k %0d to %0d: equalized error %.2f dB above the bound %.2f dB",
                       frame, first, first + 63 > 400 ? 400 : first + 63,
                       10.0 * $log10(err / count), 10.0 * $log10(bound)));
    end
  endtask

  // Error per block of 8 subcarriers up to k = 511 against the drift-free model and the kernel's residual
  task automatic eq_check_leak_band(input int frame);
    int blocks = 0;
    int misses = 0;
    for (int first = 1; first < 512; first += 8) begin
      real err = 0.0;
      real allowed = 0.0;
      real residual = 0.0;
      real drift_free = 0.0;
      real common = 0.0;
      real leak;
      int count = 0;
      int used = 0;
      real clip, noise, interp, estimate, bound;
      for (int k = first; k < first + 8 && k < 512; k++) begin
        if (eq_k_count[frame][k] == 0) continue;
        void'(pvl_model_rx_snr_db(k, clip, noise, interp, estimate));
        leak = 10.0 ** (pvl_model_rx_leak_db(k) / 10.0);
        err += eq_k_err[frame][k];
        drift_free += 10.0 ** (pvl_model_rx_k_error_db(frame, k) / 10.0) * eq_k_count[frame][k];
        residual += leak * eq_k_count[frame][k];

        // Split off the error that every symbol shares, which is the channel estimate's
        common += eq_shared_error(frame, k) * eq_k_count[frame][k];

        // The rate term holds the Farrow error, which each symbol draws anew
        allowed += (10.0 ** (pvl_model_rx_k_error_db(frame, k) / 10.0) + interp - leak) *
                   eq_k_count[frame][k];
        count += eq_k_count[frame][k];
        used++;
      end
      if (used == 0) continue;
      blocks++;

      // The kernel's residual sits in H, one draw for the frame that neighbouring bins share
      // (13.8 = -ln 1e-6)
      bound = (allowed / count) * eq_chi2_margin(2.0 * count) + (residual / count) * 13.8155;
      $display("  frame %0d k %3d to %3d: error %.2f dB, drift-free model %.2f dB, bound %.2f dB%s; shared error against the model %.2f dB, residual %.2f dB",
               frame, first, first + 7 > 511 ? 511 : first + 7, 10.0 * $log10(err / count),
               10.0 * $log10(drift_free / count), 10.0 * $log10(bound),
               err / count > bound ? " (above)" : "", 10.0 * $log10(common / count + 1e-30),
               10.0 * $log10(residual / count + 1e-30));
      if (err / count > bound) begin
        misses++;
        if (misses <= 8)
          fail($sformatf("frame %0d k %0d to %0d: equalized error %.2f dB above the bound %.2f dB",
                         frame, first, first + 7 > 511 ? 511 : first + 7,
                         10.0 * $log10(err / count), 10.0 * $log10(bound)));
      end
    end
    $display("  frame %0d: %0d of %0d blocks of 8 subcarriers above the bound", frame, misses, blocks);
    if (blocks == 0) fail($sformatf("frame %0d: no block of data subcarriers to check", frame));
  endtask

  // Every header subcarrier's error over the frames within the bound of the header's effective SNR
  task automatic eq_check_header();
    int checked = 0;
    int misses = 0;
    real worst = 0.0;
    real measured = 0.0;
    real claimed = 0.0;
    real model_claim = 0.0;
    real clip, noise, drift, estimate, bound, mean, margin, own, random, residual, dof, shift;
    for (int k = 1; k < 512; k++) begin
      int n = eq_h_count[k];
      if (n == 0) continue;
      void'(pvl_model_rx_header_snr_db(k, clip, noise, drift, estimate));

      // Each frame draws its own noise, estimate and pilot noise, and the model gives each frame's
      // own header drift error with the pilot gain and slope that it causes. The sum over the frames
      // is then noncentral chi-square, taken at the degrees of freedom of Patnaik's approximation.
      // The kernel's residual in H is one draw for every frame (13.8 = -ln 1e-6).
      own = eq_h_leak[k] / n;
      random = clip + noise + estimate + pvl_model_rx_header_pilot_noise(k);
      residual = 10.0 ** (pvl_model_rx_leak_db(k) / 10.0);
      dof = 2.0 * n;
      shift = dof * own / random;
      margin = eq_chi2_margin((dof + shift) ** 2 / (dof + 2.0 * shift));
      bound = ((random + own) * margin + residual * 13.8155) * eq_h_pow[k] / n +
              2.0 * (2.0 / EqUnit) ** 2;
      mean = eq_h_err[k] / n;
      measured += mean;
      claimed += eq_h_inverse_snr[k] / n;
      model_claim += noise + drift + estimate;
      checked++;
      if (mean / bound > worst) worst = mean / bound;
      if (mean > bound) begin
        int worst_frame = 0;
        for (int f = 1; f < EqFrames && f < num_frames; f++)
          if (eq_h_frame_err[f][k] > eq_h_frame_err[worst_frame][k]) worst_frame = f;
        misses++;
        if (misses <= 5)
          fail($sformatf("header k %0d: mean error %.2f dB over %0d frames above the bound %.2f dB (model SNR %.2f dB, drift %.2f dB; frame %0d alone %.2f dB)",
                         k, 10.0 * $log10(mean), n, 10.0 * $log10(bound),
                         -10.0 * $log10(clip + noise + drift + estimate), 10.0 * $log10(drift + 1e-30),
                         worst_frame, 10.0 * $log10(eq_h_frame_err[worst_frame][k] + 1e-30)));
      end
    end
    if (checked == 0) begin
      fail("no header subcarrier to check against its bound");
      return;
    end
    $display("  header: %0d subcarriers within the bound of the model's effective SNR, %0d above, worst %.2f dB of the bound",
             checked - misses, misses, 10.0 * $log10(worst + 1e-30));
    $display("  header: measured error %.2f dB, eq_snr claims %.2f dB, model's SNR %.2f dB (means over subcarriers)",
             10.0 * $log10(measured / checked), 10.0 * $log10(claimed / checked + 1e-30),
             10.0 * $log10(model_claim / checked));
    // Compare the error that eq_snr claims with the model's, per block of 64 subcarriers
    for (int first = 1; first < 512; first += 64) begin
      real e = 0.0;
      real c = 0.0;
      real d = 0.0;
      real o = 0.0;
      real num = 0.0;
      real den = 0.0;
      real ratio, expected, sum, square, spread, margin;
      int frames = 0;
      int count = 0;
      for (int k = first; k < first + 64 && k < 512; k++) begin
        if (eq_h_count[k] == 0 || eq_h_inverse_snr[k] <= 0.0) continue;
        void'(pvl_model_rx_header_snr_db(k, clip, noise, drift, estimate));
        e += eq_h_err[k] / eq_h_count[k];
        c += eq_h_inverse_snr[k] / eq_h_count[k];
        d += drift;
        o += eq_h_leak[k] / eq_h_count[k];
        num += clip + noise + estimate + pvl_model_rx_header_pilot_noise(k) +
               eq_h_leak[k] / eq_h_count[k] + 10.0 ** (pvl_model_rx_leak_db(k) / 10.0);
        den += noise * (1.0 + 1.0 / (2.0 * eq_window(k))) + drift;
        count++;
      end
      if (count == 0) continue;
      ratio = 10.0 * $log10(e / c);
      expected = 10.0 * $log10(num / den);

      // Allow 4.75 standard deviations of the mean over frames, from the spread of the frames' own ratios
      sum = 0.0;
      square = 0.0;
      for (int f = 0; f < EqFrames && f < num_frames; f++) begin
        real r;
        if (eq_h_block_claim[f][first / 64] <= 0.0 || eq_h_block_err[f][first / 64] <= 0.0) continue;
        r = 10.0 * $log10(eq_h_block_err[f][first / 64] / eq_h_block_claim[f][first / 64]);
        sum += r;
        square += r * r;
        frames++;
      end
      if (frames < 4) begin
        fail($sformatf("header k %0d to %0d: %0d frames, too few to judge the SNR", first, first + 63, frames));
        continue;
      end
      spread = $sqrt((square - sum * sum / frames) / (frames - 1));
      margin = 4.75 * spread / $sqrt(real'(frames));
      $display("    header k %3d to %3d: error %.2f dB, eq_snr claims %.2f dB (%.2f dB below the error, model %.2f dB, margin %.2f dB), drift term %.2f dB, the frames' own drift error %.2f dB",
               first, first + 63, 10.0 * $log10(e / count), 10.0 * $log10(c / count), ratio, expected,
               margin, 10.0 * $log10(d / count + 1e-30), 10.0 * $log10(o / count + 1e-30));
      if (ratio - expected > margin || expected - ratio > margin)
        fail($sformatf("header k %0d to %0d: eq_snr understates the error by %.2f dB, the model by %.2f dB (margin %.2f dB)",
                       first, first + 63, ratio, expected, margin));
    end
  endtask

  // Write the mean error of every subcarrier of every frame, one line each
  task automatic eq_dump(input string path);
    int file;
    file = $fopen(path, "w");
    if (file == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(file, "# frame k symbols mean_error_db snr_code");
    for (int f = 0; f <= eq_frame && f < EqFrames; f++)
      for (int k = 1; k < 512; k++)
        if (eq_k_count[f][k] > 0)
          $fdisplay(file, "%0d %0d %0d %.3f %0d", f, k, eq_k_count[f][k],
                    eq_db(eq_k_err[f][k], eq_k_count[f][k]), eq_k_snr[f][k]);
    $fclose(file);
  endtask

  // Report what the probe saw
  task automatic eq_summary();
    string path;
    track_summary();
    if (!eq_probe_seen) begin
      if (eq_checks || eq_invariant || eq_leak || eq_leak_band || eq_header || eq_snr_range ||
          eq_strong_needed)
        fail("the equalizer probe saw no bin, so its checks did not run");
      return;
    end
    if ($value$plusargs("eq_dump=%s", path)) eq_dump(path);
    eq_compare_deferred(1'b1);
    $display("  equalizer probe: %0d bins, %0d frames", eq_bins, eq_frame + 1);
    $display("  data bins against the bit-exact path: %0d compared of %0d seen, %0d points and %0d eq_snr words differ",
             eq_exact_checked, eq_exact_taken, eq_exact_point_differ, eq_exact_snr_differ);
    if (eq_exact_defer && eq_exact_checked < eq_exact_taken)
      fail($sformatf("the bit-exact path gave no value for %0d of %0d data bins",
                     eq_exact_taken - eq_exact_checked, eq_exact_taken));
    if (eq_exact_point_differ > 0 || eq_exact_snr_differ > 0)
      fail($sformatf("%0d equalized points and %0d eq_snr words differ from the bit-exact path",
                     eq_exact_point_differ, eq_exact_snr_differ));
    $display("  data bins with |Heff| of 2048 or more on an axis (q <= 3): %0d compared, %0d points differ, largest component %0d",
             eq_strong_checked, eq_strong_point_differ, eq_strong_largest);
    if (eq_strong_needed && eq_strong_checked == 0)
      fail("no compared data bin had |Heff| of 2048 or more, so the rounding of the channel power was not reached");
    if (eq_verbose)
      for (int f = 0; f <= eq_frame && f < EqFrames && f < num_frames; f++) eq_print_frame(f);
    if (eq_checks && eq_evm_checked > 0)
      $display("  EVM at the equalizer within %.2f dB of the model and %.2f dB of the reports over %0d frames",
               eq_evm_worst, eq_report_worst, eq_evm_checked);
    if (eq_checks && eq_evm_checked < num_frames)
      fail($sformatf("EVM compared for %0d of %0d frames", eq_evm_checked, num_frames));
    for (int f = 0; f < num_frames && f < EqFrames; f++) begin
      if (eq_invariant) eq_check_invariant(f);
      if (eq_calibrate) eq_check_calibration(f);
      if (eq_leak) eq_check_leak(f);
      if (eq_leak_band) eq_check_leak_band(f);
    end
    if (eq_header) eq_check_header();
  endtask
