// Pilot tracking tests

  import "DPI-C" function real pvl_model_rx_track_term(input int symbol, input int k);
  import "DPI-C" function real pvl_model_rx_track_mean(input int count, input int k, output real dof,
                                                       output real fixed);
  import "DPI-C" function real pvl_model_rx_track_slope(input int symbol, output real raw);
  import "DPI-C" function int pvl_model_fixed_pilots(input int frame, input int symbol,
                                                     output int raw_re, output int raw_im,
                                                     output int raw_slope, output int track_re,
                                                     output int track_im, output int track_slope);

  localparam int TrackFrames = 8;
  localparam int TrackSymbols = 208;
  localparam int TrackBlock = 32;
  localparam int TrackBlocks = 512 / TrackBlock;
  localparam real TrackPi = 3.14159265358979;
  localparam real TrackDraw = 13.8155;
  localparam real TrackSigma = 4.8916;
  localparam int TrackGainK = 225;

  // Scenario settings
  bit track_on = 1'b0;
  bit track_bound = 1'b0;
  bit track_rate = 1'b0;
  bit track_gain = 1'b0;
  int track_first_block = 0;
  int track_last_symbol = TrackSymbols - 1;
  bit track_integral_off = 1'b0;
  int track_depth = 32;

  // Model terms of every subcarrier, relative to the point
  bit track_terms_ready = 1'b0;
  real track_base[512];
  real track_estimate[512];

  // Error sums per frame, DATA symbol and block of subcarriers
  real track_err[TrackFrames][TrackSymbols][TrackBlocks];
  real track_base_sum[TrackFrames][TrackSymbols][TrackBlocks];
  real track_est_sum[TrackFrames][TrackSymbols][TrackBlocks];
  real track_trk_sum[TrackFrames][TrackSymbols][TrackBlocks];
  int track_count[TrackFrames][TrackSymbols][TrackBlocks];

  // Weighted sums for the gain and slope fit of each symbol
  real fit_w[TrackFrames][TrackSymbols];
  real fit_wk[TrackFrames][TrackSymbols];
  real fit_wkk[TrackFrames][TrackSymbols];
  real fit_wre[TrackFrames][TrackSymbols];
  real fit_wim[TrackFrames][TrackSymbols];
  real fit_wkim[TrackFrames][TrackSymbols];
  int track_symbols[TrackFrames];

  // Pilot values of the design, as the equalizer takes them
  int pg_gain_re_seen = 0;
  int pg_gain_im_seen = 0;
  int pg_slope_seen = 0;
  bit pg_fresh = 1'b0;
  int pg_raw_re[TrackFrames][TrackSymbols];
  int pg_raw_im[TrackFrames][TrackSymbols];
  int pg_raw_slope[TrackFrames][TrackSymbols];
  bit pg_raw_seen[TrackFrames][TrackSymbols];

  // Set up the pilot tracking scenarios, and return 0 for a name that is not one of them
  function automatic bit track_setup();
    case (test_name)
      "top_track_bound": begin
        // Two frames of 104 QPSK symbols at 30 dB with the loop on, the upper band checked
        num_frames = 2;
        snr_db = 30.0;
        loop_always = 1'b1;
        track_bound = 1'b1;
        track_first_block = 384 / TrackBlock;
        track_last_symbol = 100;
        for (int f = 0; f < 2; f++) pvl_model_set_frame(f, 2, 0, 104, 8704);
      end
      "top_track_rate": begin
        // KI = 0 keeps the rate error that the training leaves for the whole frame
        num_frames = 2;
        snr_db = 20.0;
        loop_always = 1'b1;
        track_rate = 1'b1;
        track_integral_off = 1'b1;
        for (int f = 0; f < 2; f++) pvl_model_set_frame(f, 2, 0, 104, 8704);
      end
      "top_track_qam1024": begin
        // One- to four-symbol 1024-QAM frames with MMSE on, the whole band of DATA 0 to DATA 3 checked
        num_frames = 8;
        snr_db = 45.0;
        channel_name = "sco_plus100ppm";
        eq_mmse = 1'b1;
        track_bound = 1'b1;
        track_last_symbol = 3;
        for (int f = 0; f < 8; f++) pvl_model_set_frame(f, 10, 0, f < 4 ? 1 : f < 6 ? f - 2 : 4, 8704);
      end
      "top_track_gain": begin
        // Six frames, because the channel estimate's error at the pilots is one draw per frame
        num_frames = 6;
        snr_db = 30.0;
        channel_name = "sco_plus100ppm";
        track_gain = 1'b1;
        for (int f = 0; f < 6; f++) pvl_model_set_frame(f, 2, 0, 100, 8704);
      end
      default: return 1'b0;
    endcase
    track_on = 1'b1;
    return 1'b1;
  endfunction

  // TRACK_DEPTH field of EQ_CTRL
  function automatic logic [31:0] track_ctrl_bits();
    return 32'(track_depth) << 8;
  endfunction

  // Keep the trackers at their reset depth, and turn the loop's integral path off for the rate error
  task automatic track_program();
    void'($value$plusargs("track_depth=%d", track_depth));
    write_config(`PVL_REG_EQ_CTRL, (sco_enabled ? 32'h0000_0002 : 32'h0) | track_ctrl_bits());
    if (!track_integral_off) return;
    $display("[%0d] SCO_GAINS: KP 1024, KI 0", cycle);
    write_config(`PVL_REG_SCO_GAINS, 32'h0000_0400);
  endtask

  // Take the model's terms once the stream is built
  function automatic void track_prepare();
    real clip, noise, interp, estimate;
    if (track_terms_ready) return;
    for (int k = 0; k < 512; k++) begin
      track_base[k] = 0.0;
      track_estimate[k] = 0.0;
      if (k == 0) continue;
      void'(pvl_model_rx_snr_db(k, clip, noise, interp, estimate));
      track_base[k] = clip + noise + interp;
      track_estimate[k] = estimate;
    end
    track_terms_ready = 1'b1;
  endfunction

  // Keep the pilot values of the last pg_valid
  function automatic void note_pilot_values(input int gain_re, input int gain_im, input int slope);
    pg_gain_re_seen = gain_re;
    pg_gain_im_seen = gain_im;
    pg_slope_seen = slope;
    pg_fresh = 1'b1;
  endfunction

  // Take one equalized DATA bin with its transmitted point
  function automatic void track_note_bin(input int frame, input int symbol, input int k,
                                         input real e_re, input real e_im, input real x_re,
                                         input real x_im, input bit first);
    real pow = x_re * x_re + x_im * x_im;
    real err = e_re * e_re + e_im * e_im;
    real u_re, u_im, w;
    int block = k / TrackBlock;
    if (!track_on || frame < 0 || frame >= TrackFrames || symbol >= TrackSymbols || pow <= 0.0) return;
    track_prepare();
    if (first && pg_fresh) begin
      pg_raw_re[frame][symbol] = pg_gain_re_seen;
      pg_raw_im[frame][symbol] = pg_gain_im_seen;
      pg_raw_slope[frame][symbol] = pg_slope_seen;
      pg_raw_seen[frame][symbol] = 1'b1;
      pg_fresh = 1'b0;
    end
    if (symbol + 1 > track_symbols[frame]) track_symbols[frame] = symbol + 1;
    track_err[frame][symbol][block] += err;
    track_base_sum[frame][symbol][block] += pow * track_base[k];
    track_est_sum[frame][symbol][block] += pow * track_estimate[k];
    track_trk_sum[frame][symbol][block] += pow * pvl_model_rx_track_term(symbol, k);
    track_count[frame][symbol][block]++;

    // Fit u = e / x to a complex gain error and a phase slope, weighted by the inverse variance
    u_re = (e_re * x_re + e_im * x_im) / pow;
    u_im = (e_im * x_re - e_re * x_im) / pow;
    w = pow / (track_base[k] + track_estimate[k]);
    fit_w[frame][symbol] += w;
    fit_wk[frame][symbol] += w * k;
    fit_wkk[frame][symbol] += w * k * k;
    fit_wre[frame][symbol] += w * u_re;
    fit_wim[frame][symbol] += w * u_im;
    fit_wkim[frame][symbol] += w * k * u_im;
  endfunction

  // Fitted slope of a symbol in samples (the applied slope less the true one) and its variance
  function automatic real track_fit_slope(input int f, input int n, output real variance);
    real mean_k = fit_wk[f][n] / fit_w[f][n];
    real skk = fit_wkk[f][n] - fit_w[f][n] * mean_k * mean_k;
    real slope = (fit_wkim[f][n] - mean_k * fit_wim[f][n]) / skk;
    real scale = 1024.0 / (2.0 * TrackPi);
    variance = scale * scale / (2.0 * skk);
    return slope * scale;
  endfunction

  // Fitted error power at subcarrier k of a symbol, and the variance of the fit itself
  function automatic real track_fit_error(input int f, input int n, input int k, output real variance);
    real mean_k = fit_wk[f][n] / fit_w[f][n];
    real skk = fit_wkk[f][n] - fit_w[f][n] * mean_k * mean_k;
    real slope = (fit_wkim[f][n] - mean_k * fit_wim[f][n]) / skk;
    real re = fit_wre[f][n] / fit_w[f][n];
    real im = fit_wim[f][n] / fit_w[f][n] + slope * (k - mean_k);
    variance = 1.0 / fit_w[f][n] + (k - mean_k) * (k - mean_k) / (2.0 * skk);
    return re * re + im * im;
  endfunction

  // Lower quantile of chi-square with dof degrees over dof, at 1e-6 (Wilson and Hilferty)
  function automatic real track_chi2_low(input real dof);
    real c = 2.0 / (9.0 * dof);
    real t = 1.0 - c - 4.7534 * $sqrt(c);
    return t > 0.0 ? t * t * t : 0.0;
  endfunction

  // Compare the design's raw pilot values with the model's bit-exact ones
  task automatic track_check_raw(input int f);
    int raw_re, raw_im, raw_slope, trk_re, trk_im, trk_slope;
    int compared = 0;
    int differ = 0;
    for (int n = 0; n < track_symbols[f]; n++) begin
      if (!pg_raw_seen[f][n]) continue;
      if (pvl_model_fixed_pilots(f, n, raw_re, raw_im, raw_slope, trk_re, trk_im, trk_slope) != 0) begin
        fail($sformatf("frame %0d DATA %0d: the model's bit-exact path gives no pilot values", f, n));
        return;
      end
      compared++;
      if (pg_raw_re[f][n] != raw_re || pg_raw_im[f][n] != raw_im || pg_raw_slope[f][n] != raw_slope) begin
        differ++;
        if (differ <= 4)
          fail($sformatf("frame %0d DATA %0d: pilot gain (%0d, %0d) slope %0d, bit-exact model gives (%0d, %0d) slope %0d",
                         f, n, pg_raw_re[f][n], pg_raw_im[f][n], pg_raw_slope[f][n], raw_re, raw_im,
                         raw_slope));
      end
    end
    $display("  frame %0d: raw pilot gain and slope of %0d DATA symbols compared with the model, %0d differ",
             f, compared, differ);
    if (compared < track_symbols[f])
      fail($sformatf("frame %0d: pilot values seen for %0d of %0d DATA symbols", f, compared,
                     track_symbols[f]));
  endtask

  // Every symbol's error per block of subcarriers within the bound of the model's effective SNR
  task automatic track_check_bound(input int f);
    int checked = 0;
    int misses = 0;
    real worst = 0.0;
    int worst_symbol = 0;
    int worst_block = 0;
    for (int n = 0; n < track_symbols[f] && n <= track_last_symbol; n++) begin
      for (int b = track_first_block; b < TrackBlocks; b++) begin
        int c = track_count[f][n][b];
        real bound;
        if (c == 0) continue;
        // Noise draws per bin; the estimate is one draw per window of five; the tracked pilot
        // error is one draw for the whole symbol
        bound = track_base_sum[f][n][b] * eq_chi2_margin(2.0 * c) +
                track_est_sum[f][n][b] * eq_chi2_margin(2.0 * c / 5.0) +
                track_trk_sum[f][n][b] * TrackDraw + 2.0 * c * (2.0 / EqUnit) ** 2;
        checked++;
        if (track_err[f][n][b] / bound > worst) begin
          worst = track_err[f][n][b] / bound;
          worst_symbol = n;
          worst_block = b;
        end
        if (track_err[f][n][b] > bound) begin
          misses++;
          if (misses <= 6)
            fail($sformatf("frame %0d DATA %0d k %0d to %0d: error %.2f dB above the bound %.2f dB (tracked pilot term %.2f dB)",
                           f, n, b * TrackBlock, b * TrackBlock + TrackBlock - 1,
                           10.0 * $log10(track_err[f][n][b] / c), 10.0 * $log10(bound / c),
                           10.0 * $log10(track_trk_sum[f][n][b] / c + 1e-30)));
        end
      end
    end
    $display("  frame %0d: %0d blocks of %0d subcarriers within the bound of the effective SNR, %0d above, worst %.2f dB of the bound (DATA %0d, k from %0d)",
             f, checked - misses, TrackBlock, misses, 10.0 * $log10(worst + 1e-30), worst_symbol,
             worst_block * TrackBlock);
    if (checked == 0) fail($sformatf("frame %0d: no block to check against its bound", f));
  endtask

  // The tracked slope against the raw one, symbol by symbol
  task automatic track_check_rate(input int f);
    int raw_re, raw_im, raw_slope, trk_re, trk_im, trk_slope;
    real tracked, raw, variance, sigma_track, sigma_raw, limit;
    real square_track = 0.0;
    real square_raw = 0.0;
    real model_raw = 0.0;
    int count = 0;
    int misses = 0;
    for (int n = 0; n < track_symbols[f]; n++) begin
      if (fit_w[f][n] <= 0.0) continue;
      if (pvl_model_fixed_pilots(f, n, raw_re, raw_im, raw_slope, trk_re, trk_im, trk_slope) != 0) begin
        fail($sformatf("frame %0d DATA %0d: the model's bit-exact path gives no pilot values", f, n));
        return;
      end
      tracked = track_fit_slope(f, n, variance);
      raw = tracked + real'(raw_slope - trk_slope) / 16384.0;
      sigma_track = pvl_model_rx_track_slope(n, sigma_raw);
      limit = TrackSigma * $sqrt(sigma_track * sigma_track + variance);
      square_track += tracked * tracked;
      square_raw += raw * raw;
      model_raw += sigma_raw * sigma_raw;
      count++;
      if (n < 4 || n % 16 == 0)
        $display("  frame %0d DATA %3d: tracked slope error %.5f, raw %.5f sample (model RMS %.5f and %.5f, fit %.5f)",
                 f, n, tracked, raw, sigma_track, sigma_raw, $sqrt(variance));
      if (sigma_track > sigma_raw * 1.0001)
        fail($sformatf("frame %0d DATA %0d: the model's tracked slope RMS %.5f exceeds the raw %.5f",
                       f, n, sigma_track, sigma_raw));
      if ((tracked < 0.0 ? -tracked : tracked) > limit &&
          (tracked < 0.0 ? -tracked : tracked) > (raw < 0.0 ? -raw : raw)) begin
        misses++;
        if (misses <= 6)
          fail($sformatf("frame %0d DATA %0d: tracked slope error %.5f sample, worse than the raw %.5f and the model's limit %.5f",
                         f, n, tracked, raw, limit));
      end
    end
    if (count == 0) begin
      fail($sformatf("frame %0d: no symbol to measure the slope on", f));
      return;
    end
    $display("  frame %0d: slope error RMS over %0d symbols %.5f tracked, %.5f raw (model raw %.5f); %0d symbols worse than both the raw and the limit",
             f, count, $sqrt(square_track / count), $sqrt(square_raw / count), $sqrt(model_raw / count),
             misses);
  endtask

  // The tracked gain's error at the pilots' centre against the model's, over all symbols of the frames
  task automatic track_check_gain();
    real measured = 0.0;
    real tracked = 0.0;
    real fixed = 0.0;
    real fit = 0.0;
    real dof_sum = 0.0;
    real tracked_dof, frame_fixed, variance, error, mean, dof, high, low, expected;
    int symbols = 0;
    for (int f = 0; f < num_frames && f < TrackFrames; f++) begin
      int n_count = track_symbols[f];
      real frame_fit = 0.0;
      if (n_count == 0) continue;
      for (int n = 0; n < n_count; n++) begin
        measured += track_fit_error(f, n, TrackGainK, variance);
        frame_fit += variance;
      end
      expected = n_count * pvl_model_rx_track_mean(n_count, TrackGainK, tracked_dof, frame_fixed);
      tracked += expected - n_count * frame_fixed;
      fixed += n_count * frame_fixed;
      fit += frame_fit;
      // Satterthwaite's degrees of freedom of the sum over the frames, with the fit's own error
      dof_sum += expected * expected / tracked_dof + frame_fit * frame_fit / (2.0 * n_count);
      symbols += n_count;
    end
    if (symbols == 0) begin
      fail("no DATA symbol to measure the pilot gain on");
      return;
    end
    mean = (tracked + fixed + fit) / symbols;
    dof = (tracked + fixed + fit) ** 2 / dof_sum;
    high = eq_chi2_margin(dof);
    low = track_chi2_low(dof);
    error = measured / symbols;
    $display("  pilot gain error at k = %0d over %0d symbols: %.2f dB, model %.2f dB (tracked %.2f, channel estimate %.2f, fit %.2f dB), %.1f degrees of freedom, limits %.2f to %.2f dB",
             TrackGainK, symbols, 10.0 * $log10(error + 1e-30), 10.0 * $log10(mean),
             10.0 * $log10(tracked / symbols + 1e-30), 10.0 * $log10(fixed / symbols + 1e-30),
             10.0 * $log10(fit / symbols + 1e-30), dof, 10.0 * $log10(mean * low + 1e-30),
             10.0 * $log10(mean * high));
    if (error > mean * high || error < mean * low)
      fail($sformatf("pilot gain error %.2f dB outside %.2f to %.2f dB of the model",
                     10.0 * $log10(error + 1e-30), 10.0 * $log10(mean * low + 1e-30),
                     10.0 * $log10(mean * high)));
  endtask

  // Run the checks of the pilot tracking tests
  task automatic track_summary();
    if (!track_on) return;
    if (!eq_probe_seen) begin
      fail("the equalizer probe saw no bin, so the pilot tracking checks did not run");
      return;
    end
    for (int f = 0; f < num_frames && f < TrackFrames; f++) begin
      if (track_symbols[f] == 0) begin
        fail($sformatf("frame %0d: no DATA symbol seen at the equalizer", f));
        continue;
      end
      track_check_raw(f);
      if (track_bound) track_check_bound(f);
      if (track_rate) track_check_rate(f);
    end
    if (track_gain) track_check_gain();
  endtask
