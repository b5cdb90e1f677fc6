// Drop, gap-hold and reset edge tests

  import "DPI-C" function longint pvl_model_fixed_slot_sample(input int frame, input int symbol);

  localparam int EdgeNone = 0;
  localparam int EdgeDrop = 1;
  localparam int EdgeGap = 2;
  localparam int EdgeReset = 3;

  // The RAM keeps one of its 640 beats for the abort beat, and the read-ahead queue (3)
  // and the output register (1) hold beats outside it (datapath specification, LLR output)
  localparam int DropCapacity = 639 + 3 + 1;
  localparam int DropStallClocks = 8000;
  localparam int DropModulation = 10;
  localparam int DropReferenceSymbol = 1;
  localparam int DropWriteToPresent = 4;
  localparam int DropWriteToDrop = 1;
  localparam int DropIrqDelay = 2;

  int edge_mode = EdgeNone;

  // Reset under traffic
  localparam int ResetStallBeats = 12;
  localparam int ResetStallClocks = 600;
  localparam int ResetLowClocks = 10;
  localparam logic [31:0] ResetScale = 32'h0000_0140;
  bit reset_done = 1'b0;

  // Gap hold: the commit changes the gain code, whose strobe dates the gap's opening
  localparam int GapNewCode = 12;
  localparam int GapCommitSymbol = 100;
  localparam int GapStatusLead = 40;
  localparam int GapAcceptToAfe = 5;
  localparam int GapReleaseClocks = 2;
  localparam int GapOpenClocks = 3;
  localparam int GapStrobeClocks = 2;
  longint gap_strobes[$];
  logic [31:0] gap_status_before;
  logic [31:0] gap_status_after;
  longint gap_status_before_sample = -1;

  // Drop plan, one entry a frame
  int drop_take[MaxFrames];
  int drop_symbol[MaxFrames];
  int drop_position[MaxFrames];
  longint drop_irq_sample[MaxFrames];
  int drop_beats_before_abort[MaxFrames];
  int drop_symbol_beats = 0;
  int drop_armed_frame = -1;

  // Presentation clocks of the reference frame, as ADC sample indices
  int edge_presented = 0;
  int edge_headers = 0;
  logic edge_waiting = 1'b0;
  logic edge_irq_before = 1'b0;
  longint drop_ref_presented[$];

  // Set up the edge scenarios, and return 0 for another test
  function automatic bit edge_test_setup();
    int s0;
    case (test_name)
      "top_drop_edges": begin
        // A clean reference frame, then one drop a frame at the last beats of symbol s and
        // the first beats of symbol s + 1, then a clean frame. With the loop on, eight
        // symbol pairs take the last beat but one and the first beat of the next symbol.
        bit loop = $test$plusargs("drop_sco");
        int pairs = loop ? 8 : 2;
        int places = loop ? 2 : 4;
        edge_mode = EdgeDrop;
        snr_db = 40.0;
        llr_ready_pct = 100;
        require_exact = 1'b1;
        llr_stall_done = 1'b1;
        if (loop) channel_name = "sco_plus100ppm";
        s0 = AcoBuild ? 3 : 1;
        num_frames = pairs * places + 2;
        pvl_model_set_frame(0, DropModulation, 0, 4, 8704);
        for (int f = 1; f < num_frames - 1; f++) begin
          int pair = (f - 1) / places;
          int place = loop ? 2 * ((f - 1) % places) : (f - 1) % places;
          // Places 0 and 1 are the last two beats of symbol s, 2 and 3 the first two of s + 1
          drop_symbol[f] = s0 + pair + (place >= 2);
          drop_position[f] = place;
          pvl_model_set_frame(f, DropModulation, 0, s0 + pair + 8, 8704);
          frame_llr_mode[f] = LlrDrop;
          frame_status_extra[f] = 1 << `PVL_ST_LLR_DROP;
        end
        pvl_model_set_frame(num_frames - 1, DropModulation, 0, 3, 8704);
      end
      "top_gap_hold": begin
        // The longest frame at the clock offset of the channel (+channel=), with a commit
        // written in its data that clears LUT_EN and changes the manual gain code, then a
        // short frame. On a channel without a clock offset SCO_EN is clear and nothing is held.
        edge_mode = EdgeGap;
        snr_db = 35.0;
        llr_ready_pct = 100;
        uses_lut = 1;
        channel_name = "sco_plus100ppm";
        num_frames = 2;
        pvl_model_set_frame(0, 2, 0, MaxNsym, 8704);
        pvl_model_set_frame(1, 4, 0, 3, 8704);
        pvl_model_set_frame_gain(1, GapNewCode);
      end
      "top_reset_stalled": begin
        // Before the reset a clean frame and a long one in whose data both streams stall;
        // after it one clean frame
        edge_mode = EdgeReset;
        llr_ready_pct = 100;
        rpt_ready_pct = 100;
        if (!reset_done) begin
          num_frames = 2;
          pvl_model_set_frame(0, 4, 0, 2, 8704);
          pvl_model_set_frame(1, 6, 0, 40, `PVL_GUARD_MIN);
        end else begin
          num_frames = 1;
          pvl_model_set_frame(0, 6, 0, 4, 8704);
        end
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit edge_test_owns();
    return edge_mode != EdgeNone;
  endfunction

  // Beats to take before the stall so that beat X + capacity is the chosen one
  task automatic drop_plan();
    int beats;
    beats = pvl_model_llr_beats(0);
    drop_symbol_beats = (beats - 1) / pvl_model_frame_field(0, 2);
    $display("  %0d beats a symbol, %0d beats held before a drop", drop_symbol_beats, DropCapacity);
    for (int f = 0; f < num_frames; f++) begin
      int index;
      drop_take[f] = -1;
      drop_irq_sample[f] = -1;
      drop_beats_before_abort[f] = -1;
      if (frame_llr_mode[f] != LlrDrop) continue;
      index = 1 + drop_symbol_beats * drop_symbol[f] +
              (drop_position[f] < 2 ? drop_symbol_beats - 2 + drop_position[f] : drop_position[f] - 2);
      drop_take[f] = index - DropCapacity;
      if (drop_take[f] < 1) $fatal(1, "frame %0d: drop at beat %0d leaves no beat to take", f, index);
      $display("  frame %0d: drop at beat %0d (symbol %0d beat %0d) after %0d beats taken", f, index,
               drop_symbol[f], (index - 1) % drop_symbol_beats, drop_take[f]);
    end
  endtask

  // Stall the stream after the planned beat of the armed frame, and count beats to the abort
  task automatic edge_beat_taken();
    if (edge_mode != EdgeDrop || llr_frame >= MaxFrames) return;
    if (m_llr_tuser[`PVL_TUSER_ABORT]) begin
      drop_beats_before_abort[llr_frame] = llr_beat;
      return;
    end
    if (llr_frame == drop_armed_frame && llr_beat + 1 == drop_take[llr_frame]) begin
      llr_stall_left = DropStallClocks;
      $display("[%0d] frame %0d: LLR stream stalled after beat %0d", cycle, llr_frame, llr_beat);
    end
  endtask

  // Note the presentation of the reference frame's beats and the irq of each drop
  always @(posedge clk) begin
    if (rst_n && edge_mode == EdgeDrop) begin
      if (m_llr_tvalid && !edge_waiting) begin
        if (m_llr_tuser[`PVL_TUSER_HEADER]) begin
          edge_headers++;
          edge_presented = 0;
        end else if (!m_llr_tuser[`PVL_TUSER_ABORT]) begin
          edge_presented++;
        end
        // Keep the reference symbol's beats, all but its EOS beat, which waits for its release
        if (edge_headers == 1 && drop_symbol_beats > 0 &&
            edge_presented > drop_symbol_beats * DropReferenceSymbol &&
            edge_presented < drop_symbol_beats * (DropReferenceSymbol + 1))
          drop_ref_presented.push_back(accepted_now());
      end
      if (drop_watch && irq && !edge_irq_before && drop_armed_frame >= 0)
        drop_irq_sample[drop_armed_frame] = accepted_now();
    end
    edge_waiting <= m_llr_tvalid && !m_llr_tready;
    edge_irq_before <= irq;
  end

  // Arm one dropped frame at a time, and clear LLR_DROP after each drop but the last
  task automatic drop_stimulus();
    int last_drop = -1;
    for (int f = 0; f < num_frames; f++) if (drop_take[f] >= 0) last_drop = f;
    for (int f = 0; f < num_frames; f++) begin
      if (drop_take[f] < 0) continue;
      llr_stall_frame = f;
      drop_armed_frame = f;
      while (drop_irq_sample[f] < 0 && !(llr_frames_done >= num_frames)) @(posedge clk);
      if (drop_irq_sample[f] < 0) return;

      // Keep the frame armed until its abort beat is taken, so its late EOS beats are not timed
      while (drop_beats_before_abort[f] < 0 && !(llr_frames_done >= num_frames)) @(posedge clk);
      if (f != last_drop) begin
        repeat (4) @(posedge clk);
        apb_write(`PVL_REG_IRQ_STATUS, 32'(1 << IrqLlrDrop));
      end
    end
  endtask

  // Base of the write clocks of symbol n's beats. The first pilot bin of a symbol leaves a
  // fixed time after the FFT takes x[1021] of the symbol that follows it (datapath
  // specification, FFT, Output order and timing), so a slip or insert before DATA n + 1 moves
  // the writes of DATA n.
  function automatic longint drop_write_base(input int frame, input int symbol);
    longint next = pvl_model_fixed_slot_sample(frame, symbol + 1);
    return next < 0 ? -1 : next - longint'(`PVL_SYM_LEN);
  endfunction

  // Compare the drop clock that irq gives with the clock after the write of the chosen beat
  task automatic drop_check();
    longint ref_a;
    longint offset[$];
    int observed_slips = 0;
    int moved_writes = 0;
    int drops = 0;
    ref_a = drop_write_base(0, DropReferenceSymbol);
    if (ref_a < 0 || drop_ref_presented.size() != drop_symbol_beats - 1) begin
      fail($sformatf("the reference frame gave %0d beat times and bit-exact slot sample %0d",
                     drop_ref_presented.size(), ref_a));
      return;
    end

    // A beat written into an empty buffer in clock W is presented in clock W + 4
    foreach (drop_ref_presented[i]) offset.push_back(drop_ref_presented[i] - DropWriteToPresent - ref_a);
    $display("  reference frame: symbol %0d writes beats 0 and 1 at a_(n+1) - %0d + %0d and %0d, beat %0d at + %0d",
             DropReferenceSymbol, `PVL_SYM_LEN, offset[0], offset[1], drop_symbol_beats - 2,
             offset[drop_symbol_beats - 2]);
    for (int f = 0; f < num_frames; f++) begin
      longint t;
      longint expected;
      longint a_flush;
      longint a_before;
      int slot;
      if (drop_take[f] < 0) continue;
      fail_frame = f;
      drops++;
      if (drop_irq_sample[f] < 0) begin
        fail($sformatf("frame %0d: no irq for the drop", f));
        continue;
      end
      t = drop_irq_sample[f] - DropIrqDelay;
      if (drop_beats_before_abort[f] != drop_take[f] + DropCapacity)
        fail($sformatf("frame %0d: abort beat after %0d beats, %0d taken and %0d held expected", f,
                       drop_beats_before_abort[f], drop_take[f], DropCapacity));
      // The first symbol with a_n > t - 2063 is the FLUSH (interface specification, Dropped frames)
      slot = 0;
      while (slot < 2 * MaxNsym && pvl_model_fixed_slot_sample(f, slot) >= 0 &&
             pvl_model_fixed_slot_sample(f, slot) <= t - 2063)
        slot++;
      if (slot == 0 || pvl_model_fixed_slot_sample(f, slot) < 0) begin
        fail($sformatf("frame %0d: no bit-exact slot times around the drop clock %0d", f, t));
        continue;
      end
      if (sco_enabled && pvl_model_fixed_drop_slot(f) != slot)
        fail($sformatf("frame %0d: the model turned DATA %0d into the FLUSH, the rule gives DATA %0d", f,
                       pvl_model_fixed_drop_slot(f), slot));
      a_flush = pvl_model_fixed_slot_sample(f, slot);
      a_before = pvl_model_fixed_slot_sample(f, slot - 1);
      $display("  frame %0d: drop clock at sample %0d, DATA %0d flushed at t - a_n = %0d, DATA %0d processed at t - a_n = %0d",
               f, t, slot, t - a_flush, slot - 1, t - a_before);

      // The EOS beat (place 1) has no reference write clock and is only ordered
      if (drop_position[f] == 1) begin
        longint low = drop_write_base(f, drop_symbol[f]) + offset[drop_symbol_beats - 2] + DropWriteToDrop;
        longint high = drop_write_base(f, drop_symbol[f] + 1) + offset[0] + DropWriteToDrop;
        if (t <= low || t >= high)
          fail($sformatf("frame %0d: drop at the EOS beat in the clock of sample %0d, outside %0d to %0d",
                         f, t, low, high));
      end else begin
        if (sco_enabled) begin
          longint slips_next = pvl_model_fixed_slot_sample(f, drop_symbol[f] + 1) -
                               pvl_model_fixed_slot_sample(f, 0) - longint'(`PVL_SYM_LEN) * (drop_symbol[f] + 1);
          longint slips_this = pvl_model_fixed_slot_sample(f, drop_symbol[f]) -
                               pvl_model_fixed_slot_sample(f, 0) - longint'(`PVL_SYM_LEN) * drop_symbol[f];
          $display("  frame %0d: %0d net slips before DATA %0d and %0d before DATA %0d", f, slips_next,
                   drop_symbol[f] + 1, slips_this, drop_symbol[f]);
          if (slips_next != slips_this) moved_writes++;
        end
        // The drop clock is the clock after the overflowing beat's write (interface
        // specification, Dropped frames)
        expected = drop_write_base(f, drop_symbol[f]) + DropWriteToDrop +
                   offset[drop_position[f] == 0 ? drop_symbol_beats - 2 : drop_position[f] - 2];
        if (t != expected)
          fail($sformatf("frame %0d: irq gives the drop clock at sample %0d, the clock after the write of the beat that overflows is at %0d",
                         f, t, expected));
      end

      // Distances of the two symbols to the rules' edges at 2063, 2081 and 2092 clocks
      $display("  frame %0d: DATA %0d lies %0d clocks short of the 2063-clock edge, DATA %0d %0d clocks past the 2092-clock edge",
               f, slot, 2063 - (t - a_flush), slot - 1, t - a_before - 2092);
      if (sco_enabled && pvl_model_fixed_slot_sample(f, slot) != pvl_model_fixed_slot_sample(f, slot - 1) + `PVL_SYM_LEN)
        observed_slips++;
    end
    fail_frame = -1;
    if (sco_enabled) begin
      $display("  %0d of %0d drops have a slip or insert before the flushed symbol", observed_slips,
               drops);
      if (observed_slips == 0)
        fail("no drop has a slip or insert before its flushed symbol, so the slip rule is not exercised");
      $display("  %0d timed drops have a slip or insert between the overflowing beat's symbol and the next",
               moved_writes);
      if (moved_writes == 0)
        fail("no timed drop has a slip or insert after its beat's symbol, so the next symbol's write base is not exercised");
    end
  endtask

  // Drop scenario: program, drops, outputs and counters
  task automatic run_drop_edges();
    drop_plan();
    adc_running <= 1'b1;
    program_receiver();
    apb_write(`PVL_REG_IRQ_ENABLE, 32'(1 << IrqLlrDrop));
    drop_sample = -1;
    repeat (2) @(posedge clk);
    drop_watch = 1'b1;
    fork
      wait_outputs();
      drop_stimulus();
    join
    drop_watch = 1'b0;
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0000_00FF);
    check_counters();
    if (deferred_frame.size() > 0 || deferred_fine_frame.size() > 0)
      fail("an aborted frame's LLRs or fine offset were never compared with the model");
    drop_check();
  endtask

  // Strobes of the gain code, as the index of the sample accepted in the strobe clock
  always @(posedge clk) begin
    if (rst_n && edge_mode == EdgeGap && m_gain_apply) gap_strobes.push_back(accepted_now());
  end

  // Widened end of a frame with SCO_EN set (datapath specification, Gap and commit drain)
  function automatic longint gap_hold_end(input longint boundary, input int nsym);
    longint frame_end = boundary + 4352 + longint'(`PVL_SYM_LEN) * nsym - 64;
    return frame_end + ((frame_end - boundary) >>> 13) + 16;
  endfunction

  // Sample of the clock in which the gain strobe of a commit pending at the frame's end is
  // expected. Without the loop the sample at E opens the gap three clocks after it leaves the
  // AFE, and with the loop the sample at E_hold releases the hold two clocks after. The
  // commit is taken by the sample of the clock in which the gap opens (clock g), cfg_new holds
  // the new code from clock g + 1, and the strobe is issued in the clock after one in which
  // the gap was open and the code differed, so in clock g + 2 (datapath specification, AFE
  // front, Gain code and compensation).
  function automatic longint gap_expected_strobe(input longint boundary, input int nsym);
    longint frame_end = boundary + 4352 + longint'(`PVL_SYM_LEN) * nsym - 64;
    if (!sco_enabled) return frame_end + GapAcceptToAfe + GapOpenClocks + GapStrobeClocks;
    return gap_hold_end(boundary, nsym) + GapAcceptToAfe + GapReleaseClocks + GapStrobeClocks;
  endfunction

  // Commit in the data of frame 0, and read STATUS just before the widened end
  task automatic gap_stimulus();
    longint b = pvl_model_frame_b(0);
    longint hold_end = gap_expected_strobe(b, MaxNsym) - GapAcceptToAfe - GapReleaseClocks -
                       GapStrobeClocks;
    logic [31:0] status;
    while (adc_driven < b + 4352 + `PVL_SYM_LEN * GapCommitSymbol) @(posedge clk);
    $display("[%0d] commit at sample %0d in the data of frame 0: LUT_EN 0, manual gain code %0d",
             cycle, adc_driven, GapNewCode);
    write_config(`PVL_REG_LUT_CTRL, 32'h0000_0002);
    write_config(`PVL_REG_AGC_CTRL, {18'h0, 6'(GapNewCode), 8'h0});
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
    apb_read(`PVL_REG_STATUS, status);
    if (!status[0]) fail($sformatf("STATUS 0x%08h after a commit in the data of frame 0", status));
    while (adc_driven < hold_end - GapStatusLead) @(posedge clk);
    gap_status_before_sample = adc_driven;
    apb_read(`PVL_REG_STATUS, gap_status_before);
    while (gap_strobes.size() < 2 && adc_driven < hold_end + 4000) @(posedge clk);
    apb_read(`PVL_REG_STATUS, gap_status_after);
  endtask

  // The gap opens two clocks after the sample at the widened end reaches the AFE output,
  // the commit is taken by the sample of that clock, and the code follows a clock later
  task automatic gap_check();
    longint boundary;
    longint frame_end;
    longint hold_end;
    longint expected;
    int background;
    int fine_gain;
    int ambient;
    int rate;
    int slips;
    int inserts;
    if (pvl_model_fixed_frame(0, boundary, background, fine_gain, ambient) != 0) begin
      fail("frame 0 has no bit-exact boundary");
      return;
    end
    frame_end = boundary + 4352 + longint'(`PVL_SYM_LEN) * MaxNsym - 64;
    hold_end = sco_enabled ? gap_hold_end(boundary, MaxNsym) : frame_end;
    expected = gap_expected_strobe(boundary, MaxNsym);
    if (!sco_enabled)
      $display("  frame 0: B %0d, E %0d, SCO_EN clear, so nothing is held", boundary, frame_end);
    else if (pvl_model_fixed_sco(0, rate, slips, inserts) == 0)
      $display("  frame 0: B %0d, E %0d, E_hold %0d (hold %0d samples), %0d slips and %0d inserts in the frame",
               boundary, frame_end, hold_end, hold_end - frame_end, slips, inserts);
    else fail("frame 0 has no bit-exact slip count");
    foreach (gap_strobes[i])
      $display("  gain strobe %0d with sample %0d", i, gap_strobes[i]);
    $display("  commit taken by sample %s + %0d, so its strobe is expected with sample %0d",
             sco_enabled ? "E_hold" : "E", expected - GapStrobeClocks - hold_end, expected);
    if (gap_strobes.size() != 2) fail($sformatf("%0d gain strobes, 2 expected", gap_strobes.size()));
    else if (gap_strobes[1] != expected)
      fail($sformatf("the commit's gain strobe came with sample %0d, %s + %0d, expected %s + %0d",
                     gap_strobes[1], sco_enabled ? "E_hold" : "E", gap_strobes[1] - hold_end,
                     sco_enabled ? "E_hold" : "E", expected - hold_end));
    $display("  STATUS 0x%08h at sample %0d, 0x%08h after the strobe", gap_status_before,
             gap_status_before_sample, gap_status_after);
    if (!gap_status_before[0] || gap_status_before[1] !== 1'b1)
      fail($sformatf("STATUS 0x%08h at sample %0d, before the gap: commit pending in epoch 1 expected",
                     gap_status_before, gap_status_before_sample));
    if (gap_status_after[1] !== 1'b0)
      fail($sformatf("STATUS 0x%08h after the gain strobe: epoch 0 expected", gap_status_after));
  endtask

  // Gap scenario: program, commit inside the long frame, outputs and counters
  task automatic run_gap_hold();
    adc_running <= 1'b1;
    program_receiver();
    fork
      wait_outputs();
      gap_stimulus();
    join
    check_counters();
    gap_check();
  endtask

  // Stall both streams with a beat presented on each, inside the data of frame 1
  task automatic reset_stall_streams();
    while (rpt_index < ResetStallBeats) @(posedge clk);
    rpt_stall_until = 64'h7FFF_FFFF_FFFF_FFFF;
    $display("[%0d] report stream stalled after %0d beats of report %0d", cycle, rpt_index,
             rpt_frame);
    while (headers_seen < 2 || llr_beat < 4 * ResetStallBeats) @(posedge clk);
    llr_stall_left = 1 << 30;
    $display("[%0d] LLR stream stalled after %0d beats of frame %0d", cycle, llr_beat, llr_frame);
    repeat (ResetStallClocks) @(posedge clk);
    if (!m_llr_tvalid || !m_rpt_tvalid)
      fail($sformatf("before the reset: LLR valid %0d, report valid %0d, both stalled streams should hold a beat",
                     m_llr_tvalid, m_rpt_tvalid));
  endtask

  // Assert rst_n with both streams holding a beat, and put the access phase of a shadow
  // write in the first clock after release (interface specification, Clock, reset and builds)
  task automatic reset_pulse();
    logic ready_first;
    logic ready_second;
    logic error_second;
    $display("[%0d] rst_n low for %0d clocks at sample %0d of frame 1 (B %0d), LLR valid %0d, report valid %0d",
             cycle, ResetLowClocks, adc_driven, pvl_model_frame_b(1), m_llr_tvalid, m_rpt_tvalid);
    @(posedge clk);
    rst_n <= 1'b0;
    adc_running <= 1'b0;
    repeat (ResetLowClocks - 1) @(posedge clk);
    if (m_llr_tvalid || m_rpt_tvalid || irq)
      fail($sformatf("rst_n low: LLR valid %0d, report valid %0d, irq %0d", m_llr_tvalid,
                     m_rpt_tvalid, irq));

    // Setup phase in the last clock of the reset, access phase in the first clock after it
    s_apb_psel <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= 1'b1;
    s_apb_paddr <= `PVL_REG_LLR_SCALE;
    s_apb_pwdata <= ResetScale;
    s_apb_pstrb <= 4'hF;
    @(posedge clk);
    rst_n <= 1'b1;
    s_apb_penable <= 1'b1;
    @(posedge clk);
    ready_first = s_apb_pready;
    @(posedge clk);
    ready_second = s_apb_pready;
    error_second = s_apb_pslverr;
    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= 1'b0;
    $display("[%0d] write with its access phase in the first clock after release: pready %0d, then %0d (PSLVERR %0d)",
             cycle, ready_first, ready_second, error_second);
    if (ready_first !== 1'b0 || ready_second !== 1'b1 || error_second !== 1'b0)
      fail($sformatf("write across the release: pready %0d in the first clock and %0d in the second, PSLVERR %0d; held for one clock expected",
                     ready_first, ready_second, error_second));
    if (m_llr_tvalid || m_rpt_tvalid)
      fail("a beat held before rst_n is presented after it");
  endtask

  // Reset scenario: a clean frame, stalls, reset, register checks and a clean frame
  task automatic run_reset_stalled();
    adc_running <= 1'b1;
    program_receiver();
    reset_stall_streams();
    reset_pulse();

    // Registers start again from their reset values, with the write that met the release
    reset_done = 1'b1;
    rpt_stall_until = -1;
    llr_stall_left = 0;
    clear_run_state();
    apb_expect(`PVL_REG_LLR_SCALE, ResetScale, 32'h0000_FFFF);
    apb_expect(`PVL_REG_CTRL, 32'h0, 32'h7);
    apb_expect(`PVL_REG_STATUS, 32'h0, 32'h7);
    apb_expect(`PVL_REG_IRQ_STATUS, 32'h0, 32'h1FF);
    apb_expect(`PVL_REG_CNT_FRAMES, 32'h0);
    apb_expect(`PVL_REG_CNT_LLR_DROP, 32'h0);
    apb_expect(`PVL_REG_SAT_TOTAL, 32'h0);
    if (m_gain_code !== '0) fail($sformatf("gain code %0d after rst_n", m_gain_code));
    if (m_llr_tvalid || m_rpt_tvalid) fail("stream valid after rst_n with the receiver disabled");

    // One clean frame, every LLR and report field against the model
    llr_scale = ResetScale;
    adc_running <= 1'b1;
    program_receiver();
    wait_outputs();
    check_counters();
  endtask

  task automatic run_edge_test();
    case (edge_mode)
      EdgeDrop: run_drop_edges();
      EdgeGap: run_gap_hold();
      EdgeReset: run_reset_stalled();
      default: $fatal(1, "edge test %s has no sequence", test_name);
    endcase
  endtask
