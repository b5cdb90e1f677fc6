// Frame-start timestamp and sampling-clock tests

  import "DPI-C" function int pvl_model_cal_entry(input int entry);
  import "DPI-C" function real pvl_model_true_first(input int frame);
  import "DPI-C" function real pvl_model_drift(input real offset);
  import "DPI-C" function real pvl_model_fine_rms(input int frame, output real train_rms);
  import "DPI-C" function int pvl_model_fixed_fine_fit(input int frame, output real fit);
  import "DPI-C" function void pvl_model_set_frame_fraction(input int frame, input real fraction);

  localparam int CalEntries = `PVL_CAL_ENTRIES;
  localparam int StampOffset = 1152;
  localparam real StampLimit = 1.0 / 64.0;
  localparam real StampShare = 0.99;
  localparam int TargetChannels = 6;
  localparam int TargetFrames = 84;
  localparam int LengthCycle = 6;
  localparam real TargetSnrDb = 15.0;
  localparam real ResidualRms = 1.0 / 32.0;
  localparam int SlipSymbols = 24;
  localparam int SlipFrames = 4;
  localparam int FractionSteps = 32;
  localparam real FractionSnrDb = 30.0;

  // Test channel set of the timestamp target
  string target_channels[TargetChannels] = '{
    "flat", "led_corner_fs8", "led_corner_fs4", "ambient_flicker", "sco_plus100ppm",
    "sco_minus100ppm"
  };

  // Frame lengths of the target run; every other frame has one data symbol
  int target_lengths[LengthCycle] = '{1, 3, 1, 8, 1, 20};

  bit calibrate = 1'b0;
  bit fraction_check = 1'b0;
  real fraction_worst = 0.0;
  bit loop_always = 1'b0;
  int target_segment = 0;
  int target_frames = TargetFrames;
  int segment_checked[TargetChannels];
  int segment_misses[TargetChannels];
  real segment_worst[TargetChannels];
  int segment_one_checked[TargetChannels];
  int segment_one_misses[TargetChannels];

  // Stamp error statistics per channel, in samples
  real segment_sum[TargetChannels];
  real segment_square[TargetChannels];
  real segment_fit_sum[TargetChannels];
  real segment_fit_square[TargetChannels];
  int segment_fit_count[TargetChannels];
  real segment_predicted[TargetChannels];
  real segment_train[TargetChannels];
  int segment_predicted_count[TargetChannels];

  // Slip and insert accounting from the EOS times
  bit slip_check = 1'b0;
  string slip_place = "first";
  int slip_sign = 1;
  real slip_ppm = 0.0;
  int net_previous[MaxFrames];
  int net_slips[MaxFrames];
  int net_inserts[MaxFrames];
  int net_symbols[MaxFrames];
  real net_worst = 0.0;
  int slips_reported = 0;
  int inserts_reported = 0;
  int slip_symbols_seen = 0;
  int rpt_slips[MaxFrames];
  int rpt_inserts[MaxFrames];
  bit rpt_counted[MaxFrames];

  // Scenarios of this file; returns 0 for a name it does not own
  function automatic bit time_scenario();
    int guard = `PVL_GUARD_MIN;
    case (test_name)
      "top_time_target": begin
        void'($value$plusargs("frames=%d", target_frames));
        num_frames = target_frames;
        snr_db = TargetSnrDb;
        calibrate = 1'b1;
        // Set SCO_EN on every channel, because a receiver cannot know that a lamp has no offset
        loop_always = 1'b1;
        channel_name = target_channels[target_segment];
        pvl_model_set_seed(model_seed + target_segment);
        pvl_model_set_frame_jitter(1);
        for (int f = 0; f < num_frames; f++)
          pvl_model_set_frame(f, 2, 0, target_lengths[f % LengthCycle], guard);
        return 1'b1;
      end
      "top_timestamp_fraction": begin
        // Sweep the TRAIN1 body across one receiver sample, with one and with eight data symbols
        num_frames = 2 * FractionSteps;
        snr_db = FractionSnrDb;
        calibrate = 1'b1;
        fraction_check = 1'b1;
        for (int f = 0; f < num_frames; f++) begin
          pvl_model_set_frame(f, 2, 0, f < FractionSteps ? 1 : 8, guard);
          pvl_model_set_frame_fraction(f, real'(f % FractionSteps) / real'(FractionSteps));
        end
        return 1'b1;
      end
      "top_slip_cp": begin
        // Put the first half-sample crossing of the drift on the first or last sample of the
        // CP of data symbol 1
        void'($value$plusargs("slip_place=%s", slip_place));
        void'($value$plusargs("slip_sign=%d", slip_sign));
        num_frames = SlipFrames;
        snr_db = 30.0;
        llr_ready_pct = 100;
        slip_check = 1'b1;
        slip_ppm = real'(slip_sign) * 0.5e6 /
                   real'(`PVL_OFS_DATA0_BODY + `PVL_SYM_LEN - (slip_place == "first" ? `PVL_CP_LEN : 1));
        pvl_model_set_sco(slip_ppm);
        for (int f = 0; f < num_frames; f++) pvl_model_set_frame(f, 2, 0, SlipSymbols, guard);
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  // Program the model's link calibration and set CAL_EN, ahead of the receiver's commit
  task automatic program_calibration();
    logic [31:0] entry;
    bit flat = 1'b1;
    for (int p = 0; p < CalEntries; p++) if (pvl_model_cal_entry(p) != 0) flat = 1'b0;
    $display("[%0d] link calibration: entries 0, 1, 2 and 63 are %0d, %0d, %0d and %0d", cycle,
             pvl_model_cal_entry(0), pvl_model_cal_entry(1), pvl_model_cal_entry(2),
             pvl_model_cal_entry(CalEntries - 1));
    // Leave a flat link's table at its reset value of zero
    if (flat) $display("[%0d] link calibration: the table stays at zero", cycle);
    for (int p = 0; p < CalEntries && !flat; p++) begin
      entry = {16'h0, 16'(pvl_model_cal_entry(p))};
      apb_write(16'(`PVL_WIN_CAL_BASE + 4 * p), entry);
    end
    for (int p = 0; p < CalEntries && !flat; p += 21)
      apb_expect(16'(`PVL_WIN_CAL_BASE + 4 * p), {16'h0, 16'(pvl_model_cal_entry(p))}, 32'h0000_FFFF);
    write_config(`PVL_REG_CHEST_CTRL, 32'h0000_0102);
    apb_expect(`PVL_REG_CHEST_CTRL, 32'h0000_0102, 32'h0000_0107);
  endtask

  // Compare the stamped sample with the model's true arrival of the frame's first sample
  task automatic check_frame_start(input longint boundary, input int fine);
    real stamped;
    real truth;
    real miss;
    real fit;
    real predicted;
    real train_rms;
    stamped = real'(boundary - StampOffset) + real'(fine) / 64.0;
    truth = pvl_model_true_first(rpt_frame);
    miss = stamped - truth;

    // Split the error into the fit's own and the final rounding to 1/64 sample
    segment_sum[target_segment] += miss;
    segment_square[target_segment] += miss * miss;
    if (pvl_model_fixed_fine_fit(rpt_frame, fit) == 0) begin
      fit = real'(boundary - StampOffset) + fit / 64.0 - truth;
      segment_fit_sum[target_segment] += fit;
      segment_fit_square[target_segment] += fit * fit;
      segment_fit_count[target_segment]++;
    end
    predicted = pvl_model_fine_rms(rpt_frame, train_rms);
    if (predicted >= 0.0) begin
      segment_predicted[target_segment] += predicted * predicted;
      segment_train[target_segment] += train_rms * train_rms;
      segment_predicted_count[target_segment]++;
    end
    if (fraction_check) check_fraction_stamp(miss, predicted, truth, boundary, fine);
    if (miss < 0) miss = -miss;
    if (miss > fine_worst) fine_worst = miss;
    fine_checked++;
    segment_checked[target_segment]++;
    if (miss > segment_worst[target_segment]) segment_worst[target_segment] = miss;
    if (pvl_model_frame_field(rpt_frame, 2) == 1) segment_one_checked[target_segment]++;
    if (miss > StampLimit + 1e-9) begin
      fine_misses++;
      segment_misses[target_segment]++;
      if (pvl_model_frame_field(rpt_frame, 2) == 1) segment_one_misses[target_segment]++;
      $display("[%0d] report %0d: first sample stamped at %.4f, %.4f samples from the true %.4f",
               cycle, rpt_frame, stamped, miss, truth);
    end
    if (slip_check) check_frame_slips();
  endtask

  // Hold a stamp of the fraction sweep to the rounding plus four times the fit's predicted RMS
  task automatic check_fraction_stamp(input real miss, input real predicted, input real truth,
                                      input longint boundary, input int fine);
    real limit = 0.5 / 64.0 + 4.0 * predicted;
    real size = miss < 0 ? -miss : miss;
    real train1 = pvl_model_true_start(rpt_frame);
    $display("[%0d] report %0d: TRAIN1 at %.4f (fraction %.4f), B %0d, fine %0d/64, stamp error %s/64, limit %.3f/64",
             cycle, rpt_frame, train1, train1 - $floor(train1), boundary, fine,
             signed_text(64.0 * miss, 3),
             64.0 * limit);
    if (size > fraction_worst) fraction_worst = size;
    if (predicted < 0.0) fail($sformatf("report %0d: the model gives no predicted RMS", rpt_frame));
    else if (size > limit)
      fail($sformatf("report %0d: stamp %.4f samples from the true first sample with TRAIN1 at fraction %.4f, limit %.4f",
                     rpt_frame, miss, train1 - $floor(train1), limit));
  endtask

  // Count the commanded slips and inserts of a frame from the net shift of each EOS beat
  task automatic note_net_slips(input int frame, input int symbol, input int net);
    int step;
    real drift;
    real error;
    if (!slip_check || frame >= MaxFrames) return;
    step = net - (symbol == 0 ? 0 : net_previous[frame]);
    if (symbol != net_symbols[frame])
      fail($sformatf("frame %0d: EOS of symbol %0d follows %0d symbols", frame, symbol,
                     net_symbols[frame]));
    if (step == 1) net_slips[frame]++;
    else if (step == -1) net_inserts[frame]++;
    else if (step != 0)
      fail($sformatf("frame %0d symbol %0d: the body moved by %0d samples in one CP", frame, symbol,
                     step));
    net_previous[frame] = net;
    net_symbols[frame]++;
    slip_symbols_seen++;

    // The loop follows the drift since the first training body within its residual error
    drift = pvl_model_drift(real'(`PVL_OFS_DATA0_BODY + `PVL_SYM_LEN * symbol));
    error = real'(net) - drift;
    if (error < 0) error = -error;
    if (error > net_worst) net_worst = error;
    if (error > 0.5 + 4.0 * ResidualRms)
      fail($sformatf("frame %0d symbol %0d: %0d net slips against a drift of %.4f samples", frame,
                     symbol, net, drift));
    if (step != 0)
      $display("[%0d] frame %0d symbol %0d: %s, net %0d, drift %.4f", cycle, frame, symbol,
               step > 0 ? "slip" : "insert", net, drift);
  endtask

  // Keep the report's slip and insert counts for the comparison at the end of the run
  task automatic check_frame_slips();
    if (rpt_frame >= MaxFrames) return;
    rpt_slips[rpt_frame] = int'(rpt_beats[4][47:32]);
    rpt_inserts[rpt_frame] = int'(rpt_beats[4][63:48]);
    rpt_counted[rpt_frame] = 1'b1;
    slips_reported += rpt_slips[rpt_frame];
    inserts_reported += rpt_inserts[rpt_frame];
  endtask

  // Clear the state of one run before the next channel of the target
  task automatic restart_run();
    adc_running <= 1'b0;
    rst_n <= 1'b0;
    @(posedge clk);
    clear_run_state();
    repeat (ResetClocks) @(posedge clk);
    rst_n <= 1'b1;
    $display("[%0d] reset released for channel %s", cycle, channel_name);
    repeat (3) @(posedge clk);
  endtask

  // Clear the checkers and build the model of the next run, with the ADC stopped
  task automatic clear_run_state();
    adc_driven = 0;
    adc_first_cycle = -1;
    llr_frame = 0;
    llr_beat = 0;
    llr_frame_errors = 0;
    llr_frame_inexact = 0;
    llr_frame_bits = 0;
    headers_seen = 0;
    pending_beats.delete();
    pending_data.delete();
    deferred_frame.delete();
    deferred_beats.delete();
    deferred_data.delete();
    deferred_count.delete();
    deferred_fine_frame.delete();
    deferred_fine.delete();
    llr_last_transfer = 0;
    rpt_frame = 0;
    rpt_index = 0;
    reports_seen = 0;
    llr_frames_done = 0;
    last_background = 0;
    last_ambient = 0;
    last_fine = '0;
    last_stamp = '0;
    slip_previous = 0;
    drops_seen = 0;
    data_k.delete();
    setup_scenario();
    watchdog_limit = longint'(cycle) + stream_length + 200000;
  endtask

  // Run the timestamp target over the channel set, one reset and one model build a channel
  task automatic run_time_target();
    for (target_segment = 0; target_segment < TargetChannels; target_segment++) begin
      if (target_segment > 0) restart_run();
      adc_running <= 1'b1;
      program_receiver();
      wait_outputs();
      check_counters();
      $display("[%0d] channel %s: %0d of %0d frame starts within 1/64 sample, worst %.4f", cycle,
               channel_name, segment_checked[target_segment] - segment_misses[target_segment],
               segment_checked[target_segment], segment_worst[target_segment]);
    end
    target_segment = TargetChannels - 1;
  endtask

  // Print the stamp error of one channel beside the RMS that the fit's variance predicts
  task automatic stamp_statistics(input int s, input string name);
    real count = real'(segment_checked[s]);
    real fits = real'(segment_fit_count[s]);
    real predictions = real'(segment_predicted_count[s]);
    if (segment_checked[s] == 0) return;
    $display("    %s stamp error in 1/64 sample: mean %s, RMS %.3f, worst %.3f; fit before rounding mean %s, RMS %.3f; predicted RMS %.3f (one training symbol %.3f)",
             name, signed_text(64.0 * segment_sum[s] / count, 3),
             64.0 * $sqrt(segment_square[s] / count), 64.0 * segment_worst[s],
             signed_text(fits > 0 ? 64.0 * segment_fit_sum[s] / fits : 0.0, 3),
             fits > 0 ? 64.0 * $sqrt(segment_fit_square[s] / fits) : 0.0,
             predictions > 0 ? 64.0 * $sqrt(segment_predicted[s] / predictions) : 0.0,
             predictions > 0 ? 64.0 * $sqrt(segment_train[s] / predictions) : 0.0);
    if (fits < count)
      fail($sformatf("channel %s: %0d of %0d stamps without the bit-exact fit", name, segment_fit_count[s],
                     segment_checked[s]));
    if (predictions < count)
      fail($sformatf("channel %s: %0d of %0d stamps without the predicted RMS", name,
                     segment_predicted_count[s], segment_checked[s]));
  endtask

  // Print the shares of the target and the slip accounting
  task automatic time_summary();
    logic [31:0] slips;
    logic [31:0] inserts;
    if (test_name == "top_timestamp" || test_name == "top_timestamp_fraction") begin
      $display("  frame start, channel %s, %.1f dB, SCO_EN %0d:", channel_name, snr_db, sco_enabled);
      stamp_statistics(0, channel_name);
    end
    if (test_name == "top_time_target") begin
      $display("  frame start within 1/64 sample, %s build, %.1f dB (target %.0f%% of all frames):",
               AcoBuild ? "ACO" : "DCO", TargetSnrDb, 100.0 * StampShare);
      for (int s = 0; s < TargetChannels; s++)
        $display("    %s %3d of %3d (%5.1f%%), worst %.4f; one-symbol frames %0d of %0d", target_channels[s],
                 segment_checked[s] - segment_misses[s], segment_checked[s],
                 segment_checked[s] ? 100.0 * (segment_checked[s] - segment_misses[s]) / segment_checked[s] : 0.0,
                 segment_worst[s], segment_one_checked[s] - segment_one_misses[s],
                 segment_one_checked[s]);
      $display("    %s %3d of %3d (%5.1f%%), worst %.4f", "all", fine_checked - fine_misses,
               fine_checked, fine_checked ? 100.0 * (fine_checked - fine_misses) / fine_checked : 0.0,
               fine_worst);
      for (int s = 0; s < TargetChannels; s++) stamp_statistics(s, target_channels[s]);
      for (int s = 0; s < TargetChannels; s++)
        if (segment_checked[s] < target_frames)
          fail($sformatf("channel %s: %0d of %0d frame starts measured", target_channels[s],
                         segment_checked[s], target_frames));
    end
    if (slip_check) begin
      apb_read(`PVL_REG_SLIPS, slips);
      apb_read(`PVL_REG_INSERTS, inserts);
      $display("  SCO %.3f ppm, drift crossing on the %s CP sample: %0d slips and %0d inserts reported",
               slip_ppm, slip_place, slips_reported, inserts_reported);
      $display("  net slips from %0d EOS times, at most %.4f samples from the drift", slip_symbols_seen,
               net_worst);
      for (int f = 0; f < num_frames; f++) begin
        if (!rpt_counted[f]) continue;
        if (net_symbols[f] != pvl_model_frame_field(f, 2))
          fail($sformatf("frame %0d: %0d of %0d EOS beats seen", f, net_symbols[f],
                         pvl_model_frame_field(f, 2)));
        else if (rpt_slips[f] != net_slips[f] || rpt_inserts[f] != net_inserts[f])
          fail($sformatf("report %0d: %0d slips and %0d inserts, the EOS times show %0d and %0d",
                         f, rpt_slips[f], rpt_inserts[f], net_slips[f], net_inserts[f]));
        else
          $display("  frame %0d: %0d slips and %0d inserts, as the EOS times show", f, net_slips[f],
                   net_inserts[f]);
      end
      if (slip_symbols_seen != SlipFrames * SlipSymbols)
        fail($sformatf("%0d EOS beats seen, %0d expected", slip_symbols_seen, SlipFrames * SlipSymbols));
      if (slips_reported + inserts_reported == 0) fail("no slip or insert in the run");
      if (int'(slips) != slips_reported || int'(inserts) != inserts_reported)
        fail($sformatf("SLIPS %0d and INSERTS %0d, the reports sum to %0d and %0d", slips, inserts,
                       slips_reported, inserts_reported));
    end
  endtask
