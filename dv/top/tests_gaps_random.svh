// Seeded random test with ADC gaps

  localparam int GapsFrames = 12;
  localparam int GapsMaxNsym = 40;
  localparam int GapsLongMin = 200;
  localparam int GapsLongMax = 400;
  localparam int GapsGuardSpread = 12000;
  localparam int GapsFirstGuard = 8704;
  localparam int GapsChannels = 4;
  localparam int GapsRateScale = 10000;
  localparam int GapsRegimeMin = 3000;
  localparam int GapsRegimeMax = 30000;
  localparam int GapsRunMin = 2;
  localparam int GapsRunMax = 300;
  localparam int GapsRunSpacingMin = 2000;
  localparam int GapsRunSpacingMax = 8000;
  localparam int GapsPauseMin = 1000;
  localparam int GapsPauseMax = 40000;
  localparam int GapsPauseShort = 5000;
  localparam int GapsPauseLong = 30000;
  localparam int GapsPauseSpacing = 12000;
  localparam int GapsPauseStart = 3000;
  localparam int GapsHeaderBody = 3264;
  localparam int GapsData0Body = 4352;
  localparam int GapsReadyLow = 70;
  localparam int GapsReadyHigh = 99;
  localparam int GapsStallMargin = 60;
  localparam int GapsStallHoldMax = 2000;
  localparam int GapsStallLate = 4000;
  localparam int GapsCommitAfterEnd = 500;
  localparam int GapsCommitBeforePreamble = 1000;
  localparam int GapsHeaderDecided = AcoBuild ? 8152 : 8218;
  localparam int GapsScalePrep = 100;
  localparam int GapsTablePrep = 1600;
  localparam int GapsJunkWords = 16;
  localparam int GapsLlrDropIrq = 2;
  localparam int GapsWindow = 4352;
  localparam int GapsSlack = 64;

  // Channels without a clock offset, so SCO_EN stays clear
  string gaps_channels[GapsChannels] = '{"flat", "led_corner_fs8", "led_corner_fs4",
                                         "ambient_flicker"};

  // Single-clock gap rates, per 10,000 clocks
  int gaps_rates[4] = '{0, 50, 300, 1500};

  bit gaps_active = 1'b0;
  bit gaps_done = 1'b0;
  tb_stream gaps_plan_stream;
  tb_stream gaps_drive_stream;
  tb_stream gaps_traffic_stream;

  // The frames
  int gaps_llr_ready[GapsFrames];
  int gaps_rpt_ready[GapsFrames];
  bit gaps_held_low[GapsFrames];
  int gaps_long_frame = -1;
  int gaps_stall_frame = -1;

  // Planned runs and pauses, in the order of the samples they come before
  longint gaps_at[$];
  int gaps_clocks[$];
  string gaps_place[$];
  int gaps_pauses = 0;
  longint gaps_lost = 0;
  longint gaps_single = 0;
  int gaps_runs_done = 0;
  int gaps_pauses_done = 0;

  // The drop, dated by irq while LLR_DROP is the only enabled interrupt
  bit gaps_watch = 1'b0;
  bit gaps_irq_before = 1'b0;
  longint gaps_drop_sample = -1;
  bit gaps_stall_ended = 1'b0;

  // Results
  int gaps_eos = 0;
  int gaps_eos_late = 0;
  int gaps_eos_worst = 0;
  int gaps_eos_bounded = 0;
  int gaps_commits = 0;
  int gaps_table_swaps = 0;
  int gaps_junk_writes = 0;
  bit gaps_epoch = 1'b1;
  int gaps_scale = 32'h100;
  bit gaps_table_bank = 1'b1;

  // Draw the frames and settings, and return 0 for another test
  function automatic bit gaps_random_setup();
    int beats;
    int symbols;
    int stall_symbol;
    if (test_name != "top_gaps_random") return 1'b0;
    gaps_active = 1'b1;
    edges_gaps = 1'b1;
    gaps_plan_stream = new(stream_seed, test_name, "gaps_plan");
    gaps_drive_stream = new(stream_seed, test_name, "gaps_drive");
    gaps_traffic_stream = new(stream_seed, test_name, "gaps_traffic");
    require_exact = 1'b1;
    judge_start = 1'b0;
    check_false_alarms = 1'b1;
    uses_tables = 1;
    uses_lut = gaps_plan_stream.range(0, 1);
    eq_mmse = gaps_plan_stream.range(0, 2) == 0;
    aco_lut_bias = 32'h4000;
    channel_name = gaps_channels[gaps_plan_stream.range(0, GapsChannels - 1)];
    snr_db = 30.0 + real'(gaps_plan_stream.range(0, 15));
    llr_scale = gaps_plan_stream.range(0, 1) ? 32'h100 : gaps_plan_stream.range(32'h80, 32'h200);
    num_frames = GapsFrames;

    // Random loading tables, entries 0 to 10
    for (int t = 0; t < 4; t++)
      for (int k = 0; k < 512; k++)
        pvl_model_set_table_entry(t, k, gaps_plan_stream.range(0, 3) == 0 ? 0 :
                                  gaps_plan_stream.range(1, 10));

    // Frames of 1 to 40 symbols, one of a few hundred, and one stalled past the LLR buffer
    gaps_long_frame = gaps_plan_stream.range(0, num_frames - 1);
    do gaps_stall_frame = gaps_plan_stream.range(0, num_frames - 2);
    while (gaps_stall_frame == gaps_long_frame);
    for (int f = 0; f < num_frames; f++) begin
      int modulation = gaps_plan_stream.range(0, 10);
      int table_index = gaps_plan_stream.range(0, 3);
      int nsym = f == gaps_long_frame ? gaps_plan_stream.range(GapsLongMin, GapsLongMax) :
                 gaps_plan_stream.range(1, GapsMaxNsym);
      int guard = gaps_plan_stream.range(0, 2) == 0 ? `PVL_GUARD_MIN :
                  `PVL_GUARD_MIN + gaps_plan_stream.range(0, GapsGuardSpread);
      if (f == 0) guard = GapsFirstGuard;
      if (f == gaps_stall_frame) begin
        modulation = gaps_plan_stream.range(4, 10);
        beats = (DataCarriers * modulation + 7) / 8;
        symbols = (LlrBufferBeats + GapsStallMargin + beats - 1) / beats + 1;
        stall_symbol = gaps_plan_stream.range(0, 2);
        nsym = stall_symbol + symbols + 3 + gaps_plan_stream.range(0, 6);
      end
      pvl_model_set_frame(f, modulation, table_index, nsym, guard);
      gaps_llr_ready[f] = gaps_plan_stream.range(0, 1) ? 100 :
                          gaps_plan_stream.range(GapsReadyLow, GapsReadyHigh);
      gaps_rpt_ready[f] = gaps_plan_stream.range(10, 100);
      gaps_held_low[f] = 1'b0;
    end

    // Hold tready low from the chosen symbol until the drop, which the testbench dates by irq
    llr_stall_frame = gaps_stall_frame;
    llr_stall_symbol = stall_symbol;
    llr_stall_clocks = 1 << 30;
    llr_stall_done = 1'b0;
    llr_stall_left = 0;
    frame_llr_mode[gaps_stall_frame] = LlrDrop;
    frame_status_extra[gaps_stall_frame] = 1 << `PVL_ST_LLR_DROP;
    return 1'b1;
  endfunction

  function automatic bit gaps_random_owns();
    return gaps_active;
  endfunction

  // Place a run or pause before a sample, in the order of the samples
  function automatic void gaps_add(input longint sample, input int clocks, input string place);
    int i = 0;
    while (i < gaps_at.size() && gaps_at[i] < sample) i++;
    gaps_at.insert(i, sample);
    gaps_clocks.insert(i, clocks);
    gaps_place.insert(i, place);
  endfunction

  // A pause keeps clear of the others, so that no symbol is held by two
  function automatic bit gaps_pause_clear(input longint sample);
    foreach (gaps_at[i])
      if (gaps_clocks[i] >= GapsPauseMin && sample > gaps_at[i] - GapsPauseSpacing &&
          sample < gaps_at[i] + GapsPauseSpacing)
        return 1'b0;
    return 1'b1;
  endfunction

  // Draw a third of the pauses past half the 16-bit clock count, where a passed tag looks ahead
  function automatic bit gaps_add_pause(input longint sample, input string place);
    int band;
    int clocks;
    if (!gaps_pause_clear(sample)) return 1'b0;
    band = gaps_plan_stream.range(0, 2);
    clocks = band == 0 ? gaps_plan_stream.range(GapsPauseMin, GapsPauseShort) :
             band == 1 ? gaps_plan_stream.range(GapsPauseShort, GapsPauseLong) :
             gaps_plan_stream.range(GapsPauseLong, GapsPauseMax);
    gaps_add(sample, clocks, place);
    gaps_pauses++;
    return 1'b1;
  endfunction

  // Lay out the runs and pauses once the model has built the stream
  task automatic gaps_schedule();
    longint sample = GapsPauseStart;
    longint last = pvl_model_frame_end(num_frames - 1) + GapsWindow;
    int extra = gaps_plan_stream.range(1, 3);
    int frame;
    int symbol;

    // One pause inside a header body and one inside a data body
    for (int tries = 0; tries < 100; tries++) begin
      frame = gaps_plan_stream.range(0, num_frames - 1);
      if (gaps_add_pause(pvl_model_frame_b(frame) + GapsHeaderBody + gaps_plan_stream.range(0, 1023),
                         $sformatf("in the header body of frame %0d", frame)))
        break;
    end
    for (int tries = 0; tries < 100; tries++) begin
      frame = gaps_plan_stream.range(0, num_frames - 1);
      symbol = gaps_plan_stream.range(0, pvl_model_frame_field(frame, 2) - 1);
      if (gaps_add_pause(pvl_model_frame_b(frame) + GapsData0Body + `PVL_SYM_LEN * symbol +
                         gaps_plan_stream.range(0, 1023),
                         $sformatf("in the body of DATA %0d of frame %0d", symbol, frame)))
        break;
    end

    // A few anywhere else
    for (int tries = 0; tries < 200 && extra > 0; tries++)
      if (gaps_add_pause(longint'(gaps_plan_stream.range(GapsPauseStart, 32'(last))), "anywhere"))
        extra--;

    // Runs of 2 to 300 clocks, short ones more often
    while (sample < last) begin
      sample += gaps_plan_stream.range(GapsRunSpacingMin, GapsRunSpacingMax);
      gaps_add(sample, gaps_plan_stream.range(0, 1) ? gaps_plan_stream.range(GapsRunMin, 20) :
               gaps_plan_stream.range(GapsRunMin, GapsRunMax), "run");
    end
    foreach (gaps_at[i])
      if (gaps_clocks[i] >= GapsPauseMin)
        $display("  pause of %0d clocks before sample %0d, %s", gaps_clocks[i], gaps_at[i],
                 gaps_place[i]);
    $display("  %0d runs of %0d to %0d clocks, %0d pauses", gaps_at.size() - gaps_pauses,
             GapsRunMin, GapsRunMax, gaps_pauses);
    for (int f = 0; f < num_frames; f++)
      $display("  frame %0d: LLR ready %0d%%, report ready %0d%%%s", f, gaps_llr_ready[f],
               gaps_rpt_ready[f], f == gaps_stall_frame ?
               $sformatf(", LLR stream stalled from DATA %0d until the drop", llr_stall_symbol) : "");
  endtask

  // Drive s_adc_valid: planned runs and pauses, and single clocks at a rate that changes
  task automatic gaps_drive();
    int next = 0;
    int rate = 0;
    longint regime_end = 0;
    while (!gaps_done) begin
      @(posedge clk);
      if (adc_driven >= regime_end) begin
        rate = gaps_rates[gaps_drive_stream.range(0, 3)];
        regime_end = adc_driven + gaps_drive_stream.range(GapsRegimeMin, GapsRegimeMax);
      end
      if (next < gaps_at.size() && adc_driven >= gaps_at[next]) begin
        if (gaps_clocks[next] >= GapsPauseMin)
          $display("[%0d] ADC paused for %0d clocks before sample %0d, %s", cycle,
                   gaps_clocks[next], adc_driven, gaps_place[next]);
        adc_running <= 1'b0;
        repeat (gaps_clocks[next]) begin
          @(posedge clk);
          gaps_lost++;
          watchdog_limit++;
        end
        adc_running <= 1'b1;
        if (gaps_clocks[next] >= GapsPauseMin) gaps_pauses_done++;
        else gaps_runs_done++;
        next++;
      end else if (gaps_drive_stream.range(0, GapsRateScale - 1) < rate) begin
        adc_running <= 1'b0;
        gaps_lost++;
        gaps_single++;
        watchdog_limit++;
      end else begin
        adc_running <= 1'b1;
      end
    end
    adc_running <= 1'b1;
  endtask

  // Index of the last sample accepted in or before a clock
  function automatic longint gaps_sample_at(input longint clock);
    int low = 0;
    int high = edges_accepted.size() - 1;
    if (high < 0 || edges_accepted[0] > clock) return -1;
    while (low < high) begin
      int middle = (low + high + 1) / 2;
      if (edges_accepted[middle] <= clock) low = middle;
      else high = middle - 1;
    end
    return longint'(low);
  endfunction

  // Whether the stalled frame's last beat has had time to be written
  function automatic bit gaps_stall_overdue();
    longint index = pvl_model_frame_end(gaps_stall_frame) + GapsWindow;
    if (index >= edges_accepted.size()) return 1'b0;
    return longint'(cycle) > edges_accepted[index] + LFix + GapsStallLate;
  endfunction

  // Ready of each frame, clocks of a held beat, and the end of the stall at the drop
  always @(posedge clk) begin
    if (gaps_active && rst_n) begin
      if (llr_frame < num_frames) begin
        llr_ready_pct = gaps_llr_ready[llr_frame];
        if (m_llr_tvalid && !m_llr_tready) gaps_held_low[llr_frame] = 1'b1;
      end
      if (rpt_frame < num_frames) rpt_ready_pct = gaps_rpt_ready[rpt_frame];

      // irq rises two clocks after the drop clock (interface specification, LLR stream)
      if (gaps_watch && irq && !gaps_irq_before) begin
        gaps_drop_sample = gaps_sample_at(longint'(cycle) - 2);
        if (!llr_stall_done) begin
          fail($sformatf("irq for an LLR drop at sample %0d before the stall", gaps_drop_sample));
        end else begin
          pvl_model_set_frame_drop(gaps_stall_frame, gaps_drop_sample);
          llr_stall_left = gaps_plan_stream.range(0, GapsStallHoldMax);
          gaps_stall_ended = 1'b1;
          $display("[%0d] LLR drop in the clock of sample %0d, frame %0d; stall held %0d clocks more",
                   cycle, gaps_drop_sample, gaps_stall_frame, llr_stall_left);
        end
      end
      gaps_irq_before = gaps_watch && irq;

      // Every beat of the stalled frame has had time to reach the buffer
      if (llr_stall_done && !gaps_stall_ended && gaps_stall_overdue()) begin
        fail($sformatf("frame %0d: no LLR drop while the stream stalled from DATA %0d past the buffer",
                       gaps_stall_frame, llr_stall_symbol));
        llr_stall_left = 0;
        gaps_stall_ended = 1'b1;
      end
    end
  end

  // An EOS beat is never presented before L_FIX. While the frame's beats have all been taken
  // at once, it is late only by the clocks without a sample while its symbol and the next
  // pass the sample buffer and the FFT, as in top_adc_gaps.
  task automatic gaps_random_latency(input int symbol, input longint sample, input int latency);
    longint lost = edges_lost(sample, sample + GapsWindow);
    gaps_eos++;
    if (latency > LFix) gaps_eos_late++;
    if (latency - LFix > gaps_eos_worst) gaps_eos_worst = latency - LFix;
    if (latency < LFix) begin
      fail($sformatf("frame %0d symbol %0d: EOS presented %0d clocks after sample %0d, before L_FIX %0d",
                     llr_frame, symbol, latency, sample, LFix));
    end else if (llr_frame < num_frames && !gaps_held_low[llr_frame] &&
                 llr_frame != gaps_stall_frame) begin
      gaps_eos_bounded++;
      if (latency > LFix + lost + GapsSlack)
        fail($sformatf("frame %0d symbol %0d: EOS presented %0d clocks after sample %0d, %0d clocks without a sample in the %0d after it, tready high",
                       llr_frame, symbol, latency, sample, lost, GapsWindow));
    end
  endtask

  // Write random words into the inactive table bank and read each back
  task automatic gaps_table_junk();
    logic [15:0] addr;
    logic [31:0] word;
    logic [31:0] rdata;
    bit err;
    int waits;
    for (int i = gaps_traffic_stream.range(1, GapsJunkWords); i > 0; i--) begin
      addr = 16'(`PVL_WIN_TABLE_BASE + 4 * gaps_traffic_stream.range(0, 255));
      word = '0;
      for (int e = 0; e < 8; e++) word[4*e+:4] = 4'(gaps_traffic_stream.range(0, 10));
      apb_write(addr, word);
      apb_access(1'b0, addr, 32'h0, 4'h0, rdata, err, waits);
      if (err || rdata !== word)
        fail($sformatf("inactive table word 0x%04h reads 0x%08h (PSLVERR %0d), 0x%08h written",
                       addr, rdata, err, word));
      gaps_junk_writes++;
    end
  endtask

  // Commit, and wait for the clear while the frames before it end at both streams
  task automatic gaps_commit(input int frame, input string what);
    logic [31:0] status;
    longint start_cycle = cycle;
    longint start_sample = adc_driven;
    longint last = pvl_model_frame_end(frame);
    longint limit = (last > adc_driven ? last - adc_driven : 0) + LFix + DrainClocks + CommitClocks;
    $display("[%0d] commit at sample %0d after frame %0d:%s", cycle, adc_driven, frame, what);
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
    gaps_epoch = !gaps_epoch;
    gaps_commits++;
    do begin
      apb_read(`PVL_REG_STATUS, status);
      if (cycle - start_cycle > limit && adc_driven - start_sample > limit) begin
        fail($sformatf("COMMIT_PENDING still set %0d clocks and %0d samples after the commit",
                       cycle - start_cycle, adc_driven - start_sample));
        return;
      end
    end while (status[0]);
    $display("[%0d] commit done after %0d clocks and %0d samples, epoch %0d", cycle,
             cycle - start_cycle, adc_driven - start_sample, status[1]);
    if (status[1] !== gaps_epoch) fail($sformatf("STATUS 0x%08h after the commit, epoch %0d expected",
                                                 status, gaps_epoch));
  endtask

  // Between frames: a new LLR_SCALE, new tables in the other bank, or junk in the inactive bank
  task automatic gaps_traffic();
    longint start;
    longint stop;
    longint at;
    int action;
    int prep;
    logic [31:0] word;
    for (int f = 0; f + 1 < num_frames && !random_outputs_done(); f++) begin
      action = gaps_traffic_stream.range(0, 3);
      if (action == 0) continue;
      prep = action == 2 ? GapsTablePrep : GapsScalePrep;

      // The gap opens once the frame's last sample has passed and its header is decided
      start = pvl_model_frame_end(f);
      if (pvl_model_frame_b(f) + GapsHeaderDecided > start)
        start = pvl_model_frame_b(f) + GapsHeaderDecided;
      start += GapsCommitAfterEnd;
      stop = pvl_model_frame_b(f + 1) - 1152 - GapsCommitBeforePreamble - prep;
      if (stop <= start || adc_driven >= stop) continue;
      if (start < adc_driven) start = adc_driven;
      at = start + longint'(gaps_traffic_stream.range(0, 32'(stop - start)));
      while (adc_driven < at && !random_outputs_done()) @(posedge clk);
      if (random_outputs_done()) break;
      case (action)
        1: begin
          gaps_scale = gaps_traffic_stream.range(32'h80, 32'h200);
          write_config(`PVL_REG_LLR_SCALE, 32'(gaps_scale));
          gaps_commit(f, $sformatf(" LLR_SCALE 0x%04h", gaps_scale));
        end
        2: begin
          // Junk first, then the tables, so a word written twice must hold the second
          gaps_table_junk();
          for (int w = 0; w < 256; w++) begin
            word = '0;
            for (int e = 0; e < 8; e++)
              word[4*e+:4] = 4'(pvl_model_get_table_entry(w / 64, 8 * (w % 64) + e));
            apb_write(16'(`PVL_WIN_TABLE_BASE + 4 * w), word);
          end
          gaps_table_bank = !gaps_table_bank;
          write_config(`PVL_REG_TABLE_BANK, 32'(gaps_table_bank));
          gaps_table_swaps++;
          gaps_commit(f, $sformatf(" TABLE_BANK %0d, tables written at sample %0d", gaps_table_bank,
                                   adc_driven));
        end
        default: begin
          $display("[%0d] random words into the inactive table bank at sample %0d, after frame %0d",
                   cycle, adc_driven, f);
          gaps_table_junk();
        end
      endcase
    end
  endtask

  // Program, run the traffic and the gaps beside the checkers, then the counters
  task automatic run_gaps_random();
    int whole_high = 0;
    gaps_schedule();
    adc_running <= 1'b1;
    program_receiver();
    gaps_scale = llr_scale;
    apb_write(`PVL_REG_IRQ_ENABLE, 32'(1 << GapsLlrDropIrq));
    repeat (2) @(posedge clk);
    gaps_watch = 1'b1;
    fork
      gaps_drive();
    join_none
    fork
      wait_outputs();
      gaps_traffic();
    join
    gaps_done = 1'b1;
    gaps_watch = 1'b0;
    if (!gaps_stall_ended || gaps_drop_sample < 0)
      fail($sformatf("no irq for the LLR drop of frame %0d", gaps_stall_frame));
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0000_00FF);
    check_counters();
    if (deferred_frame.size() > 0 || deferred_fine_frame.size() > 0)
      fail("an aborted frame's LLRs or fine offset were never compared with the model");
    if (gain_strobes > 1)
      fail($sformatf("%0d gain strobes, the test dates only the one before the gaps begin",
                     gain_strobes));
    if (m_llr_tvalid)
      fail($sformatf("LLR beat (tuser 0x%04h) still presented at the end, %0d clocks after the last transfer",
                     m_llr_tuser, cycle - llr_last_transfer));
    for (int f = 0; f < num_frames; f++) begin
      if (!gaps_held_low[f] && f != gaps_stall_frame) whole_high++;
      $display("  frame %0d: MOD %2d table %0d N %3d, LLR ready %3d%%, %s", f,
               pvl_model_frame_field(f, 0), pvl_model_frame_field(f, 1),
               pvl_model_frame_field(f, 2), gaps_llr_ready[f],
               f == gaps_stall_frame ? "stalled and dropped" :
               gaps_held_low[f] ? "tready low with a beat presented" : "tready high throughout");
    end
    $display("  %0d clocks without a sample: %0d single clocks, %0d runs, %0d pauses",
             gaps_lost, gaps_single, gaps_runs_done, gaps_pauses_done);
    $display("  %0d EOS beats, %0d after their L_FIX, at most %0d clocks; %0d judged against the gaps with tready high",
             gaps_eos, gaps_eos_late, gaps_eos_worst, gaps_eos_bounded);
    $display("  %0d frames with tready high throughout, none may drop; %0d commits, %0d table bank swaps, %0d inactive-bank words",
             whole_high, gaps_commits, gaps_table_swaps, gaps_junk_writes);
  endtask
