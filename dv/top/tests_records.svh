// Frame-record top-level tests

  localparam int RecordHolder = 0;
  localparam int RecordFirstDrop = 2;
  localparam int RecordLastDrop = 4;
  localparam int RecordHolderSymbols = 32;
  localparam int RecordMargin = 256;
  localparam int HeaderBodyStart = 3264;
  localparam int IrqCandDrop = 8;

  logic [63:0] record_dropped_headers[$];
  int record_header_beats = 0;

  // Set up the frame-record scenarios, and return 0 for an unknown test
  function automatic bit record_test_setup();
    int guard = `PVL_GUARD_MIN;
    case (test_name)
      "top_cand_drop_record": begin
        // Frame 0 is cut after its header body and announces 32 symbols. Frame 1 follows at
        // once, is accepted before the header of frame 0 passes and times out while frame 0
        // is still in its symbols. Its record has ended but waits to report behind frame 0,
        // so it is still in use, and frames 2 to 4, cut a minimum guard apart, are all decided
        // while two records are in use.
        num_frames = 6;
        pvl_model_set_frame(0, 2, 0, RecordHolderSymbols, 8704);
        pvl_model_set_frame(1, 2, 0, 8, 0);
        for (int f = 2; f < 4; f++) pvl_model_set_frame(f, 2, 0, 8, guard);
        pvl_model_set_frame(4, 4, 0, 2, guard);
        pvl_model_set_frame(5, 4, 0, 2, 8704);
        for (int f = 0; f < 4; f++) pvl_model_set_frame_cut(f, 1);
        frame_judge_hard[RecordHolder] = 1'b0;
        pvl_model_set_frame_header_error(1, HdrTimeout);
        frame_hdr_error[1] = HdrCrcError;
        frame_llr_mode[1] = LlrNone;
        for (int f = RecordFirstDrop; f <= RecordLastDrop; f++) begin
          frame_llr_mode[f] = LlrNone;
          frame_rpt_mode[f] = RptNone;
        end
        cand_drops = RecordLastDrop - RecordFirstDrop + 1;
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
    for (int f = RecordFirstDrop; f <= RecordLastDrop; f++)
      record_dropped_headers.push_back(64'(pvl_model_frame_header(f)));
    for (int f = 1; f < 6; f++)
      $display("  frame %0d: B %0d samples after B of frame 0", f, b[f] - b[0]);

    // Frame 1 must be decided before the header of frame 0
    decide = b[1] + DecideSamples + RecordMargin;
    if (decide >= b[0] + (AcoBuild ? 8152 : 8218))
      fail($sformatf("frame 1 is decided near B0 + %0d, after the header of frame 0", decide - b[0]));

    // Frames 2 to 4 must be decided after frame 1 timed out and before frame 0 ends
    for (int f = RecordFirstDrop; f <= RecordLastDrop; f++) begin
      if (b[f] + DecideSamples <= b[1] + HdrDeadline + RecordMargin)
        fail($sformatf("frame %0d is decided before frame 1 times out", f));
      if (deadline_near(b[1] + HdrDeadline, b[f] - StampOffset) ||
          deadline_near(b[1] + HdrDeadline, b[f] + HeaderBodyStart))
        fail($sformatf("the deadline of frame 1 lies next to a counter read of frame %0d", f));
    end
    if (pvl_model_frame_end(RecordHolder) <= b[RecordLastDrop] + DecideSamples + RecordMargin)
      fail($sformatf("frame 0 ends at B0 + %0d, before frame 4 is decided",
                     pvl_model_frame_end(RecordHolder) - b[0]));
  endtask

  function automatic bit deadline_near(input longint deadline, input longint sample);
    return deadline > sample - RecordMargin && deadline < sample + RecordMargin;
  endfunction

  // Header errors counted by a sample: frame 1, once its deadline has passed
  function automatic int timeouts_by(input longint sample);
    return pvl_model_frame_b(1) + HdrDeadline < sample;
  endfunction

  // Read the drop count and its interrupt around the decision of one frame
  task automatic record_drop_probe(input int frame);
    logic [31:0] count;
    logic [31:0] status;
    longint b = pvl_model_frame_b(frame);
    int earlier = frame - RecordFirstDrop;
    while (adc_driven < b - StampOffset) @(posedge clk);
    apb_read(`PVL_REG_CNT_CAND_DROP, count);
    apb_read(`PVL_REG_IRQ_STATUS, status);
    $display("[%0d] preamble of frame %0d at sample %0d: CNT_CAND_DROP %0d, CAND_DROP %0d", cycle,
             frame, adc_driven, count, status[IrqCandDrop]);
    if (count != earlier || status[IrqCandDrop] != (earlier > 0))
      fail($sformatf("preamble of frame %0d: CNT_CAND_DROP %0d, IRQ_STATUS 0x%03h, %0d drops expected",
                     frame, count, status, earlier));
    apb_expect(`PVL_REG_CNT_FRAMES, 32'h1);
    apb_expect(`PVL_REG_CNT_HDR_ERR, 32'(timeouts_by(adc_driven)));

    // The drop comes with the decision, which lies well before the header body
    while (adc_driven < b + HeaderBodyStart) @(posedge clk);
    apb_read(`PVL_REG_CNT_CAND_DROP, count);
    apb_read(`PVL_REG_IRQ_STATUS, status);
    $display("[%0d] header body of frame %0d at sample %0d: CNT_CAND_DROP %0d, CAND_DROP %0d", cycle,
             frame, adc_driven, count, status[IrqCandDrop]);
    if (count != earlier + 1 || !status[IrqCandDrop])
      fail($sformatf("frame %0d decided with two records in use: CNT_CAND_DROP %0d, IRQ_STATUS 0x%03h",
                     frame, count, status));
    apb_expect(`PVL_REG_CNT_FRAMES, 32'h1);
    apb_expect(`PVL_REG_CNT_HDR_ERR, 32'(timeouts_by(adc_driven)));
  endtask

  // Count the header beats taken, and fail on one of a dropped frame
  task automatic record_header_beat();
    if (test_name != "top_cand_drop_record" || !m_llr_tuser[`PVL_TUSER_HEADER]) return;
    record_header_beats++;
    foreach (record_dropped_headers[i])
      if (m_llr_tdata === record_dropped_headers[i])
        fail($sformatf("the dropped frame %0d sent its header beat", RecordFirstDrop + i));
  endtask

  task automatic record_test_stimulus();
    if (test_name != "top_cand_drop_record") return;
    for (int f = RecordFirstDrop; f <= RecordLastDrop; f++) record_drop_probe(f);
  endtask

  task automatic record_test_check();
    if (test_name != "top_cand_drop_record") return;
    $display("  %0d header beats on the LLR stream, frames 0 and 5 expected", record_header_beats);
    if (record_header_beats != 2)
      fail($sformatf("%0d header beats on the LLR stream, 2 expected", record_header_beats));
  endtask
