// Control stress tests under traffic

  localparam int StressNone = 0;
  localparam int StressApb = 1;
  localparam int StressCommit = 2;
  localparam int StressFlush = 3;

  localparam int StressShadowCount = 18;
  localparam int StressCounterCount = 18;
  localparam int StressGapMax = 8;
  localparam int StressIrqSettle = 3;
  localparam int StressStableIrq = 32'h0000_01CA;
  localparam int StressCommitDone = 5;
  localparam int StressPreambleMargin = 600;
  localparam int StressAcceptMargin = 1700;
  localparam int StressHeaderDecided = AcoBuild ? 8152 : 8218;
  localparam int StressEpochMargin = 64;
  localparam int StressClearMargin = 100;
  localparam int StressStallLead = 400;
  localparam int StressHoldClocks = 64;
  localparam int StressEpisodeClocks = 3 * SpecLFix;

  int stress_mode = StressNone;

  // Shadowed registers and their implemented fields
  logic [15:0] stress_shadow_addr[StressShadowCount] = '{
    `PVL_REG_ADC_OFFSET, `PVL_REG_GAIN_TIMING, `PVL_REG_AGC_CTRL, `PVL_REG_AGC_TARGET,
    `PVL_REG_AGC_LIMITS, `PVL_REG_DET_THRESH, `PVL_REG_XCORR_THRESH, `PVL_REG_LUT_CTRL,
    `PVL_REG_LUT_BIAS, `PVL_REG_FINE_REF, `PVL_REG_BACKOFF, `PVL_REG_SCO_GAINS,
    `PVL_REG_CHEST_CTRL, `PVL_REG_CLIP_LEVELS, `PVL_REG_BIAS, `PVL_REG_LLR_SCALE,
    `PVL_REG_TABLE_BANK, `PVL_REG_EQ_CTRL
  };
  logic [31:0] stress_shadow_mask[StressShadowCount] = '{
    32'h0000_0FFF, 32'h0000_FFFF, 32'h0000_3F01, 32'h0000_FFFF, 32'hFFFF_3F3F, 32'hFFFF_FFFF,
    32'h0000_FFFF, 32'h0000_0003, 32'h0000_FFFF, 32'h0000_FFFF, 32'h0000_003F, 32'hFFFF_FFFF,
    32'h0000_0107, 32'hFFFF_FFFF, 32'h0000_FFFF, 32'h0000_FFFF, 32'h0000_0001, 32'h0000_3F03
  };
  logic [31:0] stress_shadow_value[StressShadowCount];

  // Status registers read under traffic
  logic [15:0] stress_counter_addr[StressCounterCount] = '{
    `PVL_REG_CNT_FRAMES, `PVL_REG_CNT_HDR_ERR, `PVL_REG_CNT_LLR_DROP, `PVL_REG_CNT_RPT_DROP,
    `PVL_REG_CNT_FALSE, `PVL_REG_CNT_REJECT, `PVL_REG_CNT_NO_STATS, `PVL_REG_SAT_TOTAL,
    `PVL_REG_SAT_FRAME, `PVL_REG_SLIPS, `PVL_REG_INSERTS, `PVL_REG_GAIN_NOW,
    `PVL_REG_BACKGROUND, `PVL_REG_AMBIENT, `PVL_REG_SCO_RATE, `PVL_REG_FINE_OFFSET,
    `PVL_REG_STAMP_LO, `PVL_REG_CNT_CAND_DROP
  };
  logic [31:0] stress_counter_last[StressCounterCount];

  // Software view of the receiver
  logic [31:0] stress_tia[64];
  logic [31:0] stress_cal[64];
  logic [31:0] stress_lut_inactive[int];
  logic [31:0] stress_table_inactive[int];
  logic [31:0] stress_irq_enable = 32'h0;
  bit stress_epoch = 1'b0;
  bit stress_pending = 1'b0;
  bit stress_done = 1'b0;
  int stress_irq_expect = -1;
  int stress_manual_code = 0;
  int stress_scale = 32'h100;
  bit stress_lut_en = 1'b0;
  int stress_drop_frame = -1;

  // Traffic figures
  int stress_reads = 0;
  int stress_writes = 0;
  int stress_refused = 0;
  int stress_commits = 0;
  int stress_commits_skipped = 0;
  int stress_irq_clocks = 0;
  int stress_status_reads = 0;
  int stress_active_checks = 0;
  int stress_idle_checks = 0;

  // Commit plan: sample at which each commit is written and where it falls
  longint stress_commit_at[$];
  string stress_commit_place[$];
  bit stress_commit_in_frame[$];

  // Clocks of the last beats taken at the ports
  longint stress_llr_last_cycle[$];
  longint stress_rpt_last_cycle[$];

  // Set up the stress scenarios, and return 0 for another test
  function automatic bit stress_test_setup();
    case (test_name)
      "top_stress_apb": begin
        // Six frames of mixed loading through the identity LUT, one of them dropped by a
        // stall past the LLR buffer, with random ready on both streams
        int beats;
        int symbols;
        stress_mode = StressApb;
        snr_db = 40.0;
        uses_tables = 1;
        uses_lut = 1;
        aco_lut_bias = 32'h4000;
        llr_ready_pct = 75;
        rpt_ready_pct = 40;
        num_frames = 6;
        for (int f = 0; f < num_frames; f++) begin
          int modulation = $urandom_range(0, 8);
          int nsym = $urandom_range(2, 8);
          int guard = $urandom_range(0, 1) ? `PVL_GUARD_MIN : $urandom_range(`PVL_GUARD_MIN, 14000);
          if (f == 0) guard = 8704;
          pvl_model_set_frame(f, modulation, $urandom_range(0, 3), nsym, guard);
        end

        // Stall the stream from symbol 1 of frame 2 until the buffer overflows
        stress_drop_frame = 2;
        beats = ((AcoBuild ? 240 : 495) * 8 + 7) / 8;
        symbols = (`PVL_LLR_BUF_BEATS + 60 + beats - 1) / beats + 1;
        pvl_model_set_frame(stress_drop_frame, 8, 0, 1 + symbols + 3, 8704);
        llr_stall_frame = stress_drop_frame;
        llr_stall_symbol = 1;
        llr_stall_clocks = `PVL_SYM_LEN * (symbols + 1);
        frame_llr_mode[stress_drop_frame] = LlrDrop;
        frame_status_extra[stress_drop_frame] = 1 << `PVL_ST_LLR_DROP;
      end
      "top_stress_commit": begin
        stress_mode = StressCommit;
        snr_db = 40.0;
        uses_lut = 1;
        aco_lut_bias = 32'h4000;
        llr_ready_pct = 70;
        rpt_ready_pct = 40;
        num_frames = 10;
        pvl_model_set_frame(0, 4, 0, 4, 8704);
        pvl_model_set_frame(1, 4, 0, 4, 8704);
        pvl_model_set_frame(2, 6, 0, 6, 8704);
        pvl_model_set_frame(3, 4, 0, 2, `PVL_GUARD_MIN);
        pvl_model_set_frame(4, 2, 0, 2, 8704);
        pvl_model_set_frame(5, 4, 0, 3, 8704);
        pvl_model_set_frame(6, 6, 0, 3, 8704);
        pvl_model_set_frame(7, 4, 0, 2, 8704);

        // A frame whose header fails, with a commit in its data, and one after it
        pvl_model_set_frame(8, 4, 0, 6, 8704);
        pvl_model_set_frame(9, 6, 0, 2, 8704);
        frame_hdr_error[8] = HdrCrcError;
        pvl_model_set_frame_header_error(8, HdrCrcError);
        frame_llr_mode[8] = LlrNone;
      end
      "top_stress_flush": begin
        stress_mode = StressFlush;
        snr_db = 40.0;
        llr_ready_pct = 80;
        rpt_ready_pct = 50;
        num_frames = 13;
        for (int f = 0; f < num_frames; f++)
          pvl_model_set_frame(f, f % 2 ? 4 : 2 + 2 * ((f / 2) % 3), 0, f % 2 ? 8 : 3, 8704);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit stress_test_owns();
    return stress_mode != StressNone;
  endfunction

  // Record the clocks of the last beats at both ports
  always @(posedge clk) begin
    if (rst_n && stress_mode != StressNone) begin
      if (m_llr_tvalid && m_llr_tready && m_llr_tlast) stress_llr_last_cycle.push_back(cycle);
      if (m_rpt_tvalid && m_rpt_tready && m_rpt_tlast) stress_rpt_last_cycle.push_back(cycle);
    end
  end

  // irq follows the enabled status bits whenever the traffic knows them
  always @(posedge clk) begin
    if (rst_n && stress_mode != StressNone && stress_irq_expect >= 0) begin
      stress_irq_clocks++;
      if (irq !== 1'(stress_irq_expect))
        fail($sformatf("irq %0d, expected %0d with IRQ_ENABLE 0x%03h and COMMIT_DONE %0d", irq,
                       stress_irq_expect, stress_irq_enable, stress_done));
    end
  end

  // One access with its completion checked against the interface specification
  // A write refused for a pending commit may meet the clear, so acceptance is then checked
  // against STATUS read right after it
  localparam int StressRefusedIfPending = 2;
  bit stress_last_error = 1'b0;

  task automatic stress_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                               input logic [3:0] strb, input int expect_error,
                               input int expect_waits, output logic [31:0] rdata);
    bit err;
    int waits;
    logic [31:0] status;
    apb_access(write, addr, wdata, strb, rdata, err, waits);
    stress_last_error = err;
    if (write) stress_writes++;
    else stress_reads++;
    if (expect_error == StressRefusedIfPending && !err) begin
      bit unused;
      int status_waits;
      apb_access(1'b0, `PVL_REG_STATUS, 32'h0, 4'h0, status, unused, status_waits);
      if (status[0] !== 1'b0)
        fail($sformatf("write of 0x%04h accepted with STATUS 0x%08h after it", addr, status));
      else
        $display("[%0d] write of 0x%08h to 0x%04h met the clear of the commit and was accepted (STATUS 0x%08h)",
                 cycle, wdata, addr, status);
    end else if (expect_error != StressRefusedIfPending && err !== 1'(expect_error)) begin
      fail($sformatf("%s of 0x%04h (data 0x%08h, strobes %04b): PSLVERR %0d, expected %0d",
                     write ? "write" : "read", addr, wdata, strb, err, expect_error));
    end
    if (err) stress_refused++;
    if (expect_waits >= 0 && waits != expect_waits)
      fail($sformatf("%s of 0x%04h: %0d wait states, expected %0d", write ? "write" : "read", addr,
                     waits, expect_waits));
    if (!write && err && rdata !== 32'h0)
      fail($sformatf("refused read of 0x%04h returned 0x%08h", addr, rdata));
  endtask

  task automatic stress_read(input logic [15:0] addr, input int expect_waits,
                             output logic [31:0] rdata);
    stress_access(1'b0, addr, 32'h0, 4'h0, 1'b0, expect_waits, rdata);
  endtask

  task automatic stress_expect(input logic [15:0] addr, input logic [31:0] expected,
                               input logic [31:0] mask, input int expect_waits = 0);
    logic [31:0] data;
    stress_read(addr, expect_waits, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("register 0x%04h reads 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data,
                     expected, mask));
  endtask

  // Take the software view after programming, checking the fields the testbench wrote
  task automatic stress_baseline();
    logic [31:0] data;
    foreach (stress_shadow_addr[i]) begin
      stress_read(stress_shadow_addr[i], 0, data);
      stress_shadow_value[i] = data & stress_shadow_mask[i];
      if (stress_shadow_addr[i] == `PVL_REG_LLR_SCALE && data[15:0] !== 16'(llr_scale))
        fail($sformatf("LLR_SCALE reads 0x%08h after programming 0x%04h", data, llr_scale));
      if (stress_shadow_addr[i] == `PVL_REG_LUT_CTRL && data[1:0] !== (uses_lut ? 2'b11 : 2'b00))
        fail($sformatf("LUT_CTRL reads 0x%08h after programming", data));
      if (stress_shadow_addr[i] == `PVL_REG_ADC_OFFSET && data !== 32'h0000_0800)
        fail($sformatf("ADC_OFFSET reads 0x%08h after programming 0x800", data));
    end
    for (int g = 0; g < 64; g++) stress_tia[g] = 32'(pvl_model_inverse_gain_q14(g)) & 32'hFFFF;
    for (int p = 0; p < 64; p++) stress_cal[p] = 32'h0;
    foreach (stress_counter_last[i]) stress_counter_last[i] = 32'h0;
    stress_manual_code = pvl_model_frame_gain(0);
    stress_scale = llr_scale;
    stress_lut_en = uses_lut != 0;
    stress_read(`PVL_REG_STATUS, 0, data);
    stress_epoch = data[1];
    stress_pending = data[0];
    if (data[0]) fail($sformatf("STATUS 0x%08h: commit still pending after programming", data));
    stress_read(`PVL_REG_IRQ_STATUS, 0, data);
    stress_done = data[StressCommitDone];
    if (!stress_done) fail($sformatf("IRQ_STATUS 0x%08h: no COMMIT_DONE after the first commit", data));
  endtask

  // Registers with fixed values
  task automatic stress_fixed_read();
    case ($urandom_range(0, 5))
      0: stress_expect(`PVL_REG_ID, `PVL_ID_VALUE, 32'hFFFF_FFFF);
      1: stress_expect(`PVL_REG_BUILD, {16'(SpecLFix), 15'h0, 1'(AcoBuild)}, 32'hFFFF_0001);
      2: stress_expect(`PVL_REG_VERSION, 32'h0000_0100, 32'hFFFF_FFFF);
      3: stress_expect(`PVL_REG_CTRL, 32'h1, 32'h7);
      4: stress_expect(`PVL_REG_IRQ_ENABLE, stress_irq_enable, 32'h1FF);
      default: stress_status_read();
    endcase
  endtask

  // STATUS against the commit state that the traffic keeps
  task automatic stress_status_read();
    logic [31:0] data;
    stress_read(`PVL_REG_STATUS, 0, data);
    stress_status_reads++;
    if (!stress_pending && (data[0] !== 1'b0 || data[1] !== stress_epoch))
      fail($sformatf("STATUS 0x%08h with no commit outstanding, epoch %0d expected", data,
                     stress_epoch));
    stress_check_active(data);
  endtask

  // Whether frame g had taken its last LLR and report beats by clock c
  function automatic bit stress_frame_ended(input int g, input longint c);
    int llr_index = 0;
    for (int h = 0; h < g; h++) llr_index += frame_hdr_error[h] == 0;
    if (g >= stress_rpt_last_cycle.size() || stress_rpt_last_cycle[g] >= c) return 1'b0;
    if (frame_hdr_error[g] != 0) return 1'b1;
    return llr_index < stress_llr_last_cycle.size() && stress_llr_last_cycle[llr_index] < c;
  endfunction

  // FRAME_ACTIVE is set from a frame's acceptance until its last beats have left, and clear
  // once every frame begun has left and has had all its samples, away from the next preamble.
  // A frame whose header fails is only required to be active up to its decision, because its
  // report leaves after the record is freed (weakness:frame-active-failed-header). Only the
  // commit test, where every frame ends whole or with a failed header, checks it.
  task automatic stress_check_active(input logic [31:0] status);
    bit active = 1'b0;
    bit idle = 1'b1;
    int busy = -1;
    if (stress_mode != StressCommit) return;
    for (int g = 0; g < num_frames; g++) begin
      longint b = pvl_model_frame_b(g);
      if (adc_driven >= b + StressAcceptMargin && !stress_frame_ended(g, longint'(cycle) + 1) &&
          (frame_hdr_error[g] == 0 || adc_driven < b + StressHeaderDecided - StressEpochMargin)) begin
        active = 1'b1;
        busy = g;
      end
      if (adc_driven >= b - 1152 - StressPreambleMargin &&
          (!stress_frame_ended(g, longint'(cycle) - StressEpochMargin) ||
           adc_driven <= pvl_model_frame_end(g) + StressEpochMargin))
        idle = 1'b0;
    end
    stress_active_checks += active;
    stress_idle_checks += idle;
    if (active && status[2] !== 1'b1)
      fail($sformatf("STATUS 0x%08h at sample %0d: FRAME_ACTIVE clear with frame %0d in flight (%0d LLR frames and %0d reports ended, LLR valid %0d, report valid %0d)",
                     status, adc_driven, busy, stress_llr_last_cycle.size(),
                     stress_rpt_last_cycle.size(), m_llr_tvalid, m_rpt_tvalid));
    if (idle && status[2] !== 1'b0)
      fail($sformatf("STATUS 0x%08h at sample %0d: FRAME_ACTIVE set with every frame ended",
                     status, adc_driven));
  endtask

  // Counters only count up, and those of events this traffic never makes stay zero
  task automatic stress_counter_read();
    logic [31:0] data;
    int i = $urandom_range(0, StressCounterCount - 1);
    logic [15:0] addr = stress_counter_addr[i];
    stress_read(addr, 0, data);
    case (addr)
      `PVL_REG_CNT_HDR_ERR, `PVL_REG_CNT_RPT_DROP, `PVL_REG_CNT_REJECT, `PVL_REG_CNT_NO_STATS,
      `PVL_REG_CNT_CAND_DROP, `PVL_REG_SLIPS, `PVL_REG_INSERTS, `PVL_REG_SCO_RATE:
        if (data !== 32'h0) fail($sformatf("register 0x%04h reads %0d, no such event was sent", addr, data));
      `PVL_REG_CNT_FRAMES:
        if (data > 32'(num_frames)) fail($sformatf("CNT_FRAMES %0d with %0d frames sent", data, num_frames));
      `PVL_REG_CNT_LLR_DROP:
        if (data > 32'(stress_drop_frame >= 0)) fail($sformatf("CNT_LLR_DROP %0d", data));
      `PVL_REG_GAIN_NOW:
        if (data !== 32'(stress_manual_code))
          fail($sformatf("GAIN_NOW %0d, manual code %0d committed", data, stress_manual_code));
      `PVL_REG_BACKGROUND, `PVL_REG_AMBIENT, `PVL_REG_FINE_OFFSET:
        if (data[31:16] !== {16{data[15]}})
          fail($sformatf("register 0x%04h reads 0x%08h, not sign-extended", addr, data));
      default: ;
    endcase
    if (addr inside {`PVL_REG_CNT_FRAMES, `PVL_REG_CNT_LLR_DROP, `PVL_REG_CNT_FALSE,
                     `PVL_REG_SAT_TOTAL}) begin
      if (data < stress_counter_last[i])
        fail($sformatf("counter 0x%04h went down from %0d to %0d", addr, stress_counter_last[i], data));
      stress_counter_last[i] = data;
    end
  endtask

  // A shadowed register reads its shadow copy; a write lands there only, and is undone
  task automatic stress_shadow_poke();
    logic [31:0] data;
    logic [31:0] pattern = $urandom();
    int i = $urandom_range(0, StressShadowCount - 1);
    logic [15:0] addr = stress_shadow_addr[i];
    logic [31:0] mask = stress_shadow_mask[i];
    logic [31:0] expected;
    logic [3:0] strb;
    if ($urandom_range(0, 2) == 0 || stress_pending) begin
      if (stress_pending && $urandom_range(0, 1)) begin
        stress_access(1'b1, addr, pattern, 4'hF, StressRefusedIfPending, 0, data);
        if (!stress_last_error) stress_access(1'b1, addr, stress_shadow_value[i], 4'hF, 1'b0, 0, data);
      end
      stress_expect(addr, stress_shadow_value[i], mask);
      return;
    end
    strb = 4'($urandom_range(1, 15));
    for (int lane = 0; lane < 4; lane++)
      expected[8*lane+:8] = strb[lane] ? pattern[8*lane+:8] : stress_shadow_value[i][8*lane+:8];
    stress_access(1'b1, addr, pattern, strb, 1'b0, 0, data);
    stress_expect(addr, expected, mask);
    stress_access(1'b1, addr, stress_shadow_value[i], 4'hF, 1'b0, 0, data);
    stress_expect(addr, stress_shadow_value[i], mask);
  endtask

  // TIA and calibration windows: shadowed, no wait state, bits 31:16 read zero
  task automatic stress_table_window_poke();
    logic [31:0] data;
    logic [31:0] pattern = $urandom();
    bit tia = $urandom_range(0, 1);
    int entry = $urandom_range(0, 63);
    logic [15:0] addr = 16'((tia ? `PVL_WIN_TIA_BASE : `PVL_WIN_CAL_BASE) + 4 * entry);
    logic [31:0] keep = tia ? stress_tia[entry] : stress_cal[entry];
    if (stress_pending) begin
      stress_access(1'b1, addr, pattern, 4'hF, StressRefusedIfPending, 0, data);
      if (!stress_last_error) stress_access(1'b1, addr, keep, 4'hF, 1'b0, 0, data);
    end else if ($urandom_range(0, 1)) begin
      stress_access(1'b1, addr, pattern, 4'hF, 1'b0, 0, data);
      stress_expect(addr, pattern & 32'hFFFF, 32'hFFFF_FFFF);
      stress_access(1'b1, addr, keep, 4'hF, 1'b0, 0, data);
    end
    stress_expect(addr, keep, 32'hFFFF_FFFF);
  endtask

  // Inactive LUT and table banks: one wait state, whole words, entries up to 10
  task automatic stress_ram_poke();
    logic [31:0] data;
    logic [31:0] word;
    bit lut = $urandom_range(0, 1);
    int entry = lut ? $urandom_range(0, `PVL_LUT_ENTRIES - 1) : $urandom_range(0, 255);
    logic [15:0] addr = 16'((lut ? `PVL_WIN_LUT_BASE : `PVL_WIN_TABLE_BASE) + 4 * entry);
    word = $urandom();
    if (!lut) for (int e = 0; e < 8; e++) word[4*e+:4] = 4'($urandom_range(0, 10));
    case ($urandom_range(0, 3))
      0: begin
        // Refused: a partial strobe, or a table entry above 10
        logic [31:0] bad = word;
        logic [3:0] strb = 4'hF;
        if (lut || $urandom_range(0, 1)) strb = 4'($urandom_range(1, 14));
        else bad[4*$urandom_range(0, 7)+:4] = 4'($urandom_range(11, 15));
        stress_access(1'b1, addr, bad, strb, 1'b1, 1, data);
      end
      1, 2: begin
        stress_access(1'b1, addr, word, 4'hF, stress_pending ? StressRefusedIfPending : 0, 1, data);
        if (!stress_last_error) begin
          if (lut) stress_lut_inactive[entry] = word;
          else stress_table_inactive[entry] = word;
        end
      end
      default: ;
    endcase
    if (lut && stress_lut_inactive.exists(entry))
      stress_expect(addr, stress_lut_inactive[entry], 32'hFFFF_FFFF, 1);
    else if (!lut && stress_table_inactive.exists(entry))
      stress_expect(addr, stress_table_inactive[entry], 32'hFFFF_FFFF, 1);
  endtask

  // Refused accesses: unmapped, misaligned and read-only addresses
  task automatic stress_refused_access();
    logic [31:0] data;
    logic [15:0] unmapped[8] = '{16'h001C, 16'h006C, 16'h00FC, 16'h0148, 16'h0400, 16'h3FFC,
                                 16'h5000, 16'h8400};
    logic [15:0] read_only[6] = '{`PVL_REG_ID, `PVL_REG_BUILD, `PVL_REG_VERSION, `PVL_REG_STATUS,
                                  `PVL_REG_CNT_FRAMES, `PVL_REG_SAT_TOTAL};
    case ($urandom_range(0, 3))
      0: stress_access($urandom_range(0, 1), unmapped[$urandom_range(0, 7)], $urandom(), 4'hF,
                       1'b1, -1, data);
      1: stress_access($urandom_range(0, 1), 16'(4 * $urandom_range(0, 81) + $urandom_range(1, 3)),
                       $urandom(), 4'hF, 1'b1, -1, data);
      default: stress_access(1'b1, read_only[$urandom_range(0, 5)], $urandom(), 4'hF, 1'b1, 0, data);
    endcase
    stress_expect(`PVL_REG_ID, `PVL_ID_VALUE, 32'hFFFF_FFFF);
  endtask

  // Writes whose strobes leave the control and W1C bits of byte 0 alone
  task automatic stress_strobe_write();
    logic [31:0] data;
    logic [31:0] prior;
    logic [31:0] after;
    case (stress_pending ? $urandom_range(1, 3) : $urandom_range(0, 3))
      0: begin
        // SOFT_RESET and COMMIT, or ENABLE cleared, in a lane with no strobe
        stress_access(1'b1, `PVL_REG_CTRL, $urandom_range(0, 1) ? 32'h0000_0006 : 32'h0,
                      4'($urandom_range(1, 7) << 1), 1'b0, 0, data);
        stress_expect(`PVL_REG_CTRL, 32'h1, 32'h7);
        stress_status_read();
      end
      1: begin
        // ENABLE written as it is
        stress_access(1'b1, `PVL_REG_CTRL, 32'h1, 4'hF, 1'b0, 0, data);
        stress_expect(`PVL_REG_CTRL, 32'h1, 32'h7);
      end
      default: begin
        // W1C of nothing, or of every bit in lanes without a strobe for bits 7:0
        stress_read(`PVL_REG_IRQ_STATUS, 0, prior);
        if ($urandom_range(0, 1)) stress_access(1'b1, `PVL_REG_IRQ_STATUS, 32'h0, 4'hF, 1'b0, 0, data);
        else stress_access(1'b1, `PVL_REG_IRQ_STATUS, 32'h1FF, 4'($urandom_range(1, 7) << 1), 1'b0,
                           0, data);
        stress_read(`PVL_REG_IRQ_STATUS, 0, after);
        if ((prior & 32'hFF & ~after) != 0)
          fail($sformatf("IRQ_STATUS 0x%03h became 0x%03h on a write that clears none of bits 7:0",
                         prior, after));
        stress_check_irq_status(after);
      end
    endcase
  endtask

  // Bits of events the traffic never makes read zero, and COMMIT_DONE follows the commits
  task automatic stress_check_irq_status(input logic [31:0] data);
    if ((data & StressStableIrq) != 0)
      fail($sformatf("IRQ_STATUS 0x%03h: bits 0x%03h set with no such event", data,
                     data & StressStableIrq));
    if (!stress_pending && data[StressCommitDone] !== stress_done)
      fail($sformatf("IRQ_STATUS 0x%03h: COMMIT_DONE %0d expected", data, stress_done));
    if (data[31:9] !== '0) fail($sformatf("IRQ_STATUS 0x%08h: bits above 8 set", data));

    // Sticky bits of the frames, which the traffic never clears
    if (drops_seen > 0 && !data[2])
      fail($sformatf("IRQ_STATUS 0x%03h: LLR_DROP clear after the abort beat of the drop", data));
    if (!llr_stall_done && data[2])
      fail($sformatf("IRQ_STATUS 0x%03h: LLR_DROP set before the stream stalled", data));
    if (reports_seen > 0 && !data[0])
      fail($sformatf("IRQ_STATUS 0x%03h: FRAME_DONE clear after a report", data));
  endtask

  // Mask and clear COMMIT_DONE, the only status bit whose events the traffic owns
  task automatic stress_irq_step();
    logic [31:0] data;
    logic [31:0] enable;
    logic [3:0] strb;
    if (stress_pending) begin
      stress_read(`PVL_REG_IRQ_STATUS, 0, data);
      stress_check_irq_status(data);
      return;
    end
    stress_irq_expect = -1;
    if ($urandom_range(0, 2) == 0 && stress_done) begin
      stress_access(1'b1, `PVL_REG_IRQ_STATUS, 32'(1 << StressCommitDone) |
                    ($urandom() & StressStableIrq), 4'hF, 1'b0, 0, data);
      stress_done = 1'b0;
    end else begin
      // Byte lanes without a strobe keep their enables
      enable = ($urandom() & StressStableIrq) | ($urandom_range(0, 1) << StressCommitDone);
      strb = $urandom_range(0, 1) ? 4'hF : 4'($urandom_range(1, 15));
      stress_access(1'b1, `PVL_REG_IRQ_ENABLE, enable, strb, 1'b0, 0, data);
      for (int lane = 0; lane < 4; lane++)
        if (strb[lane]) stress_irq_enable[8*lane+:8] = enable[8*lane+:8];
      stress_expect(`PVL_REG_IRQ_ENABLE, stress_irq_enable, 32'h1FF);
    end
    repeat (StressIrqSettle) @(posedge clk);
    stress_irq_expect = stress_irq_enable[StressCommitDone] && stress_done;
    stress_read(`PVL_REG_IRQ_STATUS, 0, data);
    stress_check_irq_status(data);
  endtask

  // One access drawn at random from every kind the register map allows
  task automatic stress_random_access();
    int roll = $urandom_range(0, 99);
    if (roll < 15) stress_fixed_read();
    else if (roll < 30) stress_shadow_poke();
    else if (roll < 45) stress_counter_read();
    else if (roll < 55) stress_table_window_poke();
    else if (roll < 72) stress_ram_poke();
    else if (roll < 82) stress_refused_access();
    else if (roll < 92) stress_strobe_write();
    else stress_irq_step();
  endtask

  // A commit written here is taken at once or held to the end of the frame, never in a preamble
  function automatic bit stress_commit_safe(input longint sample);
    for (int f = 0; f < num_frames; f++) begin
      longint b = pvl_model_frame_b(f);
      if (sample >= b - 1152 - StressPreambleMargin && sample <= b + StressAcceptMargin) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Commit a new scale and LUT_EN, with traffic while it is pending; returns the clock of the clear
  task automatic stress_commit(input string place, input bit in_frame, output longint cleared);
    logic [31:0] data;
    logic [31:0] status;
    bit epoch_seen;
    bit taken = 1'b0;
    longint start = cycle;
    stress_scale = $urandom_range(32'h80, 32'h200);
    write_config(`PVL_REG_LLR_SCALE, 32'(stress_scale));
    foreach (stress_shadow_addr[i])
      if (stress_shadow_addr[i] == `PVL_REG_LLR_SCALE) stress_shadow_value[i] = stress_scale;
    if (uses_lut && $urandom_range(0, 2) == 0) begin
      stress_lut_en = !stress_lut_en;
      write_config(`PVL_REG_LUT_CTRL, {30'h0, 1'b1, stress_lut_en});
      foreach (stress_shadow_addr[i])
        if (stress_shadow_addr[i] == `PVL_REG_LUT_CTRL) stress_shadow_value[i] = {30'h0, 1'b1, stress_lut_en};
    end
    $display("[%0d] commit at sample %0d (%s): LLR_SCALE 0x%04h, LUT_EN %0d", cycle, adc_driven,
             place, stress_scale, stress_lut_en);
    if (stress_irq_enable[StressCommitDone] && !stress_done) stress_irq_expect = -1;
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
    stress_pending = 1'b1;
    stress_commits++;

    // Refused while pending: a second COMMIT, and one with SOFT_RESET that must not flush
    stress_access(1'b1, `PVL_REG_CTRL, $urandom_range(0, 1) ? 32'h5 : 32'h7, 4'hF, 1'b1, 0, data);
    stress_expect(`PVL_REG_CTRL, 32'h1, 32'h7);

    // Traffic until COMMIT_PENDING clears; EPOCH toggles once and never back
    do begin
      repeat ($urandom_range(1, StressGapMax)) @(posedge clk);
      if ($urandom_range(0, 1)) stress_random_access();
      stress_read(`PVL_REG_STATUS, 0, status);
      stress_status_reads++;
      epoch_seen = status[1];
      if (epoch_seen !== stress_epoch) begin
        if (taken) fail($sformatf("STATUS 0x%08h: EPOCH changed twice in one commit", status));
        taken = 1'b1;
        stress_epoch = epoch_seen;
      end

      // Once a commit written in a frame is taken, LUT window writes back to back find the
      // clear that the end of the frame's outputs brings: the first one not refused must land
      if (taken && status[0] && in_frame) begin
        logic [15:0] addr = 16'(`PVL_WIN_LUT_BASE + 4 * (1000 + stress_commits % 24));
        bit err;
        int waits;
        int attempts = 0;
        logic [31:0] word;
        do begin
          word = 32'hB000_0000 + (stress_commits << 16) + attempts;
          apb_access(1'b1, addr, word, 4'hF, data, err, waits);
          attempts++;
        end while (err && cycle - start < random_commit_limit() + 64);
        apb_access(1'b0, addr, 32'h0, 4'h0, data, err, waits);
        $display("[%0d] commit at %s: LUT window write accepted after %0d refused, reads back 0x%08h, 0x%08h written",
                 cycle, place, attempts - 1, data, word);
        if (data !== word)
          fail($sformatf("commit at %s: LUT window write of 0x%08h, completed without PSLVERR at the clear, reads back 0x%08h",
                         place, word, data));
        stress_lut_inactive[1000 + stress_commits % 24] = data;
        stress_read(`PVL_REG_STATUS, 0, status);
        if (status[0]) fail($sformatf("commit at %s: LUT window write accepted with STATUS 0x%08h",
                                      place, status));
      end
      if (cycle - start > random_commit_limit() + 64) begin
        fail($sformatf("commit at %s still pending after %0d clocks", place, cycle - start));
        break;
      end
    end while (status[0]);
    cleared = cycle;
    if (!taken) fail($sformatf("STATUS 0x%08h: COMMIT_PENDING cleared with EPOCH unchanged", status));
    stress_pending = 1'b0;
    stress_done = 1'b1;
    stress_read(`PVL_REG_IRQ_STATUS, 0, data);
    stress_check_irq_status(data);
    if (stress_irq_enable[StressCommitDone]) begin
      repeat (StressIrqSettle) @(posedge clk);
      stress_irq_expect = 1;
    end
    $display("[%0d] commit at %s cleared after %0d clocks, epoch %0d", cycle, place, cycle - start,
             stress_epoch);
  endtask

  // Draw commit samples across the frames: in data, in guards and near frame ends
  task automatic stress_plan_commits();
    for (int f = 0; f < num_frames; f++) begin
      longint b = pvl_model_frame_b(f);
      longint e = pvl_model_frame_end(f);
      longint next = f + 1 < num_frames ? pvl_model_frame_b(f + 1) - 1152 : e + 20000;
      stress_commit_at.push_back(b + StressAcceptMargin + 64 +
                                 longint'($urandom_range(0, 32'(e - b - StressAcceptMargin))));
      stress_commit_place.push_back($sformatf("frame %0d", f));
      stress_commit_in_frame.push_back(1'b1);
      stress_commit_at.push_back(e + longint'($urandom_range(0, 32'(next - e))));
      stress_commit_place.push_back($sformatf("after frame %0d", f));
      stress_commit_in_frame.push_back(1'b0);
    end
  endtask

  // Traffic beside the frames, and the planned commits where they are still safe
  task automatic stress_apb_traffic();
    longint cleared;
    int next = 0;
    while (!(llr_frames_done >= num_frames && reports_seen >= num_frames)) begin
      repeat ($urandom_range(1, StressGapMax)) @(posedge clk);
      if (next < stress_commit_at.size() && adc_driven >= stress_commit_at[next]) begin
        if (stress_commit_safe(adc_driven))
          stress_commit(stress_commit_place[next], stress_commit_in_frame[next], cleared);
        else stress_commits_skipped++;
        next++;
      end else begin
        stress_random_access();
      end
    end
  endtask

  // Writes back to back across the clear of a commit on an idle link, one kind a round:
  // LUT and table windows, a shadowed register, the TIA and calibration windows, COMMIT, and
  // the LUT and table windows at a commit that swaps their bank. The first write that is not
  // refused must take effect, in the bank that the new select leaves inactive. Afterwards
  // both banks are swapped in, so the words of the banks that were in use can be read back.
  localparam int StressClearKinds = 8;
  localparam int StressClearRounds = StressClearKinds * 16;
  string stress_clear_name[StressClearKinds] = '{
    "LUT window", "table window", "AGC_TARGET", "TIA window", "calibration window", "COMMIT",
    "LUT window after a bank swap", "table window after a bank swap"
  };

  function automatic int stress_shadow_index(input logic [15:0] addr);
    foreach (stress_shadow_addr[i]) if (stress_shadow_addr[i] == addr) return i;
    return 0;
  endfunction

  task automatic stress_clear_writes();
    int lost_entry[$];
    bit lost_lut[$];
    logic [31:0] lost_word[$];
    int lost_kinds[StressClearKinds];
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] word;
    logic [31:0] keep;
    logic [15:0] addr;
    bit err;
    int waits;
    int attempts;
    longint start;
    longint accepted;
    $display("[%0d] writes across the clear of %0d commits", cycle, StressClearRounds);
    foreach (lost_kinds[k]) lost_kinds[k] = 0;
    for (int round = 0; round < StressClearRounds; round++) begin
      int kind = round % StressClearKinds;
      int gap = (round / StressClearKinds) % 4;
      int offset = round / (4 * StressClearKinds);
      bit swap = kind >= 6;
      bit lut = kind == 0 || kind == 6;
      bit ram = kind < 2 || swap;
      int select = stress_shadow_index(lut ? `PVL_REG_LUT_CTRL : `PVL_REG_TABLE_BANK);
      int entry = kind == 0 ? 900 + round % 120 : kind == 1 ? 128 + round % 128 :
                  kind == 6 ? 600 + round % 300 : kind == 7 ? (3 * round) % 128 : kind == 3 ? 40 : 20;
      case (kind)
        0, 6: addr = 16'(`PVL_WIN_LUT_BASE + 4 * entry);
        1, 7: addr = 16'(`PVL_WIN_TABLE_BASE + 4 * entry);
        2: addr = `PVL_REG_AGC_TARGET;
        3: addr = 16'(`PVL_WIN_TIA_BASE + 4 * entry);
        4: addr = 16'(`PVL_WIN_CAL_BASE + 4 * entry);
        default: addr = `PVL_REG_CTRL;
      endcase

      // A known word before the commit
      keep = lut ? 32'hC0DE_0000 + round : ram ? 32'h1111_1111 * (round % 10) :
             kind == 2 ? 32'h0000_0800 : kind == 3 ? stress_tia[entry] : 32'h0;
      if (ram) begin
        stress_access(1'b1, addr, keep, 4'hF, 1'b0, 1, data);
        if (lut) stress_lut_inactive[entry] = keep;
        else stress_table_inactive[entry] = keep;
      end
      if (swap)
        apb_write(lut ? `PVL_REG_LUT_CTRL : `PVL_REG_TABLE_BANK,
                  stress_shadow_value[select] ^ (lut ? 32'h2 : 32'h1));
      apb_write(`PVL_REG_CTRL, 32'h0000_0005);
      stress_commits++;
      start = cycle;
      attempts = 0;
      repeat (offset) @(posedge clk);
      do begin
        repeat (gap) @(posedge clk);
        case (kind)
          0, 6: word = 32'hA000_0000 + (round << 16) + attempts;
          1, 7: word = 32'h2222_2222 * (1 + attempts % 4);
          2, 3, 4: word = 32'h0000_1000 + 16'(attempts);
          default: word = 32'h0000_0005;
        endcase
        apb_access(1'b1, addr, word, 4'hF, data, err, waits);
        attempts++;
        if (waits != (ram ? 1 : 0))
          fail($sformatf("%s write to 0x%04h: %0d wait states", stress_clear_name[kind], addr, waits));
      end while (err && cycle - start < 4 * CommitClocks);
      accepted = cycle - start;
      if (err) fail($sformatf("%s writes refused for %0d clocks after a commit on an idle link",
                              stress_clear_name[kind], cycle - start));

      // The accepted write took effect: the word reads back, or the new commit is pending
      apb_access(1'b0, kind == 5 ? `PVL_REG_STATUS : addr, 32'h0, 4'h0, data, err, waits,
                 LutHeldLimit);
      $display("[%0d] round %0d: %s write %0d accepted, completed %0d clocks after the COMMIT write (gap %0d, offset %0d), wrote 0x%08h, reads 0x%08h",
               cycle, round, stress_clear_name[kind], attempts, accepted, gap, offset, word, data);
      if (kind == 5 ? data[0] !== 1'b1 : data !== (ram ? word : word & 32'hFFFF)) begin
        fail($sformatf("%s write of 0x%08h, completed without PSLVERR %0d clocks after the COMMIT write on an idle link, was lost: reads 0x%08h",
                       stress_clear_name[kind], word, accepted, data));
        lost_kinds[kind]++;
        if (kind < 2) begin
          lost_entry.push_back(entry);
          lost_lut.push_back(kind == 0);
          lost_word.push_back(word);
        end
      end

      // Swap back: the bank that was in use must still hold its word
      if (swap) begin
        apb_write(lut ? `PVL_REG_LUT_CTRL : `PVL_REG_TABLE_BANK, stress_shadow_value[select]);
        apb_write(`PVL_REG_CTRL, 32'h0000_0005);
        wait_commit(CommitClocks + 200);
        apb_access(1'b0, addr, 32'h0, 4'h0, data, err, waits, LutHeldLimit);
        if (data !== keep)
          fail($sformatf("%s: the bank in use during the swap reads 0x%08h after a write at the clear, 0x%08h written before",
                         stress_clear_name[kind], data, keep));
      end

      // Put the view back: the bank word as read, the shadow copy restored, the commit drained
      if (kind == 0) stress_lut_inactive[entry] = data;
      if (kind == 1) stress_table_inactive[entry] = data;
      if (kind >= 2 && kind <= 4) apb_write(addr, keep);
      if (kind == 5) wait_commit(CommitClocks + 200);
      apb_read(`PVL_REG_STATUS, status);
      if (status[0]) fail($sformatf("STATUS 0x%08h after the round", status));
      stress_epoch = status[1];
    end
    foreach (lost_kinds[k])
      $display("  %s: %0d of %0d writes accepted at the clear were lost", stress_clear_name[k],
               lost_kinds[k], StressClearRounds / StressClearKinds);

    // Swap both banks and look for the lost words in the banks that were in use
    if (lost_entry.size() > 0) begin
      apb_write(`PVL_REG_LUT_CTRL, 32'h0);
      apb_write(`PVL_REG_TABLE_BANK, 32'h0);
      apb_write(`PVL_REG_CTRL, 32'h0000_0005);
      wait_commit(CommitClocks + 200);
      apb_read(`PVL_REG_STATUS, status);
      stress_epoch = status[1];
      stress_lut_en = 1'b0;
      stress_lut_inactive.delete();
      stress_table_inactive.delete();
      foreach (stress_shadow_addr[i])
        if (stress_shadow_addr[i] inside {`PVL_REG_LUT_CTRL, `PVL_REG_TABLE_BANK}) stress_shadow_value[i] = 32'h0;
      foreach (lost_entry[i]) begin
        logic [31:0] expected = 32'h0;
        addr = 16'((lost_lut[i] ? `PVL_WIN_LUT_BASE : `PVL_WIN_TABLE_BASE) + 4 * lost_entry[i]);
        if (lost_lut[i]) expected = 32'(pvl_model_lut_word(lost_entry[i]));
        else
          for (int e = 0; e < 8; e++)
            expected[4*e+:4] = 4'(pvl_model_get_table_entry(lost_entry[i] / 64, 8 * (lost_entry[i] % 64) + e));
        apb_read(addr, data);
        $display("[%0d] bank that was in use, entry %0d of the %s: 0x%08h, programmed 0x%08h, lost write 0x%08h",
                 cycle, lost_entry[i], lost_lut[i] ? "LUT" : "tables", data, expected, lost_word[i]);
        if (data !== expected)
          fail($sformatf("%s entry %0d of the bank in use changed from 0x%08h to 0x%08h by a write to the other bank",
                         lost_lut[i] ? "LUT" : "table", lost_entry[i], expected, data));
      end
    end
  endtask

  // APB scenario: program, traffic beside the frames, outputs and counters
  task automatic run_stress_apb();
    longint cleared;
    logic [31:0] data;
    adc_running <= 1'b1;
    program_receiver();
    stress_baseline();
    stress_access(1'b1, `PVL_REG_IRQ_ENABLE, 32'h0, 4'hF, 1'b0, 0, data);
    stress_irq_enable = 32'h0;
    repeat (StressIrqSettle) @(posedge clk);
    stress_irq_expect = 0;
    stress_plan_commits();
    fork
      wait_outputs();
      stress_apb_traffic();
    join
    stress_irq_expect = -1;

    // A last commit leaves COMMIT_DONE set for the counter check
    stress_irq_expect = -1;
    watchdog_limit = longint'(cycle) + StressClearRounds * (CommitClocks + 600) + 100000;
    stress_clear_writes();
    stress_commit("end of the run", 1'b0, cleared);
    stress_irq_expect = -1;
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0000_00FF);
    check_counters();
    if (deferred_frame.size() > 0 || deferred_fine_frame.size() > 0)
      fail("an aborted frame's LLRs or fine offset were never compared with the model");
    for (int i = 0; i < `PVL_LUT_ENTRIES; i += 61)
      if (stress_lut_inactive.exists(i)) stress_expect(16'(`PVL_WIN_LUT_BASE + 4 * i), stress_lut_inactive[i], 32'hFFFF_FFFF, 1);
    $display("  traffic: %0d reads, %0d writes, %0d refused, %0d commits (%0d skipped near a preamble), %0d STATUS reads, irq followed for %0d clocks",
             stress_reads, stress_writes, stress_refused, stress_commits, stress_commits_skipped,
             stress_status_reads, stress_irq_clocks);
  endtask

  // Commit phases: where each commit is written, and the sample before which it must not be taken
  localparam int PhaseTrain = 0;
  localparam int PhaseHeader = 1;
  localparam int PhaseData = 2;
  localparam int PhaseUndecided = 3;
  localparam int PhaseDraining = 4;
  localparam int PhaseGuard = 5;
  localparam int PhaseLastSymbol = 6;
  localparam int PhaseFailed = 7;
  string stress_phase_name[8] = '{
    "TRAIN2 body", "header body", "DATA 1", "after the last sample, header undecided",
    "after the header decision, outputs draining", "guard before the next preamble",
    "last data symbol", "DATA 0 of a frame whose header fails"
  };

  // Write one commit in the given phase of frame f and follow STATUS until it clears
  task automatic stress_phase_commit(input int f, input int phase, input bit toggle_lut);
    longint b = pvl_model_frame_b(f);
    longint e = pvl_model_frame_end(f);
    longint decided = b + StressHeaderDecided;
    longint at;
    longint not_before;
    longint taken_cycle;
    longint last_out = 0;
    longint bound;
    int earlier = 0;
    int earlier_llr = 0;
    logic [31:0] status;
    logic [31:0] data;
    bit old_epoch;
    bit taken = 1'b0;
    bit first = 1'b1;
    longint start;
    case (phase)
      PhaseTrain: at = b + 1800;
      PhaseHeader: at = b + 3600;
      PhaseData: at = b + 4352 + `PVL_SYM_LEN + 300;
      PhaseUndecided: at = e + (decided - e) / 2;
      PhaseDraining: at = decided + 400;
      PhaseGuard: at = pvl_model_frame_b(f + 1) - 1152 - 400;
      PhaseFailed: at = b + 4352 + 500;
      default: at = e - 300;
    endcase

    // In a frame the gap opens once the header is decided and the last sample, or with
    // SCO_EN the widened end (datapath specification, Gap and commit drain), has passed, and
    // after a failed header at once
    if (sco_enabled) e = gap_hold_end(b, pvl_model_frame_field(f, 2));
    if (phase == PhaseDraining || phase == PhaseGuard) not_before = at;
    else if (phase == PhaseFailed) not_before = decided;
    else not_before = e > decided ? e : decided;
    if (phase == PhaseUndecided && !(at > e && at < decided))
      $fatal(1, "frame %0d: no room between its last sample %0d and its header decision %0d", f, e,
             decided);
    while (adc_driven < at) begin
      @(posedge clk);
      if ($urandom_range(0, 15) == 0) stress_status_read();
    end

    // New scale, and LUT_EN toggled in some phases
    stress_scale = 32'h80 + 32'h20 * ((stress_commits * 5 + 3) % 12);
    write_config(`PVL_REG_LLR_SCALE, 32'(stress_scale));
    if (toggle_lut) begin
      stress_lut_en = !stress_lut_en;
      write_config(`PVL_REG_LUT_CTRL, {30'h0, 1'b1, stress_lut_en});
    end
    old_epoch = stress_epoch;
    $display("[%0d] commit at sample %0d in frame %0d (%s): LLR_SCALE 0x%04h, LUT_EN %0d, not to be taken before sample %0d",
             cycle, adc_driven, f, stress_phase_name[phase], stress_scale, stress_lut_en, not_before);
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
    stress_pending = 1'b1;
    stress_commits++;
    start = cycle;
    stress_expect(`PVL_REG_LLR_SCALE, 32'(stress_scale), 32'hFFFF);

    // Poll STATUS: pending at first, EPOCH old before the gap and new once it is open
    do begin
      repeat ($urandom_range(0, 3)) @(posedge clk);
      stress_read(`PVL_REG_STATUS, 0, status);
      stress_status_reads++;
      stress_check_active(status);
      if (first && status[0] !== 1'b1)
        fail($sformatf("frame %0d, %s: STATUS 0x%08h right after the commit", f,
                       stress_phase_name[phase], status));
      first = 1'b0;
      if (status[1] !== old_epoch && !taken) begin
        taken = 1'b1;
        $display("[%0d] frame %0d: EPOCH %0d at sample %0d", cycle, f, status[1], adc_driven);
      end
      if (status[1] === old_epoch && taken)
        fail($sformatf("frame %0d, %s: EPOCH went back to %0d", f, stress_phase_name[phase], old_epoch));
      if (taken && adc_driven < not_before - 8)
        fail($sformatf("frame %0d, %s: commit taken by sample %0d, before sample %0d where the gap can open",
                       f, stress_phase_name[phase], adc_driven, not_before));
      if (!taken && adc_driven > not_before + StressEpochMargin) begin
        fail($sformatf("frame %0d, %s: EPOCH unchanged at sample %0d, the gap opened at sample %0d",
                       f, stress_phase_name[phase], adc_driven, not_before));
        taken = 1'b1;
      end
      if (cycle - start > 4 * (SpecLFix + DrainClocks)) begin
        fail($sformatf("frame %0d, %s: commit pending for %0d clocks", f, stress_phase_name[phase],
                       cycle - start));
        break;
      end
    end while (status[0]);
    stress_pending = 1'b0;
    stress_epoch = status[1];
    stress_done = 1'b1;
    if (!taken) fail($sformatf("frame %0d, %s: COMMIT_PENDING cleared with EPOCH unchanged", f,
                               stress_phase_name[phase]));

    // Every frame that began before the taken sample has ended at both streams
    for (int g = 0; g < num_frames; g++)
      if (pvl_model_frame_b(g) - 1152 < not_before) begin
        earlier++;
        earlier_llr += frame_hdr_error[g] == 0;
      end
    if (stress_llr_last_cycle.size() < earlier_llr || stress_rpt_last_cycle.size() < earlier)
      fail($sformatf("frame %0d, %s: COMMIT_PENDING cleared with %0d LLR frames and %0d reports ended, %0d frames (%0d with LLRs) began before the commit",
                     f, stress_phase_name[phase], stress_llr_last_cycle.size(),
                     stress_rpt_last_cycle.size(), earlier, earlier_llr));
    if (earlier_llr > 0 && stress_llr_last_cycle.size() >= earlier_llr)
      last_out = stress_llr_last_cycle[earlier_llr - 1];
    if (earlier > 0 && stress_rpt_last_cycle.size() >= earlier && stress_rpt_last_cycle[earlier - 1] > last_out)
      last_out = stress_rpt_last_cycle[earlier - 1];
    taken_cycle = accept_cycle(not_before);
    bound = (taken_cycle + CommitClocks > last_out ? taken_cycle + CommitClocks : last_out) + StressClearMargin;
    $display("[%0d] frame %0d, %s: COMMIT_PENDING clear %0d clocks after the write, %0d after the gap, %0d after the last output of the frames before",
             cycle, f, stress_phase_name[phase], cycle - start, longint'(cycle) - taken_cycle,
             last_out > 0 ? longint'(cycle) - last_out : -1);
    if (cycle > bound)
      fail($sformatf("frame %0d, %s: COMMIT_PENDING cleared in clock %0d, bound %0d", f,
                     stress_phase_name[phase], cycle, bound));
    stress_read(`PVL_REG_IRQ_STATUS, 0, data);
    if (!data[StressCommitDone]) fail($sformatf("IRQ_STATUS 0x%03h: no COMMIT_DONE", data));
    stress_access(1'b1, `PVL_REG_IRQ_STATUS, 32'(1 << StressCommitDone), 4'hF, 1'b0, 0, data);
  endtask

  // Commit scenario: one commit in each phase, every frame decoded with its own epoch
  task automatic run_stress_commit();
    adc_running <= 1'b1;
    program_receiver();
    stress_baseline();
    fork
      wait_outputs();
      begin
        stress_phase_commit(0, PhaseTrain, 1'b0);
        stress_phase_commit(1, PhaseHeader, 1'b1);
        stress_phase_commit(2, PhaseData, 1'b0);
        stress_phase_commit(3, PhaseUndecided, 1'b0);
        stress_phase_commit(4, PhaseDraining, 1'b1);
        stress_phase_commit(5, PhaseGuard, 1'b0);
        stress_phase_commit(6, PhaseLastSymbol, 1'b1);
        stress_phase_commit(8, PhaseFailed, 1'b0);
      end
    join
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
    wait_commit(CommitClocks + 200);
    check_counters();
    $display("  %0d commits, %0d STATUS reads, FRAME_ACTIVE required set in %0d and clear in %0d",
             stress_commits, stress_status_reads, stress_active_checks, stress_idle_checks);
  endtask

  // Flush episodes: the request, and the phase of the frame at the request
  localparam int FlushSoft = 0;
  localparam int FlushDisable = 1;
  localparam int FlushSoftCommit = 2;
  localparam int FlushPendingCommit = 3;
  string stress_kind_name[4] = '{
    "soft reset", "disable", "soft reset and COMMIT in one write", "soft reset with a commit pending"
  };
  localparam int FlushTrain = 0;
  localparam int FlushHeader = 1;
  localparam int FlushUndecided = 2;
  localparam int FlushDecided = 3;
  localparam int FlushDrain = 4;
  localparam int FlushDropped = 5;
  localparam int StressDropStall = 8800;
  localparam int StressDropFlush = 4500;
  string stress_flush_name[6] = '{
    "training", "header body", "data before the header decision", "data after the header decision",
    "outputs draining after the last sample", "LLR drop with its abort beat owed"
  };
  int stress_flush_drops = 0;

  // Beats taken while the checkers stand aside
  bit stress_episode = 1'b0;
  logic [63:0] episode_llr_data[$];
  logic [15:0] episode_llr_user[$];
  logic [7:0] episode_llr_keep[$];
  bit episode_llr_last[$];
  logic [63:0] episode_rpt_data[$];
  bit episode_rpt_user[$];
  bit episode_rpt_last[$];
  int stress_flushed_decided = 0;

  always @(posedge clk) begin
    if (rst_n && stress_episode) begin
      if (m_llr_tvalid && m_llr_tready) begin
        episode_llr_data.push_back(m_llr_tdata);
        episode_llr_user.push_back(m_llr_tuser);
        episode_llr_keep.push_back(m_llr_tkeep);
        episode_llr_last.push_back(m_llr_tlast);
      end
      if (m_rpt_tvalid && m_rpt_tready) begin
        episode_rpt_data.push_back(m_rpt_tdata);
        episode_rpt_user.push_back(m_rpt_tuser[0]);
        episode_rpt_last.push_back(m_rpt_tlast);
      end
    end
  end

  // Sample offsets from B of each phase's window
  function automatic longint stress_flush_sample(input int f, input int phase);
    longint b = pvl_model_frame_b(f);
    longint e = pvl_model_frame_end(f);
    case (phase)
      FlushTrain: return b + 1800 + $urandom_range(0, 300);
      FlushHeader: return b + 3300 + $urandom_range(0, 900);
      FlushUndecided: return b + 4600 + $urandom_range(0, 2700);
      FlushDecided: return b + StressHeaderDecided + 700 + $urandom_range(0, 32'(e - b - StressHeaderDecided - 1200));
      FlushDropped: return b + StressDropStall + StressDropFlush + $urandom_range(0, 500);
      default: return e + 200 + $urandom_range(0, 2300);
    endcase
  endfunction

  // Soft reset or disable in frame f with both streams stalled, then check what leaves
  task automatic stress_flush_episode(input int f, input int phase, input int kind,
                                      input bit report_open);
    longint at = stress_flush_sample(f, phase);
    bit decided = phase == FlushDecided || phase == FlushDrain || phase == FlushDropped;
    bit dropped = phase == FlushDropped;
    longint stall_at = dropped ? pvl_model_frame_b(f) + StressDropStall : at - StressStallLead;
    bit llr_presented;
    bit rpt_presented;
    logic [63:0] llr_held;
    logic [15:0] llr_held_user;
    logic [63:0] rpt_held;
    logic [31:0] status;
    logic [31:0] data;
    int rpt_open_beats;
    int llr_taken_before;
    int llr_expected;
    int rpt_expected;
    int position;
    longint start;
    longint boundary;
    int background;
    int fine_gain;
    int ambient;
    bit disable_it = kind == FlushDisable;
    bit commits = kind == FlushSoftCommit || kind == FlushPendingCommit;
    bit old_epoch = stress_epoch;
    logic [31:0] control = kind == FlushDisable ? 32'h0 : kind == FlushSoftCommit ? 32'h7 : 32'h3;
    string label = $sformatf("%s in frame %0d (%s)", stress_kind_name[kind], f,
                             stress_flush_name[phase]);

    // Hold the report of the frame before open from one of its beats
    if (report_open && !dropped) begin
      int beat = $urandom_range(2, 100);
      while (!(rpt_frame == f - 1 && rpt_index >= beat) && adc_driven < stall_at) @(posedge clk);
      rpt_stall_until = 64'h7FFF_FFFF_FFFF_FFFF;
      $display("[%0d] %s: report stream stalled after %0d beats of report %0d", cycle, label,
               rpt_index, rpt_frame);
    end
    while (adc_driven < stall_at) @(posedge clk);

    // Stall both streams, then let the checkers stand aside with nothing in transfer. Before
    // a drop only the LLR stream stalls, long enough for the buffer to overflow, so the
    // dropped frame's report leaves before the request.
    llr_stall_left = 1 << 30;
    if (!dropped) rpt_stall_until = 64'h7FFF_FFFF_FFFF_FFFF;
    repeat (2) @(posedge clk);
    episode_llr_data.delete();
    episode_llr_user.delete();
    episode_llr_keep.delete();
    episode_llr_last.delete();
    episode_rpt_data.delete();
    episode_rpt_user.delete();
    episode_rpt_last.delete();
    ignore_streams = 1'b1;
    stress_episode = 1'b1;
    llr_taken_before = llr_frame == f ? llr_beat : 0;
    rpt_open_beats = rpt_frame == f - 1 && rpt_index > 0 ? rpt_index : 0;
    if (report_open && !dropped && rpt_open_beats == 0)
      fail($sformatf("%s: the report of frame %0d was not open at the stall", label, f - 1));
    // A new scale, committed before the request or in the same write
    if (commits) begin
      stress_access(1'b1, `PVL_REG_IRQ_STATUS, 32'(1 << StressCommitDone), 4'hF, 1'b0, 0, data);
      stress_scale = 32'h80 + 32'h30 * ((f * 7) % 8);
      write_config(`PVL_REG_LLR_SCALE, 32'(stress_scale));
    end
    if (kind == FlushPendingCommit) begin
      while (adc_driven < at - StressStallLead / 2) @(posedge clk);
      apb_write(`PVL_REG_CTRL, 32'h0000_0005);
      pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
      stress_read(`PVL_REG_STATUS, 0, status);
      if (status[0] !== 1'b1)
        fail($sformatf("%s: STATUS 0x%08h after a commit in the frame, pending expected", label, status));
    end
    if (!dropped) while (adc_driven < at) @(posedge clk);

    // The drop must have happened, with its report sent and its abort beat still owed
    if (dropped) begin
      start = cycle;
      while (!(episode_rpt_last.size() > 0 && episode_rpt_last[$]) && cycle - start < StressEpisodeClocks)
        @(posedge clk);
      if (episode_rpt_last.size() == 0 || !episode_rpt_last[$])
        fail($sformatf("%s: no whole report of the dropped frame within %0d clocks", label,
                       StressEpisodeClocks));
      repeat ($urandom_range(16, 500)) @(posedge clk);
      stress_read(`PVL_REG_IRQ_STATUS, 0, data);
      if (!data[2]) fail($sformatf("%s: IRQ_STATUS 0x%03h, no LLR drop before the request", label, data));
      rpt_stall_until = 64'h7FFF_FFFF_FFFF_FFFF;
      at = adc_driven;
    end

    // The request, with the access behind it in the next clocks
    stress_read(`PVL_REG_STATUS, 0, status);
    if (!dropped && status[2] !== 1'b1)
      fail($sformatf("%s: STATUS 0x%08h, FRAME_ACTIVE expected", label, status));
    llr_presented = m_llr_tvalid;
    llr_held = m_llr_tdata;
    llr_held_user = m_llr_tuser;
    rpt_presented = m_rpt_tvalid;
    rpt_held = m_rpt_tdata;
    $display("[%0d] %s at sample %0d (B + %0d): LLR beat presented %0d (tuser 0x%04h, %0d beats of the frame taken), report beat presented %0d (%0d beats of report %0d taken)",
             cycle, label, adc_driven, adc_driven - pvl_model_frame_b(f), llr_presented,
             llr_held_user, llr_taken_before, rpt_presented, rpt_open_beats, f - 1);
    stress_access(1'b1, `PVL_REG_CTRL, control, 4'hF, 1'b0, 0, data);
    start = cycle;
    if (kind == FlushSoftCommit) pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
    if (disable_it) pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h0);

    // The flush takes a pending or written commit at once (interface specification, Requests
    // that meet), and acts in the clock after the write, so one idle clock precedes the read
    if (commits) begin
      @(posedge clk);
      stress_read(`PVL_REG_STATUS, 0, status);
      if (status[0] !== 1'b0 || status[1] === old_epoch)
        fail($sformatf("%s: STATUS 0x%08h two clocks after the request, epoch %0d before", label,
                       status, old_epoch));
      stress_epoch = !old_epoch;
    end else begin
      stress_expect(`PVL_REG_ID, `PVL_ID_VALUE, 32'hFFFF_FFFF);
    end
    stress_expect(`PVL_REG_CTRL, disable_it ? 32'h0 : 32'h1, 32'h7);
    stress_expect(`PVL_REG_LLR_SCALE, 32'(stress_scale), 32'hFFFF);
    repeat (StressHoldClocks) @(posedge clk);
    if (llr_presented && (m_llr_tvalid !== 1'b1 || m_llr_tdata !== llr_held))
      fail($sformatf("%s: presented LLR beat withdrawn", label));
    if (rpt_presented && (m_rpt_tvalid !== 1'b1 || m_rpt_tdata !== rpt_held))
      fail($sformatf("%s: presented report beat withdrawn", label));

    // What must leave: the held beats, an abort beat for each open frame and report, and
    // the flushed frame's report
    llr_expected = (llr_presented ? 1 : 0) + (decided ? 1 : 0);
    rpt_expected = (rpt_open_beats > 0 && !dropped ? 2 : 0) + RptBeats;
    llr_stall_left = 0;
    rpt_stall_until = -1;
    while ((episode_llr_data.size() < llr_expected || episode_rpt_data.size() < rpt_expected) &&
           cycle - start < StressEpisodeClocks)
      @(posedge clk);
    repeat (256) @(posedge clk);
    $display("[%0d] %s: %0d LLR beats and %0d report beats since the stall, %0d and %0d expected",
             cycle, label, episode_llr_data.size(), episode_rpt_data.size(), llr_expected, rpt_expected);

    // LLR stream: the held beat, then the abort beat if the header beat was written
    if (episode_llr_data.size() != llr_expected)
      fail($sformatf("%s: %0d LLR beats since the stall, %0d expected", label,
                     episode_llr_data.size(), llr_expected));
    position = 0;
    if (llr_presented && episode_llr_data.size() > 0) begin
      if (episode_llr_data[0] !== llr_held) fail($sformatf("%s: first LLR beat is not the held one", label));
      if (llr_held_user[`PVL_TUSER_HEADER]) begin
        if (llr_held !== 64'(pvl_model_frame_header(f)))
          fail($sformatf("%s: held header beat 0x%016h, header sent 0x%016h", label, llr_held,
                         pvl_model_frame_header(f)));
        llr_taken_before++;
      end else if (llr_frame == f) begin
        pending_beats.push_back(llr_taken_before);
        pending_data.push_back(llr_held);
        llr_taken_before++;
      end
      position = 1;
    end
    if (decided && episode_llr_data.size() > position) begin
      if (episode_llr_data[position] !== 64'h0 || episode_llr_keep[position] !== 8'h00 ||
          episode_llr_user[position] !== 16'(1 << `PVL_TUSER_ABORT) || episode_llr_last[position] !== 1'b1)
        fail($sformatf("%s: abort beat tdata 0x%016h tkeep 0x%02h tuser 0x%04h tlast %0d", label,
                       episode_llr_data[position], episode_llr_keep[position], episode_llr_user[position],
                       episode_llr_last[position]));
      if (llr_taken_before == 0) fail($sformatf("%s: abort beat with no header beat before it", label));
    end

    // The beats of the frame taken before the abort against the model, once it has the frame
    if (llr_frame == f && pending_beats.size() > 0) begin
      deferred_frame.push_back(f);
      deferred_count.push_back(pending_beats.size());
      foreach (pending_beats[i]) begin
        deferred_beats.push_back(pending_beats[i]);
        deferred_data.push_back(pending_data[i]);
      end
    end
    pending_beats.delete();
    pending_data.delete();

    // Report stream: the held beat and an abort beat, then the flushed frame's report
    position = 0;
    if (rpt_open_beats > 0 && !dropped && episode_rpt_data.size() >= 2) begin
      if (rpt_presented && episode_rpt_data[0] !== rpt_held)
        fail($sformatf("%s: first report beat is not the held one", label));
      if (episode_rpt_data[1] !== 64'h0 || episode_rpt_user[1] !== 1'b1 || episode_rpt_last[1] !== 1'b1 ||
          episode_rpt_user[0] !== 1'b0 || episode_rpt_last[0] !== 1'b0)
        fail($sformatf("%s: open report of frame %0d ends with beats 0x%016h (abort %0d, last %0d) and 0x%016h (abort %0d, last %0d)",
                       label, f - 1, episode_rpt_data[0], episode_rpt_user[0], episode_rpt_last[0],
                       episode_rpt_data[1], episode_rpt_user[1], episode_rpt_last[1]));
      position = 2;
    end
    if (episode_rpt_data.size() != rpt_expected) begin
      fail($sformatf("%s: %0d report beats since the stall, %0d expected", label,
                     episode_rpt_data.size(), rpt_expected));
    end else begin
      logic [15:0] expected_status = dropped ? 16'(1 << `PVL_ST_LLR_DROP) | 16'h1 :
                                     16'(1 << `PVL_ST_ABORTED) | (decided ? 16'h1 : 16'h0);
      logic [63:0] beat0 = episode_rpt_data[position];
      longint got_b = longint'(episode_rpt_data[position + 2][47:16]);
      for (int j = 0; j < RptBeats; j++)
        if (episode_rpt_user[position + j] !== 1'b0 || episode_rpt_last[position + j] !== (j == RptBeats - 1))
          fail($sformatf("%s: report beat %0d abort %0d last %0d", label, j,
                         episode_rpt_user[position + j], episode_rpt_last[position + j]));
      $display("[%0d] %s: report status 0x%04h count %0d B %0d header 0x%016h", cycle, label,
               beat0[15:0], beat0[63:32], got_b, episode_rpt_data[position + 3]);
      if (beat0[15:0] !== expected_status)
        fail($sformatf("%s: report status 0x%04h, expected 0x%04h", label, beat0[15:0], expected_status));
      if (beat0[63:32] !== 32'(f + 1))
        fail($sformatf("%s: report frame count %0d, expected %0d", label, beat0[63:32], f + 1));
      if (pvl_model_fixed_frame(f, boundary, background, fine_gain, ambient) == 0 && got_b != boundary)
        fail($sformatf("%s: report B %0d, bit-exact detection gives %0d", label, got_b, boundary));
      if (episode_rpt_data[position + 1] !== adc_first_timebase + 64'(accept_cycle(got_b) - adc_first_cycle))
        fail($sformatf("%s: timestamp 0x%016h for sample %0d", label, episode_rpt_data[position + 1], got_b));
      if (decided && episode_rpt_data[position + 3] !== 64'(pvl_model_frame_header(f)))
        fail($sformatf("%s: report header 0x%016h, header sent 0x%016h", label,
                       episode_rpt_data[position + 3], pvl_model_frame_header(f)));
    end

    // Nothing in flight, registers and counters kept, COMMIT_PENDING clear
    stress_read(`PVL_REG_STATUS, 0, status);
    if (status[2:0] !== {1'b0, stress_epoch, 1'b0})
      fail($sformatf("%s: STATUS 0x%08h after the flushed frame left, epoch %0d expected", label,
                     status, stress_epoch));
    stress_expect(`PVL_REG_CNT_FRAMES, 32'(f / 2 + 1 + stress_flushed_decided + decided), 32'hFFFF_FFFF);
    stress_expect(16'(`PVL_WIN_TIA_BASE + 4 * 17), 32'(pvl_model_inverse_gain_q14(17)) & 32'hFFFF, 32'hFFFF_FFFF);
    stress_expect(`PVL_REG_LLR_SCALE, 32'(stress_scale), 32'hFFFF);
    stress_read(`PVL_REG_IRQ_STATUS, 0, data);
    if (!data[0]) fail($sformatf("%s: IRQ_STATUS 0x%03h without FRAME_DONE", label, data));
    if (commits && !data[StressCommitDone])
      fail($sformatf("%s: IRQ_STATUS 0x%03h without COMMIT_DONE", label, data));
    stress_flushed_decided += decided;
    stress_flush_drops += dropped;
    // While disabled a commit is taken at once and clears in the same clock
    if (disable_it) begin
      stress_access(1'b1, `PVL_REG_IRQ_STATUS, 32'(1 << StressCommitDone), 4'hF, 1'b0, 0, data);
      stress_scale = 32'h90 + 32'h10 * f;
      write_config(`PVL_REG_LLR_SCALE, 32'(stress_scale));
      stress_access(1'b1, `PVL_REG_CTRL, 32'h4, 4'hF, 1'b0, 0, data);
      pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h4);
      stress_read(`PVL_REG_STATUS, 0, status);
      if (status[0] !== 1'b0 || status[1] === stress_epoch)
        fail($sformatf("%s: STATUS 0x%08h right after a commit while disabled, epoch %0d before",
                       label, status, stress_epoch));
      stress_epoch = status[1];
      stress_read(`PVL_REG_IRQ_STATUS, 0, data);
      if (!data[StressCommitDone])
        fail($sformatf("%s: IRQ_STATUS 0x%03h after a commit while disabled", label, data));
      stress_expect(`PVL_REG_CTRL, 32'h0, 32'h7);
      stress_access(1'b1, `PVL_REG_CTRL, 32'h1, 4'hF, 1'b0, 0, data);
      pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h1);
      stress_expect(`PVL_REG_CTRL, 32'h1, 32'h7);
    end

    // Hand the streams back to the checkers at the next frame
    llr_frame = f + 1;
    llr_beat = 0;
    llr_frame_errors = 0;
    llr_frame_inexact = 0;
    llr_frame_bits = 0;
    llr_frames_done = f + 1;
    headers_seen = f + 1;
    rpt_frame = f + 1;
    rpt_index = 0;
    reports_seen = f + 1;
    stress_episode = 1'b0;
    ignore_streams = 1'b0;
  endtask

  // Flush scenario: clean frames between frames flushed in a random phase each
  task automatic run_stress_flush();
    int phases[$] = '{FlushTrain, FlushHeader, FlushUndecided, FlushDecided, FlushDrain,
                      FlushDropped};
    int episode = 0;
    int drops = 0;
    phases.shuffle();
    adc_running <= 1'b1;
    program_receiver();
    stress_baseline();
    for (int f = 1; f < num_frames; f += 2) begin
      frame_llr_mode[f] = LlrNone;
      frame_rpt_mode[f] = RptDiscard;
    end
    fork
      wait_outputs();
      for (int f = 1; f < num_frames; f += 2) begin
        stress_flush_episode(f, phases[episode], episode < 4 ? episode : $urandom_range(0, 3),
                             $urandom_range(0, 1));
        episode++;
      end
    join
    $display("[%0d] counters after the run", cycle);
    stress_expect(`PVL_REG_CNT_FRAMES, 32'((num_frames + 1) / 2 + stress_flushed_decided), 32'hFFFF_FFFF);
    stress_expect(`PVL_REG_CNT_HDR_ERR, 32'h0, 32'hFFFF_FFFF);
    stress_expect(`PVL_REG_CNT_LLR_DROP, 32'(stress_flush_drops), 32'hFFFF_FFFF);
    stress_expect(`PVL_REG_CNT_RPT_DROP, 32'h0, 32'hFFFF_FFFF);
    stress_expect(`PVL_REG_CNT_REJECT, 32'h0, 32'hFFFF_FFFF);
    stress_expect(`PVL_REG_CNT_NO_STATS, 32'h0, 32'hFFFF_FFFF);
    stress_expect(`PVL_REG_CNT_CAND_DROP, 32'h0, 32'hFFFF_FFFF);
    stress_expect(`PVL_REG_CTRL, 32'h1, 32'h7);
    if (deferred_frame.size() > 0) fail("a flushed frame's LLRs were never compared with the model");
  endtask

  task automatic run_stress_test();
    case (stress_mode)
      StressApb: run_stress_apb();
      StressCommit: run_stress_commit();
      StressFlush: run_stress_flush();
      default: $fatal(1, "stress test %s has no sequence", test_name);
    endcase
  endtask
