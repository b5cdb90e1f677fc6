// Random top-level regression

  import "DPI-C" function void pvl_model_set_table_entry(input int table_index, input int k,
                                                         input int bits);
  import "DPI-C" function void pvl_model_set_frame_drop(input int frame, input longint sample);
  import "DPI-C" function int pvl_model_fixed_drop_slot(input int frame);
  import "DPI-C" function int pvl_model_fixed_drop_margin(input int frame, output int since_begun,
                                                          output int to_flush);

  localparam int RandomChannels = 5;
  localparam int RandomMaxFrames = 7;
  localparam int RandomTailGuard = 20000;
  localparam int RandomDecoyLength = 1400;
  localparam int LlrBufferBeats = 640;
  localparam int DataCarriers = AcoBuild ? 240 : 495;
  localparam int RandomMaxRecords = 1024;
  localparam int IrqLlrDrop = 2;

  // Channel set of the regression; SCO comes from the segment's own offset
  string random_channels[RandomChannels] = '{
    "flat", "led_corner_fs8", "led_corner_fs4", "ambient_flicker", "ambient_step"
  };

  // Run settings
  int random_segments = 6;
  int random_long_frames = 1;
  int random_segment = -1;
  int random_first = 0;
  int random_last = -1;
  int random_base = 0;
  bit random_long_in[$];

  // The segment being run
  int seg_checked = 0;
  real seg_ppm = 0.0;
  bit seg_sco = 1'b0;
  int seg_decoys = 0;
  int seg_mod[RandomMaxFrames + 1];
  int seg_table[RandomMaxFrames + 1];
  int seg_nsym[RandomMaxFrames + 1];
  int seg_guard[RandomMaxFrames + 1];
  bit seg_decoy[RandomMaxFrames + 1];

  // Shadow state that the traffic keeps in step with the receiver
  int shadow_scale = 32'h100;
  bit shadow_lut_en = 1'b0;
  bit shadow_lut_bank = 1'b1;
  bit shadow_lut_loaded = 1'b1;
  bit shadow_table_bank = 1'b1;
  bit shadow_mmse = 1'b0;
  bit expected_epoch = 1'b0;
  int traffic_commits = 0;
  int traffic_reads = 0;
  int traffic_junk = 0;
  int traffic_refused = 0;
  int reset_pulses = 0;
  int reset_held_reads = 0;
  int reset_with_beat = 0;
  bit seg_beat_at_reset = 1'b0;

  // The drop clock, dated by irq while LLR_DROP is the only enabled interrupt
  bit drop_watch = 1'b0;
  bit drop_irq_before = 1'b0;
  longint drop_sample = -1;

  // irq rises two clocks after the drop clock (interface specification, LLR stream)
  task automatic watch_drop_irq();
    if (drop_watch && irq && !drop_irq_before) begin
      drop_sample = accepted_now() - 2;
      if (llr_stall_frame < 0) begin
        fail($sformatf("irq for an LLR drop at sample %0d with no stall", drop_sample));
      end else begin
        pvl_model_set_frame_drop(llr_stall_frame, drop_sample);
        $display("[%0d] LLR drop in the clock of sample %0d, frame %0d", cycle, drop_sample,
                 llr_stall_frame);
      end
    end
    drop_irq_before = drop_watch && irq;
  endtask

  // One record a checked frame of the run
  typedef struct {
    int segment;
    int frame;
    int nsym;
    int modulation;
    int table_index;
    real ppm;
    bit sco;
    string channel;
    bit dropped;
    bit decoy;
    int fails;
    int unmodelled;
  } random_record_t;

  random_record_t random_records[$];

  // Draw one segment and lay it out in the model; returns 0 for another test
  function automatic bit random_test_setup();
    int frames;
    int long_frame;
    int stall_frame;
    if (test_name != "top_random") return 1'b0;
    if (random_segment < 0) begin
      void'($value$plusargs("segments=%d", random_segments));
      void'($value$plusargs("long_frames=%d", random_long_frames));
      void'($value$plusargs("random_first=%d", random_first));
      random_last = random_segments - 1;
      void'($value$plusargs("random_last=%d", random_last));
      random_segment = random_first;
      random_base = int'($urandom());
      for (int s = 0; s < random_segments; s++) random_long_in.push_back(1'b0);
      for (int i = 0; i < random_long_frames && i < random_segments; i++) begin
        int s;
        do s = $urandom_range(0, random_segments - 1); while (random_long_in[s]);
        random_long_in[s] = 1'b1;
      end
    end

    // Draw each segment from its own seed, so that one segment can be run alone
    void'($urandom(random_base + 7919 * random_segment));
    require_exact = 1'b1;
    judge_start = 1'b0;
    check_false_alarms = 1'b1;
    uses_tables = 1;
    uses_lut = $urandom_range(0, 1);
    eq_mmse = $urandom_range(0, 2) == 0;

    // The ACO identity LUT is centred so that it clamps neither dark nor bright samples
    aco_lut_bias = 32'h4000;
    model_seed = int'($urandom_range(1, 1 << 30));
    pvl_model_set_seed(model_seed);

    // Channel, clock offset, noise and stream readiness
    channel_name = random_channels[$urandom_range(0, RandomChannels - 1)];
    seg_sco = $urandom_range(0, 1);
    seg_ppm = seg_sco ? (real'($urandom_range(0, 20000)) - 10000.0) / 100.0 : 0.0;
    if (seg_sco && seg_ppm == 0.0) seg_ppm = 0.01;
    snr_db = 30.0 + real'($urandom_range(0, 15));
    llr_ready_pct = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(70, 99);
    rpt_ready_pct = $urandom_range(10, 100);
    llr_scale = $urandom_range(0, 1) ? 32'h100 : $urandom_range(32'h80, 32'h200);

    // Settings held fixed from the command line, to reduce a failing case
    if ($value$plusargs("random_channel=%s", channel_name)) ;
    if ($value$plusargs("random_ppm=%f", seg_ppm)) seg_sco = seg_ppm != 0.0;
    pvl_model_set_sco(seg_ppm);
    if ($value$plusargs("random_snr=%f", snr_db)) ;
    if ($value$plusargs("random_scale=%h", llr_scale)) ;
    if ($value$plusargs("random_lut=%d", uses_lut)) ;
    if ($value$plusargs("random_llr_ready=%d", llr_ready_pct)) ;
    if ($value$plusargs("random_mmse=%d", eq_mmse)) ;
    if ($value$plusargs("random_aco_lut_bias=%h", aco_lut_bias)) ;

    // Random loading tables, entries 0 to 10
    for (int t = 0; t < 4; t++)
      for (int k = 0; k < 512; k++)
        pvl_model_set_table_entry(t, k, $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 10));

    // Frames: mostly short, a few of medium length, one long frame in the chosen segments
    frames = $urandom_range(3, RandomMaxFrames - 1);
    long_frame = random_long_in[random_segment] ? $urandom_range(0, frames - 1) : -1;
    seg_decoys = 0;
    for (int f = 0; f < frames; f++) begin
      int roll = $urandom_range(0, 99);
      seg_mod[f] = $urandom_range(0, 10);
      if ($value$plusargs("random_mod=%d", seg_mod[f])) ;
      seg_table[f] = $urandom_range(0, 3);
      if (f == long_frame) seg_nsym[f] = $urandom_range(600, 2000);
      else if (roll < 70) seg_nsym[f] = $urandom_range(1, 4);
      else if (roll < 92) seg_nsym[f] = $urandom_range(5, 16);
      else seg_nsym[f] = $urandom_range(17, 120);
      if (f == 0 && channel_name == "ambient_step" && seg_nsym[f] < 3) seg_nsym[f] = 3;
      seg_guard[f] = $urandom_range(0, 2) == 0 ? `PVL_GUARD_MIN :
                     `PVL_GUARD_MIN + $urandom_range(0, 30000);

      // False alarm: a burst that repeats at lag 512 and ends before the preamble
      seg_decoy[f] = $urandom_range(0, 3) == 0;
      if (seg_decoy[f]) begin
        int gap = $urandom_range(300, 3000);
        if (seg_guard[f] <= RandomDecoyLength + gap + 200)
          seg_guard[f] = RandomDecoyLength + gap + 200 + $urandom_range(0, 4000);
        pvl_model_set_frame_decoy(f, RandomDecoyLength, gap);
        seg_decoys++;
      end
    end

    // Stall the LLR stream past its buffer in one frame that has a frame behind it
    llr_stall_frame = -1;
    llr_stall_done = 1'b0;
    llr_stall_left = 0;
    if ($urandom_range(0, 1) && !$test$plusargs("random_no_stall")) begin
      int beats;
      int symbols;
      stall_frame = $urandom_range(0, frames - 2);
      seg_mod[stall_frame] = $urandom_range(4, 10);
      beats = (DataCarriers * seg_mod[stall_frame] + 7) / 8;
      symbols = (LlrBufferBeats + 60 + beats - 1) / beats + 1;
      llr_stall_frame = stall_frame;
      llr_stall_symbol = $urandom_range(0, 2);
      llr_stall_clocks = `PVL_SYM_LEN * (symbols + 1);
      seg_nsym[stall_frame] = llr_stall_symbol + symbols + 3 + $urandom_range(0, 6);
    end

    // A tail frame, far enough behind the checked ones, carries the reset under traffic
    seg_mod[frames] = $urandom_range(1, 10);
    seg_table[frames] = 0;
    seg_nsym[frames] = $urandom_range(2, 12);
    seg_guard[frames] = RandomTailGuard + $urandom_range(0, 4000);
    seg_decoy[frames] = 1'b0;
    for (int f = 0; f <= frames; f++)
      pvl_model_set_frame(f, seg_mod[f], seg_table[f], seg_nsym[f], seg_guard[f]);
    seg_checked = frames;
    num_frames = frames + 1;
    return 1'b1;
  endfunction

  // Expected outcome of each checked frame, and cleared failure counts
  function automatic void random_expectations();
    for (int f = 0; f < MaxFrames; f++) begin
      frame_fails[f] = 0;
      frame_unmodelled[f] = 0;
    end
    if (llr_stall_frame >= 0) begin
      frame_llr_mode[llr_stall_frame] = LlrDrop;
      frame_status_extra[llr_stall_frame] = 1 << `PVL_ST_LLR_DROP;
    end
  endfunction

  // Outputs of the checked frames complete on both streams
  function automatic bit random_outputs_done();
    return llr_frames_done >= num_frames && reports_seen >= num_frames;
  endfunction

  // Clocks until the frame that holds sample n has ended at both streams, with margin
  function automatic longint random_commit_limit();
    longint last = 0;
    for (int f = 0; f < num_frames; f++)
      if (pvl_model_frame_b(f) - 1152 <= adc_driven + 64 && pvl_model_frame_end(f) > last)
        last = pvl_model_frame_end(f);
    return (last > adc_driven ? last - adc_driven : 0) + LFix + DrainClocks + llr_stall_clocks;
  endfunction

  // Read-only and shadow registers at a random moment
  task automatic random_read();
    logic [31:0] data;
    case ($urandom_range(0, 5))
      0: apb_expect(`PVL_REG_ID, `PVL_ID_VALUE);
      1: apb_expect(`PVL_REG_LLR_SCALE, 32'(shadow_scale), 32'h0000_FFFF);
      2: apb_expect(`PVL_REG_CTRL, 32'h1, 32'h7);
      3: apb_expect(`PVL_REG_TABLE_BANK, 32'(shadow_table_bank), 32'h1);
      4: apb_read(`PVL_REG_CNT_FRAMES, data);
      default: apb_read(`PVL_REG_STATUS, data);
    endcase
    traffic_reads++;
  endtask

  // Write random words into the inactive LUT and table banks, and read one back
  task automatic random_junk();
    logic [15:0] addr;
    logic [31:0] word;
    bit err;
    int waits;
    logic [31:0] rdata;
    for (int i = $urandom_range(1, 6); i > 0; i--) begin
      if ($urandom_range(0, 1)) begin
        addr = 16'(`PVL_WIN_LUT_BASE + 4 * $urandom_range(0, `PVL_LUT_ENTRIES - 1));
        word = $urandom();
      end else begin
        addr = 16'(`PVL_WIN_TABLE_BASE + 4 * $urandom_range(0, 255));
        word = '0;
        for (int e = 0; e < 8; e++) word[4*e+:4] = 4'($urandom_range(0, 10));
      end
      apb_write(addr, word);
      apb_access(1'b0, addr, 32'h0, 4'h0, rdata, err, waits, LutHeldLimit);
      if (err || rdata !== word)
        fail($sformatf("inactive bank word 0x%04h reads 0x%08h (PSLVERR %0d), 0x%08h written",
                       addr, rdata, err, word));
      traffic_junk++;
    end
  endtask

  // Load the model's LED LUT into the inactive bank
  task automatic random_load_lut();
    for (int i = 0; i < `PVL_LUT_ENTRIES; i++)
      apb_write(16'(`PVL_WIN_LUT_BASE + 4 * i), 32'(pvl_model_lut_word(i)));
  endtask

  // Load the model's loading tables into the inactive bank
  task automatic random_load_tables();
    logic [31:0] word;
    for (int w = 0; w < 256; w++) begin
      word = '0;
      for (int e = 0; e < 8; e++) word[4*e+:4] = 4'(pvl_model_get_table_entry(w / 64, 8 * (w % 64) + e));
      apb_write(16'(`PVL_WIN_TABLE_BASE + 4 * w), word);
    end
  endtask

  // Change a random set of settings, then commit and wait for the commit to drain
  task automatic random_commit(input string place);
    logic [31:0] status;
    int levels;
    int bias;
    string what = "";
    random_junk();
    if ($urandom_range(0, 1)) begin
      shadow_scale = $urandom_range(32'h80, 32'h200);
      write_config(`PVL_REG_LLR_SCALE, 32'(shadow_scale));
      what = {what, $sformatf(" LLR_SCALE 0x%04h", shadow_scale)};
    end
    if ($urandom_range(0, 2) == 0) begin
      shadow_lut_en = !shadow_lut_en;
      what = {what, $sformatf(" LUT_EN %0d", shadow_lut_en)};
    end

    // Swap to a freshly loaded bank at random, and before the LUT is used from a bank without one
    if ($urandom_range(0, 3) == 0 || (shadow_lut_en && !shadow_lut_loaded)) begin
      random_load_lut();
      shadow_lut_bank = !shadow_lut_bank;
      shadow_lut_loaded = 1'b1;
      what = {what, $sformatf(" LUT_BANK %0d", shadow_lut_bank)};
    end
    write_config(`PVL_REG_LUT_CTRL, {30'h0, shadow_lut_bank, shadow_lut_en});
    if ($urandom_range(0, 3) == 0) begin
      random_load_tables();
      shadow_table_bank = !shadow_table_bank;
      write_config(`PVL_REG_TABLE_BANK, 32'(shadow_table_bank));
      what = {what, $sformatf(" TABLE_BANK %0d", shadow_table_bank)};
    end
    if ($urandom_range(0, 2) == 0) begin
      shadow_mmse = !shadow_mmse;
      pvl_model_clip_levels(levels, bias);
      write_config(`PVL_REG_CLIP_LEVELS, 32'(levels));
      write_config(`PVL_REG_BIAS, 32'(bias));
      write_config(`PVL_REG_EQ_CTRL, {30'h0, seg_sco, shadow_mmse});
      what = {what, $sformatf(" MMSE_EN %0d", shadow_mmse)};
    end
    $display("[%0d] commit at sample %0d (%s):%s", cycle, adc_driven, place,
             what == "" ? " no change" : what);
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
    expected_epoch = !expected_epoch;
    traffic_commits++;

    // A shadow write or a second commit while pending is refused and changes nothing
    apb_read(`PVL_REG_STATUS, status);
    if (status[0]) begin
      if ($urandom_range(0, 1)) apb_expect_error(1'b1, `PVL_REG_LLR_SCALE, 32'h0000_0123);
      else apb_expect_error(1'b1, `PVL_REG_CTRL, 32'h0000_0005);
      apb_expect(`PVL_REG_LLR_SCALE, 32'(shadow_scale), 32'h0000_FFFF);
      traffic_refused++;
    end
    wait_commit(int'(random_commit_limit()));
    apb_expect(`PVL_REG_STATUS, {30'h0, expected_epoch, 1'b0}, 32'h3);
  endtask

  // Sleep until sample n or the end of the outputs, reading registers now and then
  task automatic random_wait_sample(input longint n);
    longint next_read = adc_driven + $urandom_range(500, 20000);
    while (adc_driven < n && !random_outputs_done()) begin
      @(posedge clk);
      if (adc_driven >= next_read) begin
        random_read();
        next_read = adc_driven + $urandom_range(500, 20000);
      end
    end
  endtask

  // APB traffic beside the frames: commits inside data symbols and in quiet guards
  task automatic random_traffic();
    longint start;
    longint stop;
    longint at;
    int prep;
    for (int f = 0; f < num_frames && !random_outputs_done(); f++) begin
      if ($urandom_range(0, 9) < 4 || $test$plusargs("random_no_commits")) continue;
      prep = 12 * `PVL_LUT_ENTRIES;
      if (pvl_model_frame_field(f, 2) >= 2 && $urandom_range(0, 1)) begin
        // Inside the data symbols: the frame keeps its epoch and the next takes the new one
        start = pvl_model_frame_b(f) + 4352 + 200;
        stop = pvl_model_frame_end(f) - 300 - prep;
        if (stop <= start) continue;
        at = start + longint'($urandom_range(0, 32'(stop - start)));
        random_wait_sample(at);
        if (random_outputs_done()) break;
        random_commit($sformatf("data of frame %0d", f));
      end else begin
        // In the guard, clear of the next preamble and of any false-alarm burst ahead of it
        start = pvl_model_frame_end(f) + 1500;
        stop = pvl_model_frame_b(f + 1) - 1152 - 4000 - prep;
        if (f + 1 < num_frames && seg_decoy[f + 1]) stop -= RandomDecoyLength + 3000;
        if (stop <= start) continue;
        at = start + longint'($urandom_range(0, 32'(stop - start)));
        random_wait_sample(at);
        if (random_outputs_done()) break;
        random_commit($sformatf("guard after frame %0d", f));
      end
    end
    random_wait_sample(64'h7FFF_FFFF_FFFF_FFFF);
  endtask

  // Assert rst_n inside the tail frame, with an APB access held across the release
  task automatic random_reset();
    longint tail_b = pvl_model_frame_b(num_frames);
    longint tail_end = pvl_model_frame_end(num_frames);
    longint at;
    int length = $urandom_range(2, 24);
    int lead = $urandom_range(0, 2);
    logic [31:0] rdata;
    bit err;
    int waits;
    // Aim most resets at the clocks in which the tail's beats and report leave
    if ($urandom_range(0, 2) == 0)
      at = tail_b - 1152 + longint'($urandom_range(0, 32'(tail_end + LFix + 3000 - tail_b)));
    else
      at = tail_b + 7638 + LFix + longint'($urandom_range(0, 32'(tail_end - tail_b - 4000)));
    while (adc_driven < at) @(posedge clk);
    $display("[%0d] rst_n low for %0d clocks at sample %0d of the tail frame (B %0d), LLR valid %0d, report valid %0d",
             cycle, length, adc_driven, tail_b, m_llr_tvalid, m_rpt_tvalid);
    seg_beat_at_reset = m_llr_tvalid || m_rpt_tvalid;
    fork
      begin
        rst_n <= 1'b0;
        repeat (length) @(posedge clk);
        rst_n <= 1'b1;
        adc_running <= 1'b0;
      end
      begin
        // Lead 2 puts the access phase in the first clock after release, lead 1 the setup phase
        repeat (length - lead) @(posedge clk);
        apb_access(1'b0, `PVL_REG_ID, 32'h0, 4'h0, rdata, err, waits);
      end
    join
    if (err || rdata !== `PVL_ID_VALUE)
      fail($sformatf("ID read across the reset release (lead %0d) returned 0x%08h, PSLVERR %0d",
                     lead, rdata, err));
    if (lead == 2 && waits < 1)
      fail("APB access phase in the first clock after reset completed without a wait state");
    reset_pulses++;
    reset_held_reads += lead == 2;
    reset_with_beat += seg_beat_at_reset;

    // Counters and status start again from zero
    apb_expect(`PVL_REG_CTRL, 32'h0, 32'h7);
    apb_expect(`PVL_REG_STATUS, 32'h0, 32'h7);
    apb_expect(`PVL_REG_IRQ_STATUS, 32'h0, 32'h1FF);
    apb_expect(`PVL_REG_CNT_FRAMES, 32'h0);
    apb_expect(`PVL_REG_CNT_FALSE, 32'h0);
    apb_expect(`PVL_REG_SAT_TOTAL, 32'h0);
    apb_expect(`PVL_REG_LLR_SCALE, 32'h100, 32'h0000_FFFF);
    if (m_llr_tvalid || m_rpt_tvalid) fail("stream valid after reset with the receiver disabled");
  endtask

  // Keep one record a checked frame, and print the segment's frames
  task automatic random_segment_records();
    random_record_t record;
    for (int f = 0; f < num_frames; f++) begin
      record.segment = random_segment;
      record.frame = f;
      record.nsym = pvl_model_frame_field(f, 2);
      record.modulation = pvl_model_frame_field(f, 0);
      record.table_index = pvl_model_frame_field(f, 1);
      record.ppm = seg_ppm;
      record.sco = seg_sco;
      record.channel = channel_name;
      record.dropped = frame_llr_mode[f] == LlrDrop;
      record.decoy = seg_decoy[f];
      record.fails = frame_fails[f];
      record.unmodelled = frame_unmodelled[f];
      if (random_records.size() < RandomMaxRecords) random_records.push_back(record);
    end
  endtask

  function automatic string random_result(input random_record_t record);
    string result;
    if (record.fails == 0) result = record.dropped ? "dropped as expected, prefix exact" : "exact";
    else if (record.fails == record.unmodelled) result = "no bit-exact model value (SCO_EN set)";
    else result = $sformatf("MISMATCH (%0d failures)", record.fails - record.unmodelled);
    return result;
  endfunction

  function automatic string random_pad(input string text, input int width);
    string padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  task automatic random_print_record(input int index, input random_record_t record);
    $display("  %4d  seg %0d frame %0d  N %4d  MOD %2d  table %0d  %8.2f ppm  SCO_EN %0d  %s%s %s",
             index, record.segment, record.frame, record.nsym, record.modulation,
             record.table_index, record.ppm, record.sco, random_pad(record.channel, 16),
             record.decoy ? " false alarm first," : "", random_result(record));
  endtask

  // Run every segment: program, traffic, outputs, counters, then a reset in the tail
  task automatic run_random();
    logic [31:0] rails;
    int drop_after;
    int drop_before;
    for (int s = random_first; s <= random_last; s++) begin
      if (s > random_first) begin
        random_segment = s;
        ignore_streams = 1'b0;
        llr_stall_frame = -1;
        clear_run_state();
        adc_stall_index = -1;
      end
      num_frames = seg_checked;
      random_expectations();
      shadow_scale = llr_scale;
      shadow_lut_en = uses_lut != 0;
      shadow_lut_bank = uses_lut != 0;
      shadow_lut_loaded = uses_lut != 0;
      shadow_table_bank = 1'b1;
      shadow_mmse = eq_mmse;
      expected_epoch = 1'b1;
      $display("[%0d] segment %0d of %0d: channel %s, %.2f ppm, SCO_EN %0d, %.0f dB, %0d frames and a tail, LLR ready %0d%%, report ready %0d%%, stall frame %0d, LLR_SCALE 0x%04h, LUT_EN %0d, MMSE_EN %0d",
               cycle, s, random_segments, channel_name, seg_ppm, seg_sco, snr_db, num_frames,
               llr_ready_pct, rpt_ready_pct, llr_stall_frame, llr_scale, uses_lut, eq_mmse);
      adc_running <= 1'b1;
      program_receiver();
      apb_write(`PVL_REG_IRQ_ENABLE, 32'(1 << IrqLlrDrop));
      drop_sample = -1;
      repeat (2) @(posedge clk);
      drop_watch = 1'b1;
      if ($value$plusargs("random_rails=%h", rails)) begin
        // Move the clip rails in the lead-in, ahead of the first preamble
        write_config(`PVL_REG_CLIP_LEVELS, rails);
        apb_write(`PVL_REG_CTRL, 32'h0000_0005);
        pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
        expected_epoch = !expected_epoch;
        wait_commit(CommitClocks + 200);
        $display("[%0d] CLIP_LEVELS 0x%08h committed at sample %0d", cycle, rails, adc_driven);
      end
      fork
        wait_outputs();
        random_traffic();
      join
      drop_watch = 1'b0;
      if (llr_stall_frame >= 0 && drop_sample < 0)
        fail($sformatf("no irq for the LLR drop of frame %0d", llr_stall_frame));
      else if (llr_stall_frame >= 0 &&
               pvl_model_fixed_drop_margin(llr_stall_frame, drop_after, drop_before) == 0)
        $display("[%0d] frame %0d: the drop turned DATA %0d into the FLUSH, rs_stop %0d clocks after the body before began and %0d before the FLUSH",
                 cycle, llr_stall_frame, pvl_model_fixed_drop_slot(llr_stall_frame), drop_after,
                 drop_before);
      else if (llr_stall_frame >= 0)
        $display("[%0d] frame %0d: dropped with SCO_EN clear, where the loop stays at rate zero",
                 cycle, llr_stall_frame);
      apb_write(`PVL_REG_IRQ_ENABLE, 32'h0000_00FF);
      check_counters();
      if (deferred_frame.size() > 0 || deferred_fine_frame.size() > 0)
        fail("an aborted frame's LLRs or fine offset were never compared with the model");
      ignore_streams = 1'b1;
      random_segment_records();
      $display("[%0d] segment %0d done, %0d errors so far:", cycle, s, errors);
      for (int i = random_records.size() - num_frames; i < random_records.size(); i++)
        random_print_record(i, random_records[i]);
      random_reset();
    end
    random_summary();
  endtask

  task automatic random_summary();
    int sco_off = 0;
    int sco_off_exact = 0;
    int sco_on = 0;
    int sco_on_exact = 0;
    int sco_on_unmodelled = 0;
    int mismatched = 0;
    int attributed = 0;
    $display("summary of the random run, %s build: segments %0d to %0d, %0d frames",
             AcoBuild ? "ACO" : "DCO", random_first, random_last, random_records.size());
    foreach (random_records[i]) begin
      random_print_record(i, random_records[i]);
      attributed += random_records[i].fails;
      if (random_records[i].fails != random_records[i].unmodelled) mismatched++;
      if (random_records[i].sco) begin
        sco_on++;
        if (random_records[i].fails == 0) sco_on_exact++;
        else if (random_records[i].fails == random_records[i].unmodelled) sco_on_unmodelled++;
      end else begin
        sco_off++;
        if (random_records[i].fails == 0) sco_off_exact++;
      end
    end
    $display("  SCO_EN clear: %0d of %0d frames match the bit-exact model", sco_off_exact, sco_off);
    $display("  SCO_EN set: %0d of %0d frames match, %0d fail only for want of a bit-exact model value",
             sco_on_exact, sco_on, sco_on_unmodelled);
    $display("  frames with a mismatch: %0d; failures outside any frame's beats and report: %0d",
             mismatched, errors - attributed);
    $display("  traffic: %0d commits, %0d refused accesses while pending, %0d random reads, %0d inactive-bank writes",
             traffic_commits, traffic_refused, traffic_reads, traffic_junk);
    $display("  resets under traffic: %0d, %0d with a beat presented, %0d with the access phase in the first clock after release",
             reset_pulses, reset_with_beat, reset_held_reads);
  endtask
