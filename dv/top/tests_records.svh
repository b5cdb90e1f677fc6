// Frame-record top-level tests

  localparam int RecordHolder = 0;
  localparam int RecordDropped = 4;
  localparam int RecordHolderSymbols = 32;
  localparam int RecordMargin = 256;
  localparam int HeaderBodyStart = 3264;
  localparam int IrqCandDrop = 8;

  logic [63:0] record_dropped_header = '0;
  int record_header_beats = 0;

  // Set up the frame-record scenarios, and return 0 for an unknown test
  function automatic bit record_test_setup();
    int guard = `PVL_GUARD_MIN;
    case (test_name)
      "top_cand_drop_record": begin
        // Frame 0 is cut after its header body and announces 32 symbols. Frame 1 follows at
        // once and is accepted before the header of frame 0 passes. Frames 1 to 3 are cut a
        // minimum guard apart and time out behind frame 0, which is still in its symbols
        // when frame 4 is decided. Only frame 0 is then open, but its record is the one that
        // the next frame id would take.
        num_frames = 6;
        pvl_model_set_frame(0, 2, 0, RecordHolderSymbols, 8704);
        pvl_model_set_frame(1, 2, 0, 8, 0);
        for (int f = 2; f < 4; f++) pvl_model_set_frame(f, 2, 0, 8, guard);
        pvl_model_set_frame(4, 4, 0, 2, guard);
        pvl_model_set_frame(5, 4, 0, 2, 8704);
        for (int f = 0; f < 4; f++) pvl_model_set_frame_cut(f, 1);
        frame_judge_hard[RecordHolder] = 1'b0;
        for (int f = 1; f < 4; f++) begin
          pvl_model_set_frame_header_error(f, HdrTimeout);
          frame_hdr_error[f] = HdrCrcError;
          frame_llr_mode[f] = LlrNone;
        end

        // Frames 1 to 3 report in the clocks after frame 0, so one waits and two are discarded
        frame_rpt_mode[2] = RptDiscard;
        frame_rpt_mode[3] = RptDiscard;
        frame_llr_mode[RecordDropped] = LlrNone;
        frame_rpt_mode[RecordDropped] = RptNone;
        cand_drops = 1;
      end
      "top_hdr_timeout_held": begin
        // Frame 0 is cut after its header body and announces 32 symbols. Frame 1 follows at
        // once, is held behind frame 0 and times out long before frame 0 ends. Frame 2 comes
        // after frame 0 has ended and must be received whole.
        num_frames = 3;
        pvl_model_set_frame(0, 2, 0, RecordHolderSymbols, 8704);
        pvl_model_set_frame(1, 2, 0, 8, 0);
        pvl_model_set_frame(2, 4, 0, 2, 40000);
        for (int f = 0; f < 2; f++) pvl_model_set_frame_cut(f, 1);
        frame_judge_hard[RecordHolder] = 1'b0;
        pvl_model_set_frame_header_error(1, HdrTimeout);
        frame_hdr_error[1] = HdrCrcError;
        frame_llr_mode[1] = LlrNone;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Check that the model's stream reaches the state the scenario needs
  task automatic record_test_schedule();
    longint b[6];
    longint decide;
    if (test_name != "top_cand_drop_record") return;
    for (int f = 0; f < 6; f++) b[f] = pvl_model_frame_b(f);
    record_dropped_header = 64'(pvl_model_frame_header(RecordDropped));
    for (int f = 1; f < 6; f++)
      $display("  frame %0d: B %0d samples after B of frame 0", f, b[f] - b[0]);

    // Frame 1 must be decided before the header of frame 0
    decide = b[1] + DecideSamples + RecordMargin;
    if (decide >= b[0] + (AcoBuild ? 8152 : 8218))
      fail($sformatf("frame 1 is decided near B0 + %0d, after the header of frame 0", decide - b[0]));

    // Frames 2 to 4 must be decided after the frame before them timed out
    for (int f = 2; f <= RecordDropped; f++)
      if (b[f] + DecideSamples <= b[f-1] + HdrDeadline + RecordMargin)
        fail($sformatf("frame %0d is decided before frame %0d times out", f, f - 1));

    // No header deadline may lie close to the two points where the counters are read
    for (int f = 1; f < RecordDropped; f++)
      if (deadline_near(b[f] + HdrDeadline, b[RecordDropped] - StampOffset) ||
          deadline_near(b[f] + HdrDeadline, b[RecordDropped] + HeaderBodyStart))
        fail($sformatf("the deadline of frame %0d lies next to a counter read", f));

    // Frame 0 must still be in its symbols when frame 4 is decided
    if (pvl_model_frame_end(RecordHolder) <= b[RecordDropped] + DecideSamples + RecordMargin)
      fail($sformatf("frame 0 ends at B0 + %0d, before frame 4 is decided",
                     pvl_model_frame_end(RecordHolder) - b[0]));
  endtask

  function automatic bit deadline_near(input longint deadline, input longint sample);
    return deadline > sample - RecordMargin && deadline < sample + RecordMargin;
  endfunction

  // Header errors counted by a sample: frames 1 to 3 whose deadline has passed
  function automatic int timeouts_by(input longint sample);
    int count = 0;
    for (int f = 1; f < RecordDropped; f++) count += pvl_model_frame_b(f) + HdrDeadline < sample;
    return count;
  endfunction

  // Read the drop count and its interrupt before and after frame 4 is decided
  task automatic record_drop_probe();
    logic [31:0] count;
    logic [31:0] status;
    longint b = pvl_model_frame_b(RecordDropped);
    while (adc_driven < b - StampOffset) @(posedge clk);
    apb_read(`PVL_REG_CNT_CAND_DROP, count);
    apb_read(`PVL_REG_IRQ_STATUS, status);
    $display("[%0d] preamble of frame 4 at sample %0d: CNT_CAND_DROP %0d, CAND_DROP %0d", cycle,
             adc_driven, count, status[IrqCandDrop]);
    if (count != 0 || status[IrqCandDrop])
      fail($sformatf("candidate dropped before frame 4: CNT_CAND_DROP %0d, IRQ_STATUS 0x%03h",
                     count, status));
    apb_expect(`PVL_REG_CNT_FRAMES, 32'h1);
    apb_expect(`PVL_REG_CNT_HDR_ERR, 32'(timeouts_by(adc_driven)));

    // The drop comes with the decision, which lies well before the header body of frame 4
    while (adc_driven < b + HeaderBodyStart) @(posedge clk);
    apb_read(`PVL_REG_CNT_CAND_DROP, count);
    apb_read(`PVL_REG_IRQ_STATUS, status);
    $display("[%0d] header body of frame 4 at sample %0d: CNT_CAND_DROP %0d, CAND_DROP %0d", cycle,
             adc_driven, count, status[IrqCandDrop]);
    if (count != 1 || !status[IrqCandDrop])
      fail($sformatf("frame 4 decided with the record of frame 0 held: CNT_CAND_DROP %0d, IRQ_STATUS 0x%03h",
                     count, status));
    apb_expect(`PVL_REG_CNT_FRAMES, 32'h1);
    apb_expect(`PVL_REG_CNT_HDR_ERR, 32'(timeouts_by(adc_driven)));
  endtask

  // Count the header beats taken, and fail on one of the dropped frame
  task automatic record_header_beat();
    if (test_name != "top_cand_drop_record" || !m_llr_tuser[`PVL_TUSER_HEADER]) return;
    record_header_beats++;
    if (m_llr_tdata === record_dropped_header) fail("the dropped frame 4 sent its header beat");
  endtask

  task automatic record_test_stimulus();
    if (test_name == "top_cand_drop_record") record_drop_probe();
  endtask

  task automatic record_test_check();
    if (test_name != "top_cand_drop_record") return;
    $display("  %0d header beats on the LLR stream, frames 0 and 5 expected", record_header_beats);
    if (record_header_beats != 2)
      fail($sformatf("%0d header beats on the LLR stream, 2 expected", record_header_beats));
  endtask
