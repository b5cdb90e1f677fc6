// AGC tests across frame gaps

  import "DPI-C" function void pvl_model_set_tia(input real step_db, input int ac_coupled);

  localparam int AgcLead = 1000;
  localparam int AgcFirstGuard = 6000;
  localparam int AgcIdleGuard = 90000;
  localparam int AgcIdleSpacing = 6000;
  localparam int AgcTarget = 32'h800;
  localparam int AgcSatLimit = 16;
  localparam int AgcPreamble = 1152;
  localparam int AgcTrainingEnd = 2112;
  localparam int AgcWindowFrom = 1216;
  localparam int AgcSlotGuard = 4352;
  localparam int AgcMidScale = 2048;
  localparam int AgcStartMargin = 200;
  localparam int AgcCommitClocks = 6000;
  localparam real AgcBorder = 0.1;

  // Scenario
  bit agc_active = 1'b0;
  int agc_start_code = 16;
  int agc_min_code = 0;
  int agc_max_code = 63;
  int agc_delay = 16;
  int agc_settle = 32;
  real agc_tia_db = 0.0;
  int agc_adc_offset = 0;
  bit agc_judge_band = 1'b1;
  longint agc_enabled_at = -1;

  // Strobes seen on the port, with the code before each
  longint agc_strobe_at[$];
  int agc_strobe_code[$];
  int agc_strobe_from[$];
  longint agc_switch_at[$];
  int agc_switch_code[$];
  int agc_code_now = 0;

  // Frame rule inputs over each frame window, from the samples sent
  longint agc_n[MaxFrames];
  longint agc_h[MaxFrames];
  longint agc_s[MaxFrames];
  longint agc_clipped[MaxFrames];
  real agc_square[MaxFrames];
  int agc_code[MaxFrames];
  int agc_reports = 0;

  function automatic bit agc_setup();
    case (test_name)
      "top_agc_guard": begin
        num_frames = 4;
        snr_db = 28.0;
        channel_name = AcoBuild ? "agc_guard_aco" : "flat";
        for (int f = 0; f < num_frames; f++)
          pvl_model_set_frame(f, 2, 0, 3, f ? `PVL_GUARD_MIN : AgcFirstGuard);
      end
      "top_agc_settle": begin
        num_frames = 4;
        snr_db = 30.0;
        channel_name = AcoBuild ? "agc_weak_aco" : "agc_weak_dco";
        agc_delay = 200;
        agc_settle = 200;
        agc_judge_band = 1'b0;
        for (int f = 0; f < num_frames; f++)
          pvl_model_set_frame(f, 2, 0, 8, f ? `PVL_GUARD_MIN : AgcFirstGuard);
      end
      "top_agc_idle": begin
        num_frames = 3;
        snr_db = 40.0;
        channel_name = AcoBuild ? "agc_idle_aco" : "agc_idle_dco";
        agc_start_code = 0;
        agc_max_code = 40;
        agc_tia_db = 1.0;
        for (int f = 0; f < num_frames; f++)
          pvl_model_set_frame(f, 2, 0, 2, f ? AgcIdleSpacing : AgcIdleGuard);
      end
      default: return 1'b0;
    endcase

    // Put the DCO guard at mid-scale, as an AC-coupled front end does, and the dark ACO guard near code 0
    agc_adc_offset = AcoBuild ? -AgcMidScale : 0;
    pvl_model_set_lead_in(AgcLead);
    pvl_model_set_tia(agc_tia_db, !AcoBuild);
    for (int f = 0; f < num_frames; f++) pvl_model_set_frame_gain(f, agc_start_code);
    pvl_model_set_register(int'(`PVL_REG_GAIN_TIMING), {16'h0, 8'(agc_settle), 8'(agc_delay)});
    return 1'b1;
  endfunction

  function automatic bit agc_owns();
    return test_name == "top_agc_guard" || test_name == "top_agc_settle" ||
           test_name == "top_agc_idle";
  endfunction

  // Note each strobe and the sample from which its code applies
  always @(posedge clk) begin
    if (rst_n && agc_active && m_gain_apply) begin
      agc_strobe_at.push_back(accepted_now());
      agc_strobe_code.push_back(int'(m_gain_code));
      agc_strobe_from.push_back(agc_switch_code.size() ? agc_switch_code[$] : agc_code_now);
      agc_switch_at.push_back(accepted_now() + agc_delay);
      agc_switch_code.push_back(int'(m_gain_code));
    end
    if (rst_n && agc_active && m_rpt_tvalid && m_rpt_tready && m_rpt_tlast) agc_reports++;
  end

  // Count each frame window as the frame rule does, from the codes the ADC sent
  always @(posedge clk) begin
    if (agc_active && s_adc_valid) begin
      longint index;
      int code;
      int level;
      index = adc_driven - 1;
      code = int'(s_adc_data);
      level = 4 * (code - AgcMidScale - agc_adc_offset);
      if (level < 0) level = -level;
      while (agc_switch_at.size() > 0 && agc_switch_at[0] <= index) begin
        agc_code_now = agc_switch_code.pop_front();
        void'(agc_switch_at.pop_front());
      end
      for (int f = 0; f < num_frames; f++) begin
        longint boundary;
        longint frame_end;
        boundary = pvl_model_frame_b(f);
        frame_end = pvl_model_frame_end(f) + 1;
        if (index == boundary) agc_code[f] = agc_code_now;
        if (index >= boundary - AgcPreamble && index < frame_end &&
            (code == 0 || code == 4095))
          agc_clipped[f]++;
        if (index >= boundary + AgcWindowFrom && index < frame_end) begin
          agc_n[f]++;
          if (level > AgcTarget) agc_h[f]++;
          if (code == 0 || code == 4095) agc_s[f]++;
          agc_square[f] += real'(level) * real'(level);
        end
      end
    end
  end

  // Program the receiver at the start code, then hand the gain to the AGC
  task automatic agc_program();
    longint start;
    $display("[%0d] programming the TIA gain table for %s per code", cycle,
             agc_tia_db > 0.0 ? $sformatf("%.3f dB", agc_tia_db) : "16 steps an octave");
    for (int g = 0; g < 64; g++)
      apb_write(16'(`PVL_WIN_TIA_BASE + 4 * g), 32'(pvl_model_inverse_gain_q14(g)));
    write_config(`PVL_REG_GAIN_TIMING, {16'h0, 8'(agc_settle), 8'(agc_delay)});
    write_config(`PVL_REG_AGC_TARGET, 32'(AgcTarget));
    write_config(`PVL_REG_AGC_LIMITS, {16'(AgcSatLimit), 2'b0, 6'(agc_max_code), 2'b0,
                                       6'(agc_min_code)});
    write_config(`PVL_REG_AGC_CTRL, 32'h0);
    write_config(`PVL_REG_ADC_OFFSET, 32'(agc_adc_offset) & 32'h0000_0FFF);
    write_config(`PVL_REG_LUT_BIAS, AcoBuild ? 32'(aco_lut_bias) : 32'h0000_8000);
    sco_enabled = 1'b0;
    write_config(`PVL_REG_EQ_CTRL, 32'h0);
    eq_program();
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0000_00FF);

    // Commit while disabled and before the first sample, so both sides convert every sample alike
    apb_write(`PVL_REG_CTRL, 32'h0000_0004);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h4);
    wait_commit(CommitClocks + 200);
    adc_running <= 1'b1;

    // Set the start code by hand and wait for its strobe
    $display("[%0d] manual gain code %0d", cycle, agc_start_code);
    write_config(`PVL_REG_AGC_CTRL, {18'h0, 6'(agc_start_code), 8'h0});
    apb_write(`PVL_REG_CTRL, 32'h0000_0004);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h4);
    wait_commit(CommitClocks + 200);
    start = cycle;
    while (agc_start_code != 0 && agc_strobe_at.size() == 0) begin
      @(posedge clk);
      if (cycle - start > AgcCommitClocks) begin
        fail($sformatf("no gain strobe to the start code %0d", agc_start_code));
        break;
      end
    end

    $display("[%0d] AGC_EN set: target 0x%04h, codes %0d to %0d, GAIN_DELAY %0d, SETTLE %0d",
             cycle, AgcTarget, agc_min_code, agc_max_code, agc_delay, agc_settle);
    write_config(`PVL_REG_AGC_CTRL, {18'h0, 6'(agc_start_code), 8'h1});
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
    wait_commit(CommitClocks + 200);
    agc_enabled_at = adc_driven;
    if (agc_enabled_at > AgcLead - AgcStartMargin)
      fail($sformatf("programming ended at sample %0d, within %0d samples of the first guard at %0d",
                     agc_enabled_at, AgcStartMargin, AgcLead));
  endtask

  // Slot of the step after frame f: its last sample t must meet t + D + S <= slot
  function automatic longint agc_slot_end(input int frame);
    longint boundary = pvl_model_frame_b(frame);
    longint frame_end = pvl_model_frame_end(frame) + 1;
    longint width = (((frame_end - boundary) & 64'hFF_FFFF) >> 13) + 16;
    return frame_end + AgcSlotGuard - width;
  endfunction

  // Judge every strobe against the frames, and every frame against the rule
  task automatic agc_check();
    int received = 0;
    for (int i = 0; i < agc_strobe_at.size(); i++) begin
      longint t = agc_strobe_at[i];
      longint switch_at = t + agc_delay;
      longint settled = switch_at + (agc_settle > 0 ? agc_settle : 1);
      int after = -1;
      $display("  gain strobe %0d at sample %0d: code %0d to %0d, switch at %0d, settled at %0d", i,
               t, agc_strobe_from[i], agc_strobe_code[i], switch_at, settled);

      // Keep the switch and its settling off every preamble and training
      for (int f = 0; f < num_frames; f++) begin
        longint first = pvl_model_frame_b(f) - AgcPreamble;
        longint last = pvl_model_frame_b(f) + AgcTrainingEnd;
        if (switch_at < last && settled > first)
          fail($sformatf("gain strobe at sample %0d to code %0d: switch at %0d and settling to %0d overlap the short preamble or training of frame %0d (samples %0d to %0d)",
                         t, agc_strobe_code[i], switch_at, settled - 1, f, first, last - 1));
      end
      if (t < agc_enabled_at) continue;

      // Place an AGC step in the slot after the frame whose window asked for it
      for (int f = 0; f < num_frames; f++)
        if (pvl_model_frame_end(f) + 1 <= t) after = f;
      if (after < 0)
        fail($sformatf("gain strobe at sample %0d to code %0d before any frame window closed",
                       t, agc_strobe_code[i]));
      else if (t + agc_delay + agc_settle > agc_slot_end(after))
        fail($sformatf("gain strobe at sample %0d to code %0d after frame %0d: settles at %0d, past the slot end %0d (E %0d)",
                       t, agc_strobe_code[i], after, t + agc_delay + agc_settle,
                       agc_slot_end(after), pvl_model_frame_end(after) + 1));
    end

    // Apply the frame rule to each frame window at the code it was received with
    for (int f = 0; f < num_frames; f++) begin
      longint n = agc_n[f];
      longint h = agc_h[f];
      longint s = agc_s[f];
      int k = agc_code[f];
      bit down = s > AgcSatLimit || 2 * h > n;
      bit up = !down && 16 * h < n;
      int want = down ? k - 1 : up ? k + 1 : k;
      bit border;
      bit chosen = 1'b0;
      int steps = 0;
      int step_code = -1;
      longint frame_end = pvl_model_frame_end(f) + 1;
      longint next_end = f + 1 < num_frames ? pvl_model_frame_end(f + 1) + 1 : 64'h7FFF_FFFF_FFFF;
      if (want < agc_min_code) want = agc_min_code;
      if (want > agc_max_code) want = agc_max_code;
      border = (s > AgcSatLimit / 2 && s <= 2 * AgcSatLimit) ||
               (s <= AgcSatLimit && 2 * h - n < n * AgcBorder && n - 2 * h < n * AgcBorder) ||
               (s <= AgcSatLimit && 16 * h - n < n * AgcBorder && n - 16 * h < n * AgcBorder);
      $display("  frame %0d at code %0d: |4c| %.0f RMS, %0d of %0d samples high, %0d saturated, the rule asks for code %0d%s",
               f, k, n ? $sqrt(agc_square[f] / n) : 0.0, h, n, s, want,
               border ? " (at the edge of the band)" : "");
      if (n == 0) begin
        fail($sformatf("frame %0d: no sample of its window was counted", f));
        continue;
      end

      // Expect one step after the frame exactly when the rule asks for it
      for (int i = 0; i < agc_strobe_at.size(); i++) begin
        if (agc_strobe_at[i] < agc_enabled_at) continue;
        if (agc_strobe_at[i] < pvl_model_frame_b(f) - AgcPreamble) chosen = 1'b1;
        if (agc_strobe_at[i] >= frame_end && agc_strobe_at[i] < next_end) begin
          steps++;
          step_code = agc_strobe_code[i];
        end
      end
      if (steps > 1)
        fail($sformatf("%0d gain strobes after frame %0d, one step at most", steps, f));
      if (border || adc_driven <= agc_slot_end(f))
        $display("  frame %0d: the step after it is not judged, %s", f,
                 border ? "the frame lies at the edge of the band" : "its slot has not passed");
      else begin
        if (want != k && steps != 1)
          fail($sformatf("frame %0d at code %0d asks for code %0d (%0d of %0d high, %0d saturated), but %0d strobes followed it",
                         f, k, want, h, n, s, steps));
        else if (want != k && step_code != want)
          fail($sformatf("frame %0d at code %0d asks for code %0d (%0d of %0d high, %0d saturated), but the code stepped to %0d",
                         f, k, want, h, n, s, step_code));
        else if (want == k && steps != 0)
          fail($sformatf("frame %0d at code %0d lies in the AGC's band (%0d of %0d high, %0d saturated), but the code stepped to %0d after it",
                         f, k, h, n, s, step_code));
      end
      if (agc_judge_band && !border && want != k)
        fail($sformatf("frame %0d at code %0d lies outside the AGC's band: %0d of %0d samples high, %0d saturated",
                       f, k, h, n, s));
      if (chosen && agc_clipped[f] > AgcSatLimit)
        fail($sformatf("frame %0d at code %0d, which the AGC chose, has %0d clipped samples",
                       f, k, agc_clipped[f]));
    end

    $display("  %0d of %0d frames received, %0d gain strobes after AGC_EN", agc_reports, num_frames,
             agc_strobe_at.size() - (agc_start_code != 0));
    if (agc_reports < num_frames)
      fail($sformatf("%0d of %0d frames received", agc_reports, num_frames));
  endtask

  task automatic run_agc_test();
    agc_active = 1'b1;
    agc_program();
    wait_outputs();
    check_counters();
    agc_check();
  endtask
