// Frame-edge and error-path top-level tests

  import "DPI-C" function void pvl_model_set_frame_header_bits(input int frame, input longint mask,
                                                               input longint value);

  // Header fields (interface specification, Header)
  localparam int HdrVerLsb = 60;
  localparam int HdrModLsb = 56;
  localparam int HdrTableLsb = 54;
  localparam int HdrNsymLsb = 43;
  localparam int HdrSeqLsb = 27;
  localparam int HdrRsvdLsb = 16;
  localparam int HdrKeep = -1;

  // Report banks: the stalls end this many samples after a header decision
  localparam int BankDecideDco = 8218;
  localparam int BankDecideAco = 8152;
  localparam int BankStallMargin = 500;
  localparam int BankReportClocks = 2400;
  localparam int BankLongSymbols = 8;
  localparam int BankNoStatsFrame = 3;
  localparam int BankHeldFrame = 6;

  // Extremes: bursts before the preambles, the last eight spread across the window's end
  localparam int ExtremeDecoyLength = 1400;
  localparam int ExtremeSpreadFirst = 6;
  localparam int ExtremeSpreadGap = 1812;
  localparam int ExtremeSpreadStep = 16;

  // Sample gaps: clocks without a sample at chosen edges of a frame, random ones in the next
  localparam int GapBackoff = 8;
  localparam int GapLookAhead = 4;
  localparam int GapWindow = 4352;
  localparam int GapSlack = 64;
  localparam int GapRandomPercent = 10;
  localparam int GapRandomLead = 600;
  localparam int GapRandomTail = 3500;

  bit edges_gaps = 1'b0;
  longint edges_accepted[$];
  longint gap_at[$];
  int gap_clocks[$];
  string gap_place[$];
  bit gap_pauses = 1'b0;
  int gap_first = 1000;
  int gap_long = 40000;
  int gap_worst = 0;
  int gap_late = 0;
  tb_stream gap_stream;

  int edges_decoy_frames[$];
  int edges_decoy_gaps[$];
  longint bank_stall_end[2];
  longint bank_stall_start = -1;

  // Replace header fields of a frame, HdrKeep leaving a field as the model sends it
  function automatic void edges_header_fields(input int frame, input int ver, input int modulation,
                                              input int table_index, input int nsym,
                                              input int seq, input int rsvd);
    logic [63:0] mask = '0;
    logic [63:0] value = '0;
    if (ver != HdrKeep) begin
      mask[HdrVerLsb+:4] = '1;
      value[HdrVerLsb+:4] = 4'(ver);
    end
    if (modulation != HdrKeep) begin
      mask[HdrModLsb+:4] = '1;
      value[HdrModLsb+:4] = 4'(modulation);
    end
    if (table_index != HdrKeep) begin
      mask[HdrTableLsb+:2] = '1;
      value[HdrTableLsb+:2] = 2'(table_index);
    end
    if (nsym != HdrKeep) begin
      mask[HdrNsymLsb+:11] = '1;
      value[HdrNsymLsb+:11] = 11'(nsym);
    end
    if (seq != HdrKeep) begin
      mask[HdrSeqLsb+:16] = '1;
      value[HdrSeqLsb+:16] = 16'(seq);
    end
    if (rsvd != HdrKeep) begin
      mask[HdrRsvdLsb+:11] = '1;
      value[HdrRsvdLsb+:11] = 11'(rsvd);
    end
    pvl_model_set_frame_header_bits(frame, longint'(mask), longint'(value));
  endfunction

  // Mark a frame whose header fails: no LLR beat, a report with its error
  function automatic void edges_header_error(input int frame, input int kind);
    pvl_model_set_frame_header_error(frame, kind);
    frame_hdr_error[frame] = kind;
    frame_llr_mode[frame] = LlrNone;
  endfunction

  // Set up the frame-edge scenarios, and return 0 for another test
  function automatic bit frame_edges_setup();
    int guard = `PVL_GUARD_MIN;
    int f;
    case (test_name)
      "top_hdr_fields": begin
        // Every field check of the header on both sides of its limit, at the minimum guard,
        // between good frames whose reserved and sequence bits are set and must pass through
        num_frames = 12;
        uses_tables = 1;
        for (f = 0; f < num_frames; f++) pvl_model_set_frame(f, 4, 0, 1, guard);
        pvl_model_set_frame(0, 4, 0, 2, 8704);
        edges_header_fields(0, HdrKeep, HdrKeep, HdrKeep, HdrKeep, 16'hFFFF, 11'h7FF);
        edges_header_error(1, HdrFieldError);
        edges_header_fields(1, 0, 4, HdrKeep, HdrKeep, HdrKeep, HdrKeep);
        pvl_model_set_frame(2, 0, 3, 1, guard);
        edges_header_fields(2, HdrKeep, HdrKeep, HdrKeep, HdrKeep, HdrKeep, 11'h555);
        edges_header_error(3, HdrFieldError);
        edges_header_fields(3, 2, 4, HdrKeep, HdrKeep, HdrKeep, HdrKeep);
        edges_header_error(4, HdrFieldError);
        edges_header_fields(4, HdrKeep, 15, HdrKeep, HdrKeep, HdrKeep, HdrKeep);
        edges_header_error(5, HdrFieldError);
        edges_header_fields(5, HdrKeep, 4, HdrKeep, 0, HdrKeep, HdrKeep);
        pvl_model_set_frame(6, 10, 2, 1, guard);
        edges_header_fields(6, HdrKeep, HdrKeep, HdrKeep, HdrKeep, 0, 11'h400);
        edges_header_error(7, HdrFieldError);
        edges_header_fields(7, HdrKeep, 4, HdrKeep, MaxNsym + 1, HdrKeep, HdrKeep);
        edges_header_error(8, HdrFieldError);
        edges_header_fields(8, 15, 4, HdrKeep, 11'h7FF, HdrKeep, HdrKeep);
        edges_header_error(9, HdrCrcError);
        edges_header_fields(9, 0, 4, HdrKeep, HdrKeep, HdrKeep, HdrKeep);
        edges_header_error(10, HdrFieldError);
        edges_header_fields(10, 0, 11, HdrKeep, 0, HdrKeep, HdrKeep);
        pvl_model_set_frame(11, 1, 0, 1, guard);
        edges_header_fields(11, HdrKeep, HdrKeep, HdrKeep, HdrKeep, HdrKeep, 11'h001);
      end
      "top_rpt_banks": begin
        // Two report stalls across back-to-back frames. In the first, report 0 is presented
        // and held, report 1 waits, the failed header of frame 2 is discarded and frame 3
        // finds both banks held. In the second, report 4 is held, the failed header of frame 5
        // waits without a bank, and frame 6 must still find a bank.
        num_frames = 8;
        for (f = 0; f < num_frames; f++) pvl_model_set_frame(f, 4, 0, 1, guard);
        pvl_model_set_frame(0, 4, 0, 1, 8704);
        pvl_model_set_frame(BankNoStatsFrame, 4, 0, BankLongSymbols, guard);
        pvl_model_set_frame(BankHeldFrame, 4, 0, BankLongSymbols, guard);
        edges_header_error(2, HdrCrcError);
        edges_header_error(5, HdrFieldError);
        frame_rpt_mode[2] = RptDiscard;
        frame_status_extra[BankNoStatsFrame] = 1 << `PVL_ST_NO_STATS;
      end
      "top_rpt_banks_drop": begin
        // Frame 0 is dropped on an LLR stall, and its report is presented and held from its
        // first beat. The report of frame 1 waits, so frame 2 finds no bank, because the
        // report of a dropped frame keeps the bank that it collected in.
        num_frames = 4;
        snr_db = 45.0;
        llr_ready_pct = 100;
        pvl_model_set_frame(0, 10, 0, 4, 8704);
        pvl_model_set_frame(1, 4, 0, 1, guard);
        pvl_model_set_frame(2, 4, 0, BankLongSymbols, guard);
        pvl_model_set_frame(3, 4, 0, 1, guard);
        frame_llr_mode[0] = LlrDrop;
        frame_status_extra[0] = 1 << `PVL_ST_LLR_DROP;
        llr_stall_frame = 0;
        llr_stall_symbol = 1;
        llr_stall_clocks = 4000;
        frame_status_extra[2] = 1 << `PVL_ST_NO_STATS;
      end
      "top_frame_extremes": begin
        // One-symbol frames of every modulation code and loading table around a frame of
        // 2000 symbols, all at the minimum guard. Bursts that repeat at lag 512 end 0 and 64
        // samples before the preambles of frames 0 and 2, and 1812 to 1924 samples before
        // those of frames 6 to 13, where the burst's window runs out close to the preamble's
        // trigger. A burst's random content moves that point over about 1780 to 1940
        // samples, so the gaps are 16 samples apart.
        num_frames = 14;
        uses_tables = 1;
        check_false_alarms = 1'b1;
        pvl_model_set_frame(0, 1, 0, 1, 8704);
        pvl_model_set_frame(1, 2, 0, MaxNsym, guard);
        for (f = 0; f < 4; f++) pvl_model_set_frame(2 + f, 0, f, 1, guard);
        for (f = 3; f <= 10; f++) pvl_model_set_frame(3 + f, f, 0, 1, guard);
        edges_decoy_frames = '{0, 2};
        edges_decoy_gaps = '{0, 64};
        for (f = ExtremeSpreadFirst; f < num_frames; f++) begin
          edges_decoy_frames.push_back(f);
          edges_decoy_gaps.push_back(ExtremeSpreadGap + ExtremeSpreadStep * (f - ExtremeSpreadFirst));
        end
        foreach (edges_decoy_frames[i])
          pvl_model_set_frame_decoy(edges_decoy_frames[i], ExtremeDecoyLength, edges_decoy_gaps[i]);
      end
      "top_adc_gaps": begin
        // A clean frame, then clocks without a sample at the CP and body edges of a 1024-QAM
        // frame and across the windows in which its symbols pass the sample buffer and the
        // FFT, random gaps in every tenth clock over a 64-QAM frame, and gaps before a QPSK
        // frame's preamble, training and header. With +adc_pauses a last 1024-QAM frame
        // follows with pauses of 1000 and 40000 clocks in the same windows of two symbols.
        gap_pauses = $test$plusargs("adc_pauses");
        num_frames = gap_pauses ? 5 : 4;
        edges_gaps = 1'b1;
        llr_ready_pct = 100;
        pvl_model_set_frame(0, 4, 0, 2, 8704);
        pvl_model_set_frame(1, 10, 0, 6, guard);
        pvl_model_set_frame(2, 6, 0, 4, guard);
        pvl_model_set_frame(3, 2, 0, 2, guard);
        if (gap_pauses) pvl_model_set_frame(4, 10, 0, 6, guard);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Derive the stall windows once the model has laid out the stream
  task automatic frame_edges_schedule();
    longint b[8];
    longint decide;
    longint ready;
    case (test_name)
      "top_hdr_fields": begin
        for (int f = 0; f < num_frames; f++)
          $display("  frame %0d: header 0x%016h", f, pvl_model_frame_header(f));
      end
      "top_rpt_banks": begin
        decide = AcoBuild ? BankDecideAco : BankDecideDco;
        for (int f = 0; f < 8; f++) b[f] = pvl_model_frame_b(f);

        // The first stall holds report 0 from its first beat until frame 3 has found no bank
        bank_stall_end[0] = b[BankNoStatsFrame] + decide + BankStallMargin;
        rpt_stall_until = bank_stall_end[0];

        // The second starts once report 3 is through and ends once frame 6 has its bank
        bank_stall_start = pvl_model_frame_end(BankNoStatsFrame) + LFix + 2 * BankReportClocks;
        bank_stall_end[1] = b[BankHeldFrame] + decide + BankStallMargin;
        $display("  report stalls to sample %0d, then from %0d to %0d", bank_stall_end[0],
                 bank_stall_start, bank_stall_end[1]);

        // Reports 0 and 1 must still be held when report 2 is ready, report 0 must be through
        // and report 1 sent or under way well before frame 3 ends, and the same for the second
        // stall, or the scenario tests nothing
        ready = pvl_model_frame_end(BankNoStatsFrame) + LFix;
        if (ready < bank_stall_end[0] + 2 * BankReportClocks)
          fail($sformatf("report 3 is ready at sample %0d, too soon after the stall ends at %0d",
                         ready, bank_stall_end[0]));
        ready = pvl_model_frame_end(BankHeldFrame) + LFix;
        if (ready < bank_stall_end[1] + 2 * BankReportClocks)
          fail($sformatf("report 6 is ready at sample %0d, too soon after the stall ends at %0d",
                         ready, bank_stall_end[1]));
        if (bank_stall_start > pvl_model_frame_end(BankNoStatsFrame + 1) + LFix - BankReportClocks)
          fail($sformatf("the second stall starts at sample %0d, after report 4 is ready",
                         bank_stall_start));
      end
      "top_rpt_banks_drop": begin
        decide = AcoBuild ? BankDecideAco : BankDecideDco;
        bank_stall_end[0] = pvl_model_frame_b(2) + decide + BankStallMargin;
        rpt_stall_until = bank_stall_end[0];
        $display("  report stall to sample %0d", bank_stall_end[0]);
        ready = pvl_model_frame_end(2) + LFix;
        if (ready < bank_stall_end[0] + 2 * BankReportClocks)
          fail($sformatf("report 2 is ready at sample %0d, too soon after the stall ends at %0d",
                         ready, bank_stall_end[0]));
      end
      "top_adc_gaps": gap_schedule();
      "top_frame_extremes": begin
        foreach (edges_decoy_frames[i])
          $display("  frame %0d: burst ends %0d samples before the short preamble",
                   edges_decoy_frames[i], edges_decoy_gaps[i]);
      end
      default: ;
    endcase
  endtask

  // Hold both stalls with a report beat presented, and start the second at its sample
  task automatic frame_edges_stimulus();
    if (test_name == "top_adc_gaps") gap_stimulus_run();
    if (test_name == "top_rpt_banks_drop") begin
      while (adc_driven < bank_stall_end[0] - 1) @(posedge clk);
      if (!m_rpt_tvalid || rpt_frame != 0)
        fail($sformatf("end of the stall: report valid %0d on report %0d, report 0 held expected",
                       m_rpt_tvalid, rpt_frame));
    end
    if (test_name != "top_rpt_banks") return;
    while (adc_driven < bank_stall_end[0] - 1) @(posedge clk);
    if (!m_rpt_tvalid || rpt_frame != 0)
      fail($sformatf("end of the first stall: report valid %0d on report %0d, report 0 held expected",
                     m_rpt_tvalid, rpt_frame));
    while (adc_driven < bank_stall_start) @(posedge clk);
    if (rpt_index != 0 || m_rpt_tvalid)
      fail($sformatf("report %0d is under way (beat %0d) where the second stall begins", rpt_frame,
                     rpt_index));
    rpt_stall_until = bank_stall_end[1];
    $display("[%0d] report stream stalled again from sample %0d to %0d", cycle, adc_driven,
             bank_stall_end[1]);
    while (adc_driven < bank_stall_end[1] - 1) @(posedge clk);
    if (!m_rpt_tvalid || rpt_frame != BankNoStatsFrame + 1)
      fail($sformatf("end of the second stall: report valid %0d on report %0d, report %0d held expected",
                     m_rpt_tvalid, rpt_frame, BankNoStatsFrame + 1));
  endtask

  // Checks that follow the run
  task automatic frame_edges_check();
    int alarms;
    if (test_name == "top_adc_gaps") gap_check_run();
    if (test_name != "top_frame_extremes") return;

    // The spread bursts must fall on both sides of the window's end, or the edge is not reached
    alarms = pvl_model_fixed_false_alarms();
    $display("  %0d of %0d bursts end their window without a pair in the bit-exact detection",
             alarms, edges_decoy_frames.size());
    if (alarms == 0 || alarms >= num_frames - ExtremeSpreadFirst)
      fail($sformatf("%0d false alarms from %0d spread bursts, so they do not straddle the window's end",
                     alarms, num_frames - ExtremeSpreadFirst));
  endtask

  // Acceptance clock of every sample while the gap test runs
  always @(posedge clk) begin
    if (edges_gaps && rst_n && s_adc_valid === 1'b1) edges_accepted.push_back(longint'(cycle));
  end

  function automatic bit edges_gaps_active();
    return edges_gaps;
  endfunction

  // Clock in which sample index was accepted, or will be with no further gap
  function automatic longint edges_accept_cycle(input longint index);
    if (edges_accepted.size() == 0) return adc_first_cycle + index;
    if (index < edges_accepted.size()) return edges_accepted[index];
    return edges_accepted[$] + index - edges_accepted.size() + 1;
  endfunction

  // Clocks without a sample from the acceptance of sample first to that of sample last
  function automatic longint edges_lost(input longint first, input longint last);
    return edges_accept_cycle(last) - edges_accept_cycle(first) - (last - first);
  endfunction

  // Place a pause of the ADC stream before a sample, in the order of the samples
  function automatic void gap_add(input longint sample, input int clocks, input string place);
    int i = 0;
    while (i < gap_at.size() && gap_at[i] < sample) i++;
    gap_at.insert(i, sample);
    gap_clocks.insert(i, clocks);
    gap_place.insert(i, place);
  endfunction

  // Lay the pauses out from the frames' boundaries (interface specification, Frame format)
  task automatic gap_schedule();
    longint b1 = pvl_model_frame_b(1);
    longint b3 = pvl_model_frame_b(3);
    longint data0 = b1 + 4352;
    longint last0 = data0 + 1023 - GapBackoff + GapLookAhead;
    longint last4 = pvl_model_frame_b(gap_pauses ? 4 : 3) + 4352 + 1023 - GapBackoff + GapLookAhead;
    gap_stream = new(stream_seed, test_name, "adc_gaps");
    gap_add(data0 + `PVL_SYM_LEN - 64, 1, "first CP sample of DATA 1");
    gap_add(data0 + 2 * `PVL_SYM_LEN - GapBackoff, 1, "first body sample of DATA 2 after BACKOFF");
    gap_add(data0 + 2 * `PVL_SYM_LEN, 3, "nominal body start of DATA 2");
    gap_add(last0 + 1500, 16, "1500 samples after the last raw sample of DATA 0");
    gap_add(last0 + 2 * `PVL_SYM_LEN + 2000, 200, "2000 samples after the last raw sample of DATA 2");
    gap_add(last0 + 5 * `PVL_SYM_LEN + 1200, 64, "1200 samples after the last raw sample of DATA 5");
    gap_add(pvl_model_frame_end(1) + 1, 5, "first guard sample after frame 1");
    gap_add(b3 - 1152, 50, "first sample of the short preamble of frame 3");
    gap_add(b3, 1, "first sample of the TRAIN1 body of frame 3");
    gap_add(b3 + 3264, 5, "first sample of the header body of frame 3");
    if (gap_pauses) begin
      void'($value$plusargs("gap_first=%d", gap_first));
      void'($value$plusargs("gap_long=%d", gap_long));
      gap_add(last4 + 1500, gap_first, "1500 samples after the last raw sample of DATA 0 of frame 4");
      gap_add(last4 + 3 * `PVL_SYM_LEN + 1500, gap_long,
              "1500 samples after the last raw sample of DATA 3 of frame 4");
    end
    foreach (gap_at[i])
      $display("  pause of %0d clocks before sample %0d, the %s", gap_clocks[i], gap_at[i],
               gap_place[i]);
    $display("  random pauses in %0d%% of the clocks from sample %0d to %0d (frame 2)",
             GapRandomPercent, pvl_model_frame_b(2) - 1152 - GapRandomLead,
             pvl_model_frame_end(2) + GapRandomTail);
  endtask

  // Hold s_adc_valid low at each placed pause, and at random over frame 2
  task automatic gap_stimulus_run();
    longint random_first = pvl_model_frame_b(2) - 1152 - GapRandomLead;
    longint random_last = pvl_model_frame_end(2) + GapRandomTail;
    int next = 0;
    while (next < gap_at.size() || adc_driven <= random_last) begin
      @(posedge clk);
      if (next < gap_at.size() && adc_driven >= gap_at[next]) begin
        $display("[%0d] ADC paused for %0d clocks before sample %0d, the %s", cycle,
                 gap_clocks[next], adc_driven, gap_place[next]);
        adc_running <= 1'b0;
        repeat (gap_clocks[next]) @(posedge clk);
        adc_running <= 1'b1;
        next++;
      end else if (adc_driven >= random_first && adc_driven <= random_last) begin
        adc_running <= gap_stream.range(0, 99) >= GapRandomPercent;
      end else begin
        adc_running <= 1'b1;
      end
    end
    adc_running <= 1'b1;
    $display("[%0d] last pause done at sample %0d, %0d clocks without a sample in all", cycle,
             adc_driven, edges_lost(0, edges_accepted.size() - 1));
  endtask

  // An EOS beat is never early, and late only by the clocks without a sample while its symbol
  // and the next one pass the sample buffer and the FFT
  task automatic edges_gaps_latency(input int symbol, input longint sample, input int latency);
    longint lost = edges_lost(sample, sample + GapWindow);
    if (latency - LFix > gap_worst) gap_worst = latency - LFix;
    if (latency != LFix) gap_late++;
    if (latency < LFix)
      fail($sformatf("frame %0d symbol %0d: EOS presented %0d clocks after sample %0d, before L_FIX %0d",
                     llr_frame, symbol, latency, sample, LFix));
    else if (latency > LFix + lost + GapSlack)
      fail($sformatf("frame %0d symbol %0d: EOS presented %0d clocks after sample %0d, %0d clocks without a sample in the %0d after it",
                     llr_frame, symbol, latency, sample, lost, GapWindow));
  endtask

  task automatic gap_check_run();
    $display("  %0d EOS beats after their L_FIX, at most %0d clocks", gap_late, gap_worst);
    if (m_llr_tvalid)
      fail($sformatf("LLR beat of frame %0d (tuser 0x%04h) still presented with tready high, %0d clocks after the last transfer",
                     llr_frame, m_llr_tuser, cycle - llr_last_transfer));
    if (gain_strobes != 1)
      fail($sformatf("%0d gain strobes, the test dates only the one before the first pause",
                     gain_strobes));
  endtask
