// Equalizer tests and observation point

  import "DPI-C" function void pvl_model_set_table_entry(input int loading, input int k,
                                                         input int bits);
  import "DPI-C" function int pvl_model_tx_point(input int frame, input int symbol, input int k,
                                                 output real re, output real im);

  localparam int EqFrames = 16;
  localparam int EqBands = 8;
  localparam real EqUnit = 4096.0;

  // Probe state
  bit eq_probe_seen = 1'b0;
  int eq_frame = -1;
  int eq_bins = 0;
  bit eq_verbose = 1'b0;

  // Error per frame, per subcarrier, per symbol and per band
  real eq_frame_err[EqFrames];
  real eq_frame_pow[EqFrames];
  real eq_k_err[EqFrames][512];
  int eq_k_count[EqFrames][512];
  int eq_k_snr[EqFrames][512];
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

  // Set up the equalizer scenarios, and return 0 for a name that is not one of them
  function automatic bit eq_setup();
    case (test_name)
      "top_eq_sco_table": begin
        // Load 1024-QAM where the interpolation error allows it
        num_frames = 3;
        snr_db = 45.0;
        channel_name = "sco_plus100ppm";
        uses_tables = 1;
        for (int k = 1; k < 512; k++) pvl_model_set_table_entry(0, k, k < 385 ? 10 : 0);
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 0, 0, f ? 30 : 1, 8704);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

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
    if (kind != int'(`PVL_TYPE_DATA) || eq_frame < 0 || eq_frame >= EqFrames) return;
    bits = pvl_model_tx_point(eq_frame, symbol, k, x_re, x_im);
    if (bits <= 0) return;
    e_re = real'(re) / EqUnit - x_re;
    e_im = real'(im) / EqUnit - x_im;
    err = e_re * e_re + e_im * e_im;
    pow = x_re * x_re + x_im * x_im;
    band = k * EqBands / 512;
    eq_frame_err[eq_frame] += err;
    eq_frame_pow[eq_frame] += pow;
    eq_k_err[eq_frame][k] += err;
    eq_k_count[eq_frame][k]++;
    eq_k_snr[eq_frame][k] = snr;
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
    if (!eq_probe_seen) return;
    if ($value$plusargs("eq_dump=%s", path)) eq_dump(path);
    $display("  equalizer probe: %0d bins, %0d frames", eq_bins, eq_frame + 1);
    if (eq_verbose)
      for (int f = 0; f <= eq_frame && f < EqFrames && f < num_frames; f++) eq_print_frame(f);
  endtask
