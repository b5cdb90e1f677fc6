// Link calibration commit top-level tests

  import "DPI-C" function void pvl_model_set_cal_entry(input int entry, input int value);

  localparam int CalFrames = 6;
  localparam int CalSymbols = 3;
  localparam int CalMidFrame = 2;
  localparam int CalGapDelay = 500;
  localparam int CalMinShift = 4;
  localparam logic [31:0] ChestCalOn = 32'h0000_0102;
  localparam logic [31:0] ChestCalOff = 32'h0000_0002;

  bit cal_commit_test = 1'b0;
  longint cal_shadow_at = -1;
  longint cal_mid_at = -1;
  longint cal_clear_at = -1;
  longint cal_set_at = -1;
  longint cal_taken_seen = -1;

  // Table phase at k = 8 (p + 1), 2^16 per turn: a delay with a bend, different in each table
  function automatic int cal_table_entry(input int table_id, input int p);
    real k = 8.0 * (p + 1);
    real bend = (k / 512.0) * (k / 512.0);
    if (table_id == 0) return int'($floor(-16.0 * k + 4096.0 * bend + 0.5));
    return int'($floor(24.0 * k - 2048.0 * bend + 0.5));
  endfunction

  // Write one table to the shadow window and to the model's shadow copy
  task automatic write_cal_table(input int table_id);
    for (int p = 0; p < CalEntries; p++) begin
      apb_write(16'(`PVL_WIN_CAL_BASE + 4 * p), {16'h0, 16'(cal_table_entry(table_id, p))});
      pvl_model_set_cal_entry(p, cal_table_entry(table_id, p));
    end
    for (int p = 0; p < CalEntries; p += 9)
      apb_expect(16'(`PVL_WIN_CAL_BASE + 4 * p), {16'h0, 16'(cal_table_entry(table_id, p))});
  endtask

  // Set up the calibration scenarios, and return 0 for an unknown test
  function automatic bit calibration_test_setup();
    case (test_name)
      "top_cal_commit": begin
        num_frames = CalFrames;
        cal_commit_test = 1'b1;
        for (int f = 0; f < CalFrames; f++) pvl_model_set_frame(f, 4, 0, CalSymbols, 8704);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic calibration_test_schedule();
    if (!cal_commit_test) return;
    cal_shadow_at = pvl_model_frame_end(0) + CalGapDelay;
    cal_mid_at = pvl_model_frame_b(CalMidFrame) + `PVL_OFS_DATA0_BODY + `PVL_SYM_LEN + 512;
    cal_clear_at = pvl_model_frame_end(3) + CalGapDelay;
    cal_set_at = pvl_model_frame_end(4) + CalGapDelay;
    $display("  table B written at sample %0d, committed at %0d inside frame %0d (last sample %0d), CAL_EN cleared at %0d and set again at %0d",
             cal_shadow_at, cal_mid_at, CalMidFrame, pvl_model_frame_end(CalMidFrame),
             cal_clear_at, cal_set_at);
  endtask

  // Load table A and set CAL_EN ahead of the receiver's first commit
  task automatic calibration_program();
    if (!cal_commit_test) return;
    $display("[%0d] link calibration table A into the shadow window, CAL_EN set", cycle);
    write_cal_table(0);
    write_config(`PVL_REG_CHEST_CTRL, ChestCalOn);
  endtask

  // Commit and follow STATUS until the commit is taken and has drained
  task automatic commit_and_follow(input longint not_before, input longint not_after,
                                   input string label);
    logic [31:0] status;
    logic epoch_before;
    longint start = cycle;
    apb_read(`PVL_REG_STATUS, status);
    epoch_before = status[1];
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
    $display("[%0d] %s: commit requested at sample %0d, epoch %0d", cycle, label, adc_driven,
             epoch_before);
    cal_taken_seen = -1;
    do begin
      apb_read(`PVL_REG_STATUS, status);
      if (cal_taken_seen < 0 && status[1] != epoch_before) begin
        cal_taken_seen = adc_driven;
        $display("[%0d] %s: epoch %0d seen at sample %0d", cycle, label, status[1], adc_driven);
        if (adc_driven <= not_before)
          fail($sformatf("%s: commit taken by sample %0d, inside the frame that ends with sample %0d",
                         label, adc_driven, not_before));
      end
      if (cal_taken_seen < 0 && !status[0])
        fail($sformatf("%s: COMMIT_PENDING cleared at sample %0d without an epoch change", label,
                       adc_driven));
      if (cal_taken_seen < 0 && adc_driven > not_after) begin
        fail($sformatf("%s: commit not taken by sample %0d", label, not_after));
        return;
      end
      if (cycle - start > 30000) begin
        fail($sformatf("%s: COMMIT_PENDING still set %0d clocks after the request", label,
                       cycle - start));
        return;
      end
    end while (status[0] || cal_taken_seen < 0);
    $display("[%0d] %s: commit done at sample %0d", cycle, label, adc_driven);
  endtask

  task automatic calibration_stimulus();
    logic [31:0] status;
    if (!cal_commit_test) return;

    // Write table B to the shadow side only, in the gap after frame 0
    while (adc_driven < cal_shadow_at) @(posedge clk);
    apb_read(`PVL_REG_STATUS, status);
    $display("[%0d] table B into the shadow window at sample %0d, no commit", cycle, adc_driven);
    write_cal_table(1);
    apb_expect(`PVL_REG_STATUS, {30'h0, status[1], 1'b0}, 32'h3);

    // Commit inside the data symbols of frame 2, which must keep table A
    while (adc_driven < cal_mid_at) @(posedge clk);
    commit_and_follow(pvl_model_frame_end(CalMidFrame),
                      pvl_model_frame_b(CalMidFrame + 1) - StampOffset, "table B");

    // Clear CAL_EN in the gap after frame 3, which leaves table B committed
    while (adc_driven < cal_clear_at) @(posedge clk);
    write_config(`PVL_REG_CHEST_CTRL, ChestCalOff);
    commit_and_follow(pvl_model_frame_end(3), pvl_model_frame_b(4) - StampOffset, "CAL_EN clear");

    // Set CAL_EN again after frame 4, so that frame 5 uses table B without a new table write
    while (adc_driven < cal_set_at) @(posedge clk);
    write_config(`PVL_REG_CHEST_CTRL, ChestCalOn);
    commit_and_follow(pvl_model_frame_end(4), pvl_model_frame_b(5) - StampOffset, "CAL_EN set");
  endtask

  // The tables must move the fine offset, or the frames of two epochs cannot be told apart
  task automatic calibration_check();
    int fine[CalFrames];
    if (!cal_commit_test) return;
    for (int f = 0; f < CalFrames; f++) begin
      if (pvl_model_fixed_fine(f, fine[f]) != 0) begin
        fail($sformatf("frame %0d: the bit-exact chain gives no fine offset", f));
        return;
      end
    end
    $display("  fine offsets of the bit-exact chain: table A %0d, %0d, %0d; table B %0d; CAL_EN clear %0d; table B again %0d (1/64 sample)",
             fine[0], fine[1], fine[2], fine[3], fine[4], fine[5]);
    for (int f = 1; f <= CalMidFrame; f++)
      if (fine[f] - fine[0] >= CalMinShift || fine[0] - fine[f] >= CalMinShift)
        fail($sformatf("frame %0d: table A gives %0d/64 against %0d/64 in frame 0", f, fine[f],
                       fine[0]));
    if (fine[3] - fine[2] < CalMinShift && fine[2] - fine[3] < CalMinShift)
      fail("tables A and B give fine offsets too close to tell the epochs apart");
    if (fine[4] - fine[3] < CalMinShift && fine[3] - fine[4] < CalMinShift)
      fail("table B and no calibration give fine offsets too close to tell apart");
    if (fine[5] - fine[3] >= CalMinShift || fine[3] - fine[5] >= CalMinShift)
      fail($sformatf("frame 5: table B gives %0d/64 against %0d/64 in frame 3", fine[5], fine[3]));
  endtask
