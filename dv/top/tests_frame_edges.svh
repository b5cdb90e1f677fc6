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
  localparam int ExtremeSpreadGap = 1840;
  localparam int ExtremeSpreadStep = 4;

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
      "top_frame_extremes": begin
        // One-symbol frames of every modulation code and loading table around a frame of
        // 2000 symbols, all at the minimum guard. Bursts that repeat at lag 512 end 0 and 64
        // samples before the preambles of frames 0 and 2, and 1840 to 1868 samples before
        // those of frames 6 to 13, where the burst's window runs out close to the preamble's
        // trigger.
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
    if (test_name != "top_frame_extremes") return;

    // The spread bursts must fall on both sides of the window's end, or the edge is not reached
    alarms = pvl_model_fixed_false_alarms();
    $display("  %0d of %0d bursts end their window without a pair in the bit-exact detection",
             alarms, edges_decoy_frames.size());
    if (alarms == 0 || alarms >= num_frames - ExtremeSpreadFirst)
      fail($sformatf("%0d false alarms from %0d spread bursts, so they do not straddle the window's end",
                     alarms, num_frames - ExtremeSpreadFirst));
  endtask
