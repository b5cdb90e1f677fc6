// Report EVM against the equalized points

  localparam int EvmDataSymbols = 20;
  localparam int EvmFieldMax = 255;
  localparam real EvmMeanLimitDb = 0.5;
  localparam real EvmPointUnit = 65536.0;
  localparam real EvmErrorLimit = 4.0;

  // Error that the field's sums and logarithm may add beyond its quarter-dB rounding, 0.09
  // quarter dB (datapath specification, Statistics and report, Subcarrier fields)
  localparam real EvmLogBoundDb = 0.0225;

  // Step of the TIA that puts entry 0 of its table at 0xC147, above 0xC000
  localparam real FullScaleTiaDb = 1.2;
  localparam int FullScaleEntryFloor = 32'hC000;

  bit evm_report_on = 1'b0;
  bit evm_full_scale = 1'b0;
  int evm_report_symbols = 0;
  int evm_report_mod = 0;

  // Error of the equalized points per subcarrier
  real evm_k_error[512];
  int evm_k_points[512];
  int evm_points_outside = 0;
  int evm_frame_seen = -1;

  // Report beats of the first report
  logic [63:0] evm_beats[RptBeats];
  int evm_beat_index = 0;
  int evm_reports_taken = 0;

  // Set up one frame of 20 data symbols, QPSK on the flat channel or 16-QAM at full scale
  function automatic bit evm_report_setup();
    case (test_name)
      "top_evm_report": begin
        num_frames = 1;
        snr_db = 40.0;
        pvl_model_set_frame(0, 2, 0, EvmDataSymbols, 8704);
      end
      "top_eq_full_scale": begin
        // Hold gain code 0 on a channel whose peaks pass the ADC rails, AC-coupled in DCO
        num_frames = 1;
        snr_db = 40.0;
        channel_name = AcoBuild ? "full_scale_aco" : "full_scale_dco";
        evm_full_scale = 1'b1;
        eq_strong_needed = 1'b1;
        eq_exact_defer = 1'b1;
        if (!AcoBuild) adc_offset = 0;
        pvl_model_set_tia(FullScaleTiaDb, !AcoBuild);
        pvl_model_set_frame_gain(0, 0);
        pvl_model_set_frame(0, 4, 0, EvmDataSymbols, 8704);
        if (pvl_model_inverse_gain_q14(0) <= FullScaleEntryFloor)
          $fatal(1, "%s: TIA entry 0 is 0x%04h, not above 0x%04h", test_name,
                 pvl_model_inverse_gain_q14(0), FullScaleEntryFloor);
      end
      default: return 1'b0;
    endcase
    evm_report_on = 1'b1;
    for (int k = 0; k < 512; k++) begin
      evm_k_error[k] = 0.0;
      evm_k_points[k] = 0;
    end
    return 1'b1;
  endfunction

  function automatic bit evm_report_owns();
    return evm_report_on;
  endfunction

  // Per-axis constants of b bits (datapath specification, Demapper)
  function automatic void evm_axis_constants(input int b, output int f, output int c,
                                             output int pa);
    int f_table[11] = '{0, 12, 11, 10, 10, 9, 9, 8, 8, 7, 7};
    int c_table[11] = '{0, 32768, 23170, 20066, 25905, 20886, 26545, 21085, 26703, 21135, 26742};
    int pa_table[11] = '{0, 1048576, 741455, 428079, 331589, 205643, 161799, 101847, 80422, 50804,
                         40152};
    f = f_table[b];
    c = c_table[b];
    pa = pa_table[b];
  endfunction

  // Decide one axis as the demapper slices it, and return the decided point in Q4.16
  function automatic int evm_decide_axis(input int x, input int bits, input int m);
    int f;
    int c;
    int pa;
    longint y;
    longint index;
    longint level;
    if (m == 0) return 0;
    evm_axis_constants(bits, f, c, pa);
    y = (longint'(x) * c + (longint'(1) << 14)) >>> 15;
    if (y > 32767 || y < -32768) evm_points_outside++;
    index = (y + (longint'(1) << (m + f))) >>> (f + 1);
    if (index < 0) index = 0;
    if (index > (1 << m) - 1) index = (1 << m) - 1;
    level = 2 * index - (1 << m) + 1;
    return int'((level * pa + 8) >>> 4);
  endfunction

  // Collect the error of one equalized data bin against its decided point
  function automatic void evm_report_note_bin(input int frame, input int symbol, input int k,
                                              input int re, input int im);
    int point_re;
    int point_im;
    real error_re;
    real error_im;
    if (!evm_report_on || frame != 0) return;
    evm_frame_seen = frame;
    if (symbol >= evm_report_symbols || !evm_data_subcarrier(k)) return;
    point_re = evm_decide_axis(re, evm_report_mod, (evm_report_mod + 1) / 2);
    point_im = evm_decide_axis(im, evm_report_mod, evm_report_mod / 2);
    error_re = (16.0 * re - point_re) / EvmPointUnit;
    error_im = (16.0 * im - point_im) / EvmPointUnit;
    if (error_re < 0.0) error_re = -error_re;
    if (error_im < 0.0) error_im = -error_im;
    if (error_re > EvmErrorLimit) error_re = EvmErrorLimit;
    if (error_im > EvmErrorLimit) error_im = EvmErrorLimit;
    evm_k_error[k] += error_re * error_re + error_im * error_im;
    evm_k_points[k]++;
  endfunction

  function automatic bit evm_data_subcarrier(input int k);
    return k >= 1 && k < 512 && (AcoBuild == 0 || k % 2 == 1) && k % 32 != 17;
  endfunction

  // Keep the beats of the first report
  always @(posedge clk) begin
    if (rst_n && evm_report_on && m_rpt_tvalid && m_rpt_tready) begin
      if (evm_reports_taken == 0 && evm_beat_index < RptBeats)
        evm_beats[evm_beat_index] = m_rpt_tdata;
      evm_beat_index++;
      if (m_rpt_tlast) begin
        if (evm_reports_taken == 0 && (evm_beat_index != RptBeats || m_rpt_tuser[0]))
          fail($sformatf("report stream: first report ended after %0d beats (tuser %0d)",
                         evm_beat_index, m_rpt_tuser[0]));
        evm_reports_taken++;
        evm_beat_index = 0;
      end
    end
  end

  // Run the frame through the common flow and check its report against the points
  task automatic run_evm_report_test();
    evm_report_symbols = pvl_model_frame_field(0, 2);
    evm_report_mod = pvl_model_frame_field(0, 0);
    if (evm_report_mod < 1 || evm_report_mod > 10)
      $fatal(1, "%s: MOD %0d, the reference needs MOD 1 to 10", test_name, evm_report_mod);
    adc_running <= 1'b1;
    program_receiver();
    wait_outputs();
    check_counters();
    evm_report_check();
    if (evm_full_scale) full_scale_check();
  endtask

  // Show that the frame reached the ADC rails at the gain code whose entry is above 0xC000
  task automatic full_scale_check();
    int saturated = pvl_model_saturated_frame(0);
    $display("  full scale: gain code %0d, TIA entry 0x%04h, %0d samples of frame 0 at the ADC rails",
             pvl_model_frame_gain(0), pvl_model_inverse_gain_q14(pvl_model_frame_gain(0)), saturated);
    if (saturated <= 0)
      fail("no sample of frame 0 reached the ADC rails, so the frame was not received at full scale");
  endtask

  // Field of subcarrier k in the report
  function automatic int evm_field(input int k);
    return int'(evm_beats[6+k/4][16*(k%4)+8+:8]);
  endfunction

  // Compare every EVM field and the mean EVM with the EVM of the equalized points
  task automatic evm_report_check();
    real total = 0.0;
    real reference;
    real expected;
    real difference;
    real reference_mean;
    real reported_mean;
    real offset_sum = 0.0;
    real worst = 0.0;
    real tolerance;
    int worst_k = -1;
    int subcarriers = 0;
    int checked = 0;
    int misses = 0;
    int saturated = 0;
    int saturated_wrong = 0;
    int short_counts = 0;
    int field;

    $display("[%0d] EVM fields of report 0 against the equalized points", cycle);
    if (evm_reports_taken == 0 || evm_frame_seen != 0) begin
      fail($sformatf("%0d reports taken and frame %0d seen at the equalizer, so no EVM field was checked",
                     evm_reports_taken, evm_frame_seen));
      return;
    end
    if (evm_points_outside > 0)
      fail($sformatf("%0d equalized coordinates lie outside the 16-bit slicer range", evm_points_outside));

    // Allow the field's quarter-dB rounding and the bound of its sums and logarithm
    tolerance = 0.125 + EvmLogBoundDb;
    for (int k = 1; k < 512; k++) begin
      if (!evm_data_subcarrier(k)) continue;
      subcarriers++;
      if (evm_k_points[k] != evm_report_symbols) begin
        short_counts++;
        if (short_counts <= 4)
          $display("  k %0d: %0d of %0d data symbols seen at the equalizer", k, evm_k_points[k],
                   evm_report_symbols);
        continue;
      end
      total += evm_k_error[k];
      field = evm_field(k);
      if (field == EvmFieldMax) saturated++;

      // Clamp the reference to the range of the field
      reference = evm_k_error[k] > 0.0 ? 10.0 * $log10(evm_k_error[k] / evm_k_points[k]) : -1.0e3;
      expected = -reference;
      if (expected > EvmFieldMax / 4.0) expected = EvmFieldMax / 4.0;
      if (expected < 0.0) expected = 0.0;
      difference = field / 4.0 - expected;
      offset_sum += difference;
      checked++;
      if ((difference < 0.0 ? -difference : difference) > worst) begin
        worst = difference < 0.0 ? -difference : difference;
        worst_k = k;
      end
      if (difference > tolerance || difference < -tolerance) begin
        misses++;
        if (misses <= 8)
          $display("  k %0d: field %0d (%.2f dB), equalized points %.3f dB, %s dB", k, field,
                   -field / 4.0, reference, signed_text(difference, 3));
      end
      if (field == EvmFieldMax && reference > -EvmFieldMax / 4.0 + tolerance) saturated_wrong++;
    end

    reported_mean = real'($signed(evm_beats[5][47:32])) / 4.0;
    reference_mean = 10.0 * $log10(total / (real'(evm_report_symbols) * checked + 1.0e-30) + 1.0e-30);
    $display("  %0d fields checked of %0d data subcarriers, worst %.3f dB at k %0d (allowed %.3f dB)",
             checked, subcarriers, worst, worst_k, tolerance);
    $display("  fields read on average %.3f dB better than their subcarrier's EVM, %0d read %0d",
             offset_sum / (checked > 0 ? checked : 1), saturated, EvmFieldMax);
    $display("  mean EVM %.2f dB, equalized points %.3f dB (%s dB)", reported_mean, reference_mean,
             signed_text(reported_mean - reference_mean, 3));

    if (short_counts > 0 || checked != data_k.size())
      fail($sformatf("%0d of %0d data subcarriers had their %0d symbols at the equalizer",
                     checked, data_k.size(), evm_report_symbols));
    if (misses > 0)
      fail($sformatf("%0d of %0d EVM fields lie more than %.3f dB from their subcarrier's EVM (worst %.2f dB at k %0d)",
                     misses, checked, tolerance, worst, worst_k));
    if (saturated_wrong > 0)
      fail($sformatf("%0d of %0d EVM fields read %0d where the subcarrier's EVM lies above -63.75 dB",
                     saturated_wrong, checked, EvmFieldMax));
    difference = reported_mean - reference_mean;
    if (difference > EvmMeanLimitDb || difference < -EvmMeanLimitDb)
      fail($sformatf("mean EVM %.2f dB, the equalized points give %.2f dB (%.2f dB apart, limit %.1f dB)",
                     reported_mean, reference_mean, difference, EvmMeanLimitDb));
  endtask
