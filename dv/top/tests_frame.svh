// Frame-control top-level tests

  import "DPI-C" function real pvl_model_body_papr_db(input int frame, input int symbol);
  import "DPI-C" function real pvl_model_body_clip_fraction(input int frame, input int symbol);
  import "DPI-C" function void pvl_model_set_frame_cut(input int frame, input int on);

  localparam int HdrMissing = 3;
  localparam int HdrTimeout = 4;
  localparam int SymHeader = 2;
  localparam int SymData0 = 3;
  localparam int HdrDeadline = 9216;
  localparam int LutMarkIndex = 1000;
  localparam int LutSwapReads = 4000;
  localparam int LutHeldLimit = CommitClocks + 64;
  localparam real MissRateLimit = 0.01;
  localparam int DecideSamples = 1217;
  localparam int DecideClocks = 30;

  int missed_frames[$];
  int llr_missing_frames[$];
  longint timeout_commit_at = -1;
  longint adc_pause_at = -1;
  int adc_pause_clocks = 20000;
  longint lut_swap_at[$];
  int lut_mark[2];
  int lut_swap_waits_max = 0;
  int lut_swap_phases[3];
  real header_clip_sum = 0.0;
  int headers_unclipped = 0;

  // Set up the frame-control scenarios, and return 0 for an unknown test
  function automatic bit frame_test_setup();
    int guard = `PVL_GUARD_MIN;
    case (test_name)
      "top_hdr_missing": begin
        // Frame 1 stops after its training, then frame 2 follows after a full guard
        num_frames = 3;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 4, 0, 2, 8704);
        pvl_model_set_frame_header_error(1, HdrMissing);
        frame_hdr_error[1] = HdrCrcError;
        frame_llr_mode[1] = LlrNone;
      end
      "top_hdr_timeout": begin
        // Frame 1 stops after its training. Frame 2 starts 1500 samples later, is accepted
        // while the header of frame 1 is pending, never reaches the resampler and times out.
        num_frames = 4;
        for (int f = 0; f < 4; f++) pvl_model_set_frame(f, 4, 0, 2, 8704);
        pvl_model_set_frame(2, 4, 0, 1, 1500);
        pvl_model_set_frame_header_error(1, HdrMissing);
        frame_hdr_error[1] = HdrCrcError;
        frame_llr_mode[1] = LlrNone;
        pvl_model_set_frame_header_error(2, HdrTimeout);
        frame_hdr_error[2] = HdrCrcError;
        frame_llr_mode[2] = LlrNone;
      end
      "top_cand_drop": begin
        // Frames 0 to 2 are cut after their header bodies, each followed at once by the
        // next. Frame 1 is accepted before the header of frame 0 passes, never reaches the
        // resampler and times out. Frame 2 is decided while frames 0 and 1 hold their
        // records. Frame 0 announces five symbols, so its record ends between the two.
        num_frames = 4;
        pvl_model_set_frame(0, 2, 0, 5, 8704);
        pvl_model_set_frame(1, 2, 0, 8, 0);
        pvl_model_set_frame(2, 2, 0, 8, 0);
        pvl_model_set_frame(3, 4, 0, 2, 8704);
        for (int f = 0; f < 3; f++) pvl_model_set_frame_cut(f, 1);
        frame_judge_hard[0] = 1'b0;
        pvl_model_set_frame_header_error(1, HdrTimeout);
        frame_hdr_error[1] = HdrCrcError;
        frame_llr_mode[1] = LlrNone;
        frame_llr_mode[2] = LlrNone;
        frame_rpt_mode[2] = RptNone;
        cand_drops = 1;
      end
      "top_adc_stall": begin
        // The ADC port pauses in the header body of frame 1 for longer than the deadline
        num_frames = 3;
        llr_ready_pct = 100;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 4, 0, 3, 8704);
      end
      "top_adc_stall_data": begin
        // The ADC port pauses inside a data body of frame 1, past its symbol's release
        num_frames = 3;
        llr_ready_pct = 100;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 4, 0, 6, 8704);
      end
      "top_hdr_clip": begin
        num_frames = 4;
        snr_db = 30.0;
        channel_name = "clip_eq_largest";
        for (int f = 0; f < 4; f++) pvl_model_set_frame(f, 2, 0, 2, 8704);
      end
      "top_lut_swap": begin
        num_frames = 4;
        uses_lut = 1;
        for (int f = 0; f < 4; f++) pvl_model_set_frame(f, 4, 0, 3, 8704);
      end
      "top_detect_rate": begin
        num_frames = 200;
        snr_db = 15.0;
        count_misses = 1'b1;
        judge_start = 1'b0;
        void'($value$plusargs("frames=%d", num_frames));
        pvl_model_set_frame_jitter(1);
        for (int f = 0; f < num_frames; f++) pvl_model_set_frame(f, 2, 0, 1, guard);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Derive the stimulus times once the model has laid out the stream
  task automatic frame_test_schedule();
    real clip;
    case (test_name)
      "top_hdr_timeout": begin
        // Request a commit while frame 2 waits for its header, so that it must drain
        timeout_commit_at = pvl_model_frame_b(2) + 2000;
        $display("  frame 2: header deadline at sample %0d", pvl_model_frame_b(2) + HdrDeadline);
      end
      "top_adc_stall_data": begin
        // Raw sample B + 7788 reaches the resampler 2048 samples later, in the body of DATA 1
        adc_pause_at = pvl_model_frame_b(1) + 7788;
        adc_pause_clocks = 2000;
        $display("  ADC paused for %0d clocks before sample %0d", adc_pause_clocks, adc_pause_at);
      end
      "top_adc_stall": begin
        adc_pause_at = pvl_model_frame_b(1) + 3800;
        $display("  ADC paused for %0d clocks before sample %0d, deadline of frame 1 at sample %0d",
                 adc_pause_clocks, adc_pause_at, pvl_model_frame_b(1) + HdrDeadline);
      end
      "top_cand_drop": begin
        for (int f = 1; f < 3; f++)
          $display("  frame %0d: B %0d samples after B of frame 0", f,
                   pvl_model_frame_b(f) - pvl_model_frame_b(0));
      end
      "top_hdr_clip": begin
        for (int f = 0; f < num_frames; f++) begin
          clip = pvl_model_body_clip_fraction(f, SymHeader);
          header_clip_sum += clip;
          if (clip <= 0.0) headers_unclipped++;
          $display("  frame %0d: header peak-to-average %.1f dB, %.2f%% of its samples clipped; data %.1f dB, %.2f%%",
                   f, pvl_model_body_papr_db(f, SymHeader), 100.0 * clip,
                   pvl_model_body_papr_db(f, SymData0),
                   100.0 * pvl_model_body_clip_fraction(f, SymData0));
        end
      end
      "top_lut_swap": begin
        for (int f = 0; f < 3; f++) lut_swap_at.push_back(pvl_model_frame_end(f) - 1500);
      end
      default: ;
    endcase
  endtask

  // Frame-control stimulus that runs beside the output checkers
  task automatic frame_test_stimulus();
    case (test_name)
      "top_hdr_timeout": timeout_commit();
      "top_lut_swap": lut_swap_reads();
      "top_adc_stall", "top_adc_stall_data": pause_adc();
      default: ;
    endcase
  endtask

  // Commit while a frame waits for a header that never comes
  task automatic timeout_commit();
    logic [31:0] status;
    longint deadline = pvl_model_frame_b(2) + HdrDeadline;
    while (adc_driven < timeout_commit_at) @(posedge clk);
    $display("[%0d] commit of LLR_SCALE 0x00C0 at sample %0d, frame 2 waits for its header", cycle,
             adc_driven);
    write_config(`PVL_REG_LLR_SCALE, 32'h0000_00C0);
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);

    // Nothing is in a gap before the deadline, so the commit must stay pending
    while (adc_driven < deadline - 64) begin
      apb_read(`PVL_REG_STATUS, status);
      if (!status[0]) begin
        fail($sformatf("commit taken at sample %0d, before the header deadline %0d of frame 2",
                       adc_driven, deadline));
        return;
      end
      repeat (200) @(posedge clk);
    end
    do begin
      apb_read(`PVL_REG_STATUS, status);
      if (adc_driven > deadline + CommitClocks + 64) begin
        fail($sformatf("COMMIT_PENDING still set at sample %0d, deadline %0d", adc_driven,
                       deadline));
        return;
      end
    end while (status[0]);
    $display("[%0d] commit drained at sample %0d, %0d samples after the header deadline", cycle,
             adc_driven, adc_driven - deadline);
  endtask

  // Hold s_adc_valid low inside a body, which must neither time out, drop nor shift anything
  task automatic pause_adc();
    while (adc_driven < adc_pause_at) @(posedge clk);
    adc_running <= 1'b0;
    repeat (adc_pause_clocks) @(posedge clk);
    adc_running <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    $display("[%0d] ADC resumed at sample %0d after %0d clocks without a sample", cycle,
             adc_stall_index, adc_stall_clocks);
    if (adc_stall_clocks < adc_pause_clocks)
      fail($sformatf("the ADC paused for %0d clocks, %0d intended", adc_stall_clocks,
                     adc_pause_clocks));
  endtask

  // Read the marked LUT entry on back-to-back APB accesses across each bank swap
  task automatic lut_swap_reads();
    int active = 1;
    int old_word;
    int new_word;
    int count_before;
    int count_after;
    logic [31:0] word;
    logic [31:0] rdata;
    bit err;
    int waits;
    logic [15:0] addr = 16'(`PVL_WIN_LUT_BASE + 4 * LutMarkIndex);

    // Fill bank 0 like bank 1, with one entry outside the signal range marked
    lut_mark[1] = pvl_model_lut_word(LutMarkIndex);
    lut_mark[0] = ~lut_mark[1];
    $display("[%0d] LED LUT into bank 0, entry %0d marked 0x%08h (bank 1 holds 0x%08h)", cycle,
             LutMarkIndex, lut_mark[0], lut_mark[1]);
    for (int i = 0; i < `PVL_LUT_ENTRIES; i++) begin
      word = i == LutMarkIndex ? 32'(lut_mark[0]) : 32'(pvl_model_lut_word(i));
      apb_write(16'(`PVL_WIN_LUT_BASE + 4 * i), word);
    end
    apb_expect(addr, 32'(lut_mark[0]));

    foreach (lut_swap_at[s]) begin
      while (adc_driven < lut_swap_at[s]) @(posedge clk);
      old_word = lut_mark[1-active];
      new_word = lut_mark[active];
      active = 1 - active;
      $display("[%0d] swap %0d: LUT_BANK to %0d at sample %0d, reads start after %0d idle clocks",
               cycle, s, active, adc_driven, s % 3);
      write_config(`PVL_REG_LUT_CTRL, {30'h0, 1'(active), 1'b1});
      apb_write(`PVL_REG_CTRL, 32'h0000_0005);
      pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
      repeat (s % 3) @(posedge clk);
      count_before = 0;
      count_after = 0;
      for (int r = 0; r < LutSwapReads && count_after < 8; r++) begin
        apb_access(1'b0, addr, 32'h0, 4'h0, rdata, err, waits, LutHeldLimit);
        if (err) fail($sformatf("swap %0d read %0d: PSLVERR", s, r));
        // Only the read that meets the datapath in the swapped bank may wait longer
        if (waits < 1 || waits > LutHeldLimit || (waits > 1 && !(rdata === 32'(new_word) &&
                                                                count_after == 0)))
          fail($sformatf("swap %0d read %0d: %0d wait states", s, r, waits));
        if (waits > lut_swap_waits_max) lut_swap_waits_max = waits;
        if (rdata === 32'(new_word)) begin
          if (count_after == 0) begin
            $display("[%0d] swap %0d: read %0d returns the other bank after %0d wait states (sample %0d)",
                     cycle, s, r, waits, adc_driven);
            lut_swap_phases[int'(cycle % 3)]++;
          end
          count_after++;
        end else if (rdata === 32'(old_word) && count_after == 0) begin
          count_before++;
        end else begin
          fail($sformatf("swap %0d read %0d: 0x%08h after %0d wait states, expected 0x%08h or 0x%08h",
                         s, r, rdata, waits, old_word, new_word));
        end
      end
      if (count_before == 0 || count_after == 0)
        fail($sformatf("swap %0d: %0d reads of the old window bank and %0d of the new one", s,
                       count_before, count_after));
      wait_commit(30000);
    end
  endtask

  // Clock in which a frame's report is captured. Records report in the order in which they
  // were opened, so a frame that ends early waits for the older frames.
  function automatic longint capture_cycle(input int frame);
    longint capture = frame_end_cycle(frame);
    for (int g = 0; g < frame; g++)
      if (frame_rpt_mode[g] != RptNone && frame_end_cycle(g) > capture) capture = frame_end_cycle(g);
    return capture;
  endfunction

  // Clock in which a frame's record ends: the end of its last symbol for a good header, the
  // header decision of the interface specification's table for a failed one, the deadline for
  // a timeout
  function automatic longint frame_end_cycle(input int frame);
    int status;
    longint boundary;
    longint header;
    int gain_code;
    longint b = pvl_model_frame_b(frame);
    void'(pvl_model_report_expect(frame, status, boundary, header, gain_code));
    if (status == 1 << `PVL_ST_HDR_TIMEOUT) return accept_cycle(b + HdrDeadline);
    if (status != 1 << `PVL_ST_HDR_OK) return accept_cycle(b + (AcoBuild ? 8152 : 8218));
    return accept_cycle(pvl_model_frame_end(frame)) + LFix;
  endfunction

  // The AFE's ambient belongs to the latest frame start before the report is captured,
  // which can be a later frame when frames are cut short or a header is pending
  function automatic int ambient_source(input int frame);
    int source = frame;
    for (int g = frame + 1; g < num_frames; g++)
      if (frame_rpt_mode[g] != RptNone &&
          accept_cycle(pvl_model_frame_b(g) + DecideSamples) + DecideClocks < capture_cycle(frame))
        source = g;
    return source;
  endfunction

  function automatic void note_missed_frame(input int frame);
    foreach (missed_frames[i]) if (missed_frames[i] == frame) return;
    missed_frames.push_back(frame);
  endfunction

  // A frame that reports but sends no LLRs failed its header, which is no detection miss
  function automatic void note_llr_missing(input int frame);
    llr_missing_frames.push_back(frame);
  endfunction

  // Checks that follow the run
  task automatic frame_test_check();
    case (test_name)
      "top_hdr_clip": check_clip_share();
      "top_lut_swap": begin
        $display("  LUT window reads: at most %0d wait states, first new-bank read in clock phase %0d/%0d/%0d",
                 lut_swap_waits_max, lut_swap_phases[0], lut_swap_phases[1], lut_swap_phases[2]);
      end
      "top_detect_rate": check_detect_rate();
      default: ;
    endcase
  endtask

  // The stimulus must drive every header into the rails, or the test proves nothing
  task automatic check_clip_share();
    $display("  header samples clipped: %.2f%% on average, %0d of %0d headers not clipped",
             100.0 * header_clip_sum / num_frames, headers_unclipped, num_frames);
    if (headers_unclipped > 0)
      fail($sformatf("%0d of %0d headers reach neither rail", headers_unclipped, num_frames));
  endtask

  // Compare every frame's detection with the bit-exact model and judge the miss rate
  task automatic check_detect_rate();
    longint boundary;
    int background;
    int fine_gain;
    int ambient;
    int model_misses = 0;
    logic [31:0] data;
    logic [31:0] threshold;
    real rate;
    for (int f = rpt_frame; f < num_frames; f++) note_missed_frame(f);
    foreach (llr_missing_frames[i]) begin
      bit reported = 1'b1;
      foreach (missed_frames[j]) if (missed_frames[j] == llr_missing_frames[i]) reported = 1'b0;
      if (reported)
        fail($sformatf("frame %0d reported but sent no LLRs", llr_missing_frames[i]));
    end
    for (int f = 0; f < num_frames; f++) begin
      bit model_found = pvl_model_fixed_frame(f, boundary, background, fine_gain, ambient) == 0;
      bit missed = 1'b0;
      foreach (missed_frames[i]) if (missed_frames[i] == f) missed = 1'b1;
      if (!model_found) model_misses++;
      if (missed && model_found)
        fail($sformatf("frame %0d missed, the bit-exact detection finds B %0d", f, boundary));
      if (!missed && !model_found)
        fail($sformatf("frame %0d received, the bit-exact detection misses it", f));
    end
    rate = real'(missed_frames.size()) / num_frames;
    apb_read(`PVL_REG_XCORR_THRESH, threshold);
    apb_read(`PVL_REG_CNT_FALSE, data);
    $display("  detection, %s build, channel %s, %.1f dB, XCORR_THRESH 0x%04h (reset value, specified 0x%04h): %0d of %0d frames missed (%.1f%%), the model misses %0d, %0d false alarms",
             AcoBuild ? "ACO" : "DCO", channel_name, snr_db, threshold[15:0],
             AcoBuild ? `PVL_XCORR_RESET_ACO : `PVL_XCORR_RESET_DCO, missed_frames.size(),
             num_frames, 100.0 * rate, model_misses, data);
    apb_expect(`PVL_REG_CNT_FRAMES, 32'(num_frames - missed_frames.size()));
    apb_expect(`PVL_REG_CNT_CAND_DROP, 32'h0);
    // A missed frame has no start, so the 99% frame-start target allows at most 1% misses
    if (rate > MissRateLimit)
      fail($sformatf("%0d of %0d frames missed, at most %.0f%% allowed", missed_frames.size(),
                     num_frames, 100.0 * MissRateLimit));
  endtask
