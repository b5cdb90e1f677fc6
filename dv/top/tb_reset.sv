// Pamplona-VLC reset, commit and register testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

`ifndef ACO_BUILD
`define ACO_BUILD 0
`endif

module tb_reset;

  localparam int AcoBuild = `ACO_BUILD;
  localparam int LFix = `PVL_L_FIX;
  localparam int RptBeats = `PVL_RPT_BEATS;
  localparam int CommitClocks = 2100;
  localparam int WatchdogClocks = 700000;

  localparam logic [31:0] XcorrReset = AcoBuild ? 32'(`PVL_XCORR_RESET_ACO) : 32'(`PVL_XCORR_RESET_DCO);
  localparam int Mid = 2048;
  localparam int FrameSymbols = 2;
  localparam int GuardSamples = 5000;
  localparam int StreamWait = 30000;
  localparam int EarlyFlushSamples = 24;

  // Clock, reset and timebase
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_q = 1'b1;
  logic [63:0] timebase;
  longint cycle = 0;

  always #0.9375 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_q <= rst_n;
  end

  // Ports
  logic [`PVL_ADC_W-1:0] s_adc_data;
  logic s_adc_valid;
  logic [`PVL_GAIN_W-1:0] m_gain_code;
  logic m_gain_apply;
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [`PVL_APB_ADDR_W-1:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;
  logic [63:0] m_llr_tdata;
  logic [7:0] m_llr_tkeep;
  logic [`PVL_LLR_TUSER_W-1:0] m_llr_tuser;
  logic m_llr_tlast;
  logic m_llr_tvalid;
  logic m_llr_tready;
  logic [63:0] m_rpt_tdata;
  logic [`PVL_RPT_TUSER_W-1:0] m_rpt_tuser;
  logic m_rpt_tlast;
  logic m_rpt_tvalid;
  logic m_rpt_tready;
  logic irq;

  pvl_top #(
      .ACO_BUILD(AcoBuild)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_adc_data(s_adc_data),
      .s_adc_valid(s_adc_valid),
      .m_gain_code(m_gain_code),
      .m_gain_apply(m_gain_apply),
      .timebase(timebase),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_llr_tdata(m_llr_tdata),
      .m_llr_tkeep(m_llr_tkeep),
      .m_llr_tuser(m_llr_tuser),
      .m_llr_tlast(m_llr_tlast),
      .m_llr_tvalid(m_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .m_rpt_tdata(m_rpt_tdata),
      .m_rpt_tuser(m_rpt_tuser),
      .m_rpt_tlast(m_rpt_tlast),
      .m_rpt_tvalid(m_rpt_tvalid),
      .m_rpt_tready(m_rpt_tready),
      .irq(irq)
  );

  int errors = 0;

  task automatic fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  task automatic step(input string message);
    $display("[%0d] %s", cycle, message);
  endtask

  // Transmitted frame
  int frame_samples[$];
  int frame_b_offset = 0;
  logic [63:0] frame_header;
  bit frame_bits[FrameSymbols][$];
  int data_carriers = 0;

  // ADC driver, changing inputs on the falling edge so that no input races the test
  logic adc_on = 1'b0;
  logic adc_play = 1'b0;
  int adc_force = -1;
  int play_position = 0;
  int play_b_position = -1;
  logic s_adc_mark = 1'b0;
  logic [63:0] timebase_next;

  always @(negedge clk) begin
    timebase <= timebase_next;
    timebase_next <= timebase_next + 64'd1;
    s_adc_mark <= 1'b0;
    if (adc_force >= 0) begin
      s_adc_data  <= 12'(adc_force);
      s_adc_valid <= 1'b1;
    end else if (adc_on) begin
      s_adc_valid <= 1'b1;
      if (adc_play && play_position < frame_samples.size()) begin
        s_adc_data <= 12'(frame_samples[play_position]);
        s_adc_mark <= (play_position == play_b_position);
        play_position++;
      end else begin
        s_adc_data <= 12'(idle_code());
      end
    end else begin
      s_adc_valid <= 1'b0;
      s_adc_data  <= 12'($urandom());
    end
  end

  function automatic int idle_code();
    return Mid + $urandom_range(0, 4) - 2;
  endfunction

  // Raw index and timebase of accepted samples
  longint raw_index = 0;
  longint frame_b_index = -1;
  logic [63:0] frame_b_timebase;

  always @(posedge clk) begin
    if (rst_n && rst_q && s_adc_valid) begin
      if (s_adc_mark) begin
        frame_b_index = raw_index;
        frame_b_timebase = timebase;
      end
      raw_index = raw_index + 1;
    end else if (!rst_n) begin
      raw_index = 0;
    end
  end

  // Stream sinks
  int llr_ready_mode = 0;
  int rpt_ready_mode = 0;
  logic [63:0] llr_data[$];
  logic [7:0] llr_keep[$];
  logic [15:0] llr_user[$];
  logic llr_last[$];
  logic [63:0] rpt_current[$];
  logic [63:0] rpt_store[$];
  int rpt_length[$];
  bit rpt_aborted[$];
  int gain_strobes = 0;
  logic [5:0] last_gain_code = '0;

  function automatic logic ready_draw(input int mode);
    if (mode == 0) return 1'b0;
    if (mode == 1) return 1'b1;
    return 1'($urandom_range(0, 1));
  endfunction

  always @(negedge clk) begin
    m_llr_tready <= ready_draw(llr_ready_mode);
    m_rpt_tready <= ready_draw(rpt_ready_mode);
  end

  always @(posedge clk) begin
    if (rst_n && rst_q) begin
      if (m_llr_tvalid && m_llr_tready) begin
        llr_data.push_back(m_llr_tdata);
        llr_keep.push_back(m_llr_tkeep);
        llr_user.push_back(m_llr_tuser);
        llr_last.push_back(m_llr_tlast);
      end
      if (m_rpt_tvalid && m_rpt_tready) begin
        rpt_current.push_back(m_rpt_tdata);
        if (m_rpt_tlast) begin
          foreach (rpt_current[i]) rpt_store.push_back(rpt_current[i]);
          rpt_length.push_back(rpt_current.size());
          rpt_aborted.push_back(m_rpt_tuser[0]);
          rpt_current.delete();
        end
      end
      if (m_gain_apply) begin
        gain_strobes++;
        last_gain_code = m_gain_code;
      end
    end else if (!rst_n) begin
      rpt_current.delete();
    end
  end

  // Every output idle while rst_n is low and in the first clock after release. The
  // first clock of the run is skipped because it starts from a random state.
  logic run_started = 1'b0;
  logic [5:0] reset_outputs;

  // Capture LLR valid, report valid, gain strobe, irq, pready and pslverr for the message
  always @(posedge clk)
    reset_outputs <= {
      m_llr_tvalid, m_rpt_tvalid, m_gain_apply, irq, s_apb_pready, s_apb_pslverr
    };

  always @(posedge clk) run_started <= 1'b1;

  a_idle_in_reset :
  assert property (@(posedge clk) (!rst_n && run_started) || !rst_q |->
                   m_llr_tvalid === 1'b0 && m_rpt_tvalid === 1'b0 && m_gain_apply === 1'b0 &&
                   irq === 1'b0 && s_apb_pready === 1'b0 && s_apb_pslverr === 1'b0)
  else fail($sformatf("output active in reset or in the clock after it: %b", reset_outputs));

  a_no_completion_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_apb_pready !== 1'b1)
  else fail("APB access completed in a clock with rst_n low");

  // A presented beat is held until taken, also through a soft reset
  a_llr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid &&
                   $stable(
      {m_llr_tdata, m_llr_tkeep, m_llr_tuser, m_llr_tlast}
  ))
  else fail("LLR beat withdrawn or changed while stalled");

  a_rpt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_rpt_tvalid && !m_rpt_tready |=> m_rpt_tvalid &&
                   $stable(
      {m_rpt_tdata, m_rpt_tuser, m_rpt_tlast}
  ))
  else fail("report beat withdrawn or changed while stalled");

  a_gain_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_gain_apply |=> !m_gain_apply)
  else fail("gain strobe longer than one clock");

  a_gain_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !m_gain_apply |=> $stable(
      m_gain_code
  ) || m_gain_apply)
  else fail("gain code changed without a strobe");

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_llr_tvalid, m_rpt_tvalid, m_gain_apply, irq, s_apb_pready}
  ))
  else fail("control output unknown out of reset");

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogClocks) $fatal(1, "watchdog: still running after %0d clocks", cycle);
  end

  // APB master, one access after the other with no idle clock between them. Every
  // APB input is assigned at most once a clock, because Verilator keeps the first of
  // two nonblocking assignments made in one time step by a suspended process. A
  // finished access therefore leaves the bus as it is, and the next access or the
  // next clocks() call returns it to idle in the clock the access completed in.
  bit apb_idle_due = 1'b0;
  realtime apb_done_time;

  task automatic apb_done();
    apb_idle_due  = 1'b1;
    apb_done_time = $realtime;
  endtask

  task automatic apb_idle();
    if (apb_idle_due) begin
      s_apb_psel <= 1'b0;
      s_apb_penable <= 1'b0;
      s_apb_pwrite <= 1'b0;
      apb_idle_due = 1'b0;
    end
  endtask

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            output int waits);
    int limit;
    apb_idle_due = 1'b0;
    s_apb_psel <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= write;
    s_apb_paddr <= addr;
    s_apb_pwdata <= wdata;
    s_apb_pstrb <= write ? strb : 4'h0;
    s_apb_pprot <= 3'($urandom_range(0, 7));
    @(posedge clk);
    s_apb_penable <= 1'b1;
    waits = 0;
    // A LUT window access waits while the old epoch's samples read its bank
    limit = (addr[15:12] == 4'h4) ? CommitClocks + 16 : 100;
    @(posedge clk);
    while (s_apb_pready !== 1'b1) begin
      waits++;
      if (waits > limit) begin
        fail($sformatf("APB access to 0x%04h: no pready in %0d clocks", addr, limit));
        break;
      end
      @(posedge clk);
    end
    rdata = s_apb_prdata;
    err   = s_apb_pslverr;
    apb_done();
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb_access(1'b1, addr, data, strb, rdata, err, waits);
    if (err) fail($sformatf("write of 0x%08h to 0x%04h got PSLVERR", data, addr));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    int waits;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, err, waits);
    if (err) fail($sformatf("read of 0x%04h got PSLVERR", addr));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hFFFF_FFFF, input string what = "");
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "%s0x%04h reads 0x%08h, expected 0x%08h (mask 0x%08h)", what, addr, data, expected, mask
           ));
  endtask

  task automatic expect_error(input bit write, input logic [15:0] addr,
                              input logic [31:0] data = 32'hA5A5_5A5A,
                              input logic [3:0] strb = 4'hF, input string what = "");
    logic [31:0] rdata;
    bit err;
    int waits;
    apb_access(write, addr, data, strb, rdata, err, waits);
    if (!err)
      fail($sformatf("%s%s of 0x%04h: PSLVERR expected", what, write ? "write" : "read", addr));
    if (!write && rdata !== 32'h0)
      fail($sformatf("%sread of 0x%04h with PSLVERR returned 0x%08h", what, addr, rdata));
  endtask

  task automatic expect_waits(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input int expected, input string what);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb_access(write, addr, data, 4'hF, rdata, err, waits);
    if (err) fail($sformatf("%s: PSLVERR", what));
    if (waits != expected)
      fail($sformatf("%s: %0d wait states, expected %0d", what, waits, expected));
  endtask

  task automatic clocks(input int count);
    repeat (count) begin
      apb_idle();
      @(posedge clk);
    end
  endtask

  // Register map
  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
    logic [31:0] mask;
  } reg_entry_t;

  reg_entry_t status_regs[$];
  reg_entry_t shadow_regs[$];

  task automatic fill_register_map();
    status_regs = '{
        '{`PVL_REG_ID, `PVL_ID_VALUE, 32'hFFFF_FFFF},
        '{`PVL_REG_BUILD, {16'(LFix), 15'h0, 1'(AcoBuild)}, 32'hFFFF_0001},
        '{`PVL_REG_VERSION, 32'h0000_0100, 32'hFFFF_FFFF},
        '{`PVL_REG_CTRL, 32'h0, 32'h7},
        '{`PVL_REG_STATUS, 32'h0, 32'h7},
        '{`PVL_REG_IRQ_STATUS, 32'h0, 32'h1FF},
        '{`PVL_REG_IRQ_ENABLE, 32'h0, 32'h1FF},
        '{`PVL_REG_CNT_FRAMES, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_CNT_HDR_ERR, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_CNT_LLR_DROP, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_CNT_RPT_DROP, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_CNT_FALSE, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_CNT_REJECT, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_CNT_NO_STATS, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_SAT_TOTAL, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_SAT_FRAME, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_SLIPS, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_INSERTS, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_GAIN_NOW, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_BACKGROUND, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_AMBIENT, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_SCO_RATE, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_FINE_OFFSET, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_STAMP_LO, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_STAMP_HI, 32'h0, 32'hFFFF_FFFF},
        '{`PVL_REG_CNT_CAND_DROP, 32'h0, 32'hFFFF_FFFF}
    };
    shadow_regs = '{
        '{`PVL_REG_ADC_OFFSET, 32'h0, 32'h0000_0FFF},
        '{`PVL_REG_GAIN_TIMING, 32'h0000_2010, 32'h0000_FFFF},
        '{`PVL_REG_AGC_CTRL, 32'h0, 32'h0000_3F01},
        '{`PVL_REG_AGC_TARGET, 32'h0000_0800, 32'h0000_FFFF},
        '{`PVL_REG_AGC_LIMITS, 32'h0010_3F00, 32'hFFFF_3F3F},
        '{`PVL_REG_DET_THRESH, 32'h4000_8000, 32'hFFFF_FFFF},
        '{`PVL_REG_XCORR_THRESH, XcorrReset, 32'h0000_FFFF},
        '{`PVL_REG_LUT_CTRL, 32'h0, 32'h0000_0003},
        '{`PVL_REG_LUT_BIAS, 32'h0000_8000, 32'h0000_FFFF},
        '{`PVL_REG_FINE_REF, 32'h0000_0800, 32'h0000_FFFF},
        '{`PVL_REG_BACKOFF, 32'h0000_0008, 32'h0000_003F},
        '{`PVL_REG_SCO_GAINS, 32'h0040_0400, 32'hFFFF_FFFF},
        '{`PVL_REG_CHEST_CTRL, 32'h0000_0002, 32'h0000_0107},
        '{`PVL_REG_CLIP_LEVELS, 32'h7FFF_8000, 32'hFFFF_FFFF},
        '{`PVL_REG_BIAS, 32'h0, 32'h0000_FFFF},
        '{`PVL_REG_LLR_SCALE, 32'h0000_0100, 32'h0000_FFFF},
        '{`PVL_REG_TABLE_BANK, 32'h0, 32'h0000_0001},
        '{`PVL_REG_EQ_CTRL, 32'h0000_2002, 32'h0000_3F03}
    };
  endtask

  task automatic check_reset_values(input string when);
    step($sformatf("reset values of every register (%s)", when));
    foreach (status_regs[i]) begin
      if (status_regs[i].addr == `PVL_REG_SAT_TOTAL) continue;
      expect_reg(status_regs[i].addr, status_regs[i].value, status_regs[i].mask, {when, ": "});
    end
    foreach (shadow_regs[i])
      expect_reg(shadow_regs[i].addr, shadow_regs[i].value, shadow_regs[i].mask, {when, ": "});
    for (int g = 0; g < `PVL_TIA_ENTRIES; g++)
      expect_reg(16'(`PVL_WIN_TIA_BASE + 4 * g), 32'h0000_4000, 32'h0000_FFFF, {when, ": TIA "});
    for (int p = 0; p < `PVL_CAL_ENTRIES; p++)
      expect_reg(16'(`PVL_WIN_CAL_BASE + 4 * p), 32'h0, 32'h0000_FFFF, {when, ": calibration "});
    if (m_gain_code !== 6'd0) fail($sformatf("%s: gain code %0d after reset", when, m_gain_code));
  endtask

  // Reset with saturated samples on the ADC up to the first clock after release. Only
  // the sample of the second clock is accepted, so SAT_TOTAL must read exactly one.
  task automatic pulse_reset(input string label, input int length, input int held_access,
                             output int completion_clock);
    logic [31:0] rdata;
    int edge_count;
    step($sformatf("%s: rst_n low for %0d clocks", label, length));

    // Put the access in its setup phase, then assert rst_n with the access phase
    if (held_access != 0) begin
      apb_idle_due = 1'b0;
      s_apb_psel <= 1'b1;
      s_apb_penable <= 1'b0;
      s_apb_pwrite <= (held_access == 2);
      s_apb_paddr <= (held_access == 2) ? `PVL_REG_AGC_TARGET : `PVL_REG_ID;
      s_apb_pwdata <= 32'h0000_1357;
      s_apb_pstrb <= (held_access == 2) ? 4'hF : 4'h0;
      @(posedge clk);
      s_apb_penable <= 1'b1;
    end
    adc_force = 4095;
    rst_n <= 1'b0;
    clocks(length);
    rst_n <= 1'b1;
    completion_clock = -1;
    edge_count = -1;

    // Edge R: rst_n first sampled high
    @(posedge clk);
    edge_count = 0;
    adc_force  = 0;
    if (held_access != 0 && s_apb_pready === 1'b1) completion_clock = 0;

    // Edge R + 1: first accepted sample (code 0) and first completion
    @(posedge clk);
    edge_count = 1;
    adc_force  = -1;
    if (held_access != 0 && completion_clock < 0) begin
      while (s_apb_pready !== 1'b1 && edge_count < 20) begin
        @(posedge clk);
        edge_count++;
      end
      completion_clock = edge_count;
      rdata = s_apb_prdata;
      if (s_apb_pslverr) fail($sformatf("%s: held access got PSLVERR", label));
      if (held_access == 1 && rdata !== `PVL_ID_VALUE)
        fail($sformatf("%s: held ID read returned 0x%08h", label, rdata));
    end
    apb_done();
    if (held_access != 0) begin
      $display("[%0d] %s: held APB access completed %0d clocks after the release edge", cycle,
               label, completion_clock);
      if (completion_clock != 1)
        fail($sformatf(
             "%s: held APB access completed in clock %0d after release, expected 1",
             label,
             completion_clock
             ));
    end
  endtask

  task automatic check_first_sample(input string label);
    clocks(4);
    expect_reg(`PVL_REG_SAT_TOTAL, 32'd1, 32'hFFFF_FFFF, {
               label, ": saturated samples counted from reset to the second clock, "});
  endtask

  // Commit helpers
  task automatic read_status(output logic [31:0] status);
    apb_read(`PVL_REG_STATUS, status);
  endtask

  task automatic wait_commit_clear(input string label, input longint start, input int limit);
    logic [31:0] status;
    do begin
      read_status(status);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: COMMIT_PENDING still set %0d clocks after the commit", label, cycle - start));
        return;
      end
    end while (status[0]);
    $display("[%0d] %s: COMMIT_PENDING cleared %0d clocks after the commit", cycle, label,
             cycle - start);
  endtask

  // The flush takes the commit in the clock after the CTRL write, so one idle clock
  // before the read leaves room for the registered read data
  task automatic check_flush_commit(input string label, input logic [31:0] prior);
    logic [31:0] status;
    longint start = cycle;
    clocks(1);
    read_status(status);
    if (status[0] !== 1'b0 || status[1] === prior[1]) begin
      fail($sformatf(
           "%s: STATUS 0x%08h two clocks after the flush, before 0x%08h", label, status, prior));
      while (status[0] === 1'b1 && cycle - start < CommitClocks + 100) read_status(status);
      $display("[%0d] %s: COMMIT_PENDING cleared %0d clocks after the write", cycle, label,
               cycle - start);
    end
  endtask

  // Frame construction
  real cos_table[1024];
  real spectrum [ 512];

  function automatic bit pn_bit(input int seed, input int position);
    logic [8:0] state = 9'(seed);
    for (int i = 0; i < position; i++) state = {state[7:0], state[8] ^ state[4]};
    return state[8];
  endfunction

  function automatic bit is_active(input int k);
    return k >= 1 && k <= 511 && (AcoBuild == 0 || k % 2 == 1);
  endfunction

  function automatic bit is_pilot(input int k);
    return k >= 17 && (k - 17) % 32 == 0;
  endfunction

  function automatic logic [15:0] crc16(input logic [47:0] bits);
    logic [15:0] crc = 16'hFFFF;
    for (int i = 47; i >= 0; i--) begin
      logic feedback = crc[15] ^ bits[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  // Append one symbol of the spectrum with a cyclic prefix of the given length
  task automatic append_symbol(input int prefix, input real scale);
    real body[1024];
    int sample;
    int nonzero[$];
    for (int k = 1; k < 512; k++) if (spectrum[k] != 0.0) nonzero.push_back(k);
    for (int t = 0; t < 1024; t++) begin
      real sum = 0.0;
      foreach (nonzero[i]) sum += spectrum[nonzero[i]] * cos_table[(nonzero[i]*t)%1024];
      body[t] = 2.0 * scale * sum;
      if (AcoBuild != 0 && body[t] < 0.0) body[t] = 0.0;
    end
    for (int t = -prefix; t < 1024; t++) begin
      sample = Mid + int'(body[((t%1024)+1024)%1024]) + $urandom_range(0, 4) - 2;
      if (sample < 1) sample = 1;
      if (sample > 4094) sample = 4094;
      frame_samples.push_back(sample);
    end
  endtask

  task automatic build_frame();
    int j;
    int copies = AcoBuild ? `PVL_HDR_COPIES_ACO : `PVL_HDR_COPIES_DCO;
    real scale = 15.6;
    logic [47:0] fields;
    step("building a test frame from the frame format");
    for (int t = 0; t < 1024; t++) cos_table[t] = $cos(2.0 * 3.14159265358979 * t / 1024.0);
    frame_samples.delete();
    for (int i = 0; i < GuardSamples; i++) frame_samples.push_back(idle_code());

    // Short preamble
    foreach (spectrum[k]) spectrum[k] = 0.0;
    for (int m = 0; m < 128; m++) spectrum[4*m+2] = pn_bit(9'h1FF, m) ? -1.0 : 1.0;
    append_symbol(`PVL_CP_LEN, scale);

    // Two training symbols
    foreach (spectrum[k]) spectrum[k] = 0.0;
    j = 0;
    for (int k = 1; k < 512; k++) begin
      if (is_active(k)) begin
        spectrum[k] = pn_bit(9'h0B5, j) ? -1.0 : 1.0;
        j++;
      end
    end
    frame_b_offset = frame_samples.size() + `PVL_CP_LEN;
    append_symbol(`PVL_CP_LEN, scale);
    append_symbol(`PVL_CP_LEN, scale);

    // Header: VER 1, MOD 1, TABLE 0, NSYM, SEQ
    fields = {4'd1, 4'd1, 2'd0, 11'(FrameSymbols), 16'h2C5A, 11'd0};
    frame_header = {fields, crc16(fields)};
    foreach (spectrum[k]) spectrum[k] = 0.0;
    j = 0;
    for (int k = 1; k < 512; k++) begin
      if (!is_active(k)) continue;
      if (is_pilot(k)) begin
        spectrum[k] = pn_bit(9'h155, ((k - 17) / 32) % 511) ? -1.0 : 1.0;
      end else begin
        if (j < 64 * copies)
          spectrum[k] = (frame_header[63-(j%64)] ^ pn_bit(`PVL_HDR_SCRAMBLE_SEED, j)) ? -1.0 : 1.0;
        j++;
      end
    end
    data_carriers = j;
    append_symbol(`PVL_HDR_EXT_LEN, scale);

    // Data symbols with one bit on every data subcarrier
    for (int n = 0; n < FrameSymbols; n++) begin
      foreach (spectrum[k]) spectrum[k] = 0.0;
      frame_bits[n].delete();
      for (int k = 1; k < 512; k++) begin
        if (!is_active(k)) continue;
        if (is_pilot(k)) begin
          spectrum[k] = pn_bit(9'h155, (16 * (n + 1) + (k - 17) / 32) % 511) ? -1.0 : 1.0;
        end else begin
          bit data = 1'($urandom_range(0, 1));
          frame_bits[n].push_back(data);
          spectrum[k] = data ? 1.0 : -1.0;
        end
      end
      append_symbol(`PVL_CP_LEN, scale);
    end
    for (int i = 0; i < GuardSamples; i++) frame_samples.push_back(idle_code());
    $display("[%0d] frame: %0d samples, B at %0d, header 0x%016h, %0d data subcarriers", cycle,
             frame_samples.size(), frame_b_offset, frame_header, data_carriers);
  endtask

  // Start the frame on the ADC from its first guard sample
  task automatic start_frame();
    play_position = 0;
    play_b_position = frame_b_offset;
    frame_b_index = -1;
    adc_play = 1'b1;
  endtask

  task automatic wait_frame_played();
    while (play_position < frame_samples.size()) clocks(1);
    adc_play = 1'b0;
  endtask

  task automatic wait_status_bit(input int bit_index, input logic value, input int limit,
                                 input string what, output bit seen);
    logic [31:0] status;
    longint start = cycle;
    seen = 1'b0;
    while (cycle - start < limit) begin
      read_status(status);
      if (status[bit_index] === value) begin
        seen = 1'b1;
        return;
      end
      clocks(16);
    end
    fail($sformatf("%s: STATUS bit %0d not %0d within %0d clocks", what, bit_index, value, limit));
  endtask

  task automatic wait_llr_header(input string label, output bit seen);
    longint start = cycle;
    seen = 1'b0;
    while (cycle - start < StreamWait) begin
      clocks(1);
      if (m_llr_tvalid === 1'b1 && m_llr_tuser[`PVL_TUSER_HEADER]) begin
        seen = 1'b1;
        $display("[%0d] %s: header beat presented", cycle, label);
        return;
      end
    end
    fail($sformatf("%s: no LLR header beat within %0d clocks", label, StreamWait));
  endtask

  task automatic wait_reports(input int count, input string label);
    longint start = cycle;
    while (rpt_length.size() < count && cycle - start < StreamWait) clocks(1);
    if (rpt_length.size() < count)
      fail($sformatf(
           "%s: %0d reports after %0d clocks, expected %0d",
           label,
           rpt_length.size(),
           StreamWait,
           count
           ));
  endtask

  task automatic clear_sinks();
    llr_data.delete();
    llr_keep.delete();
    llr_user.delete();
    llr_last.delete();
    rpt_store.delete();
    rpt_length.delete();
    rpt_aborted.delete();
  endtask

  // Check the LLR stream of one whole frame against the bits that were sent
  task automatic check_llr_frame(input string label);
    int beats = (data_carriers + 7) / 8;
    int expected = 1 + FrameSymbols * beats;
    int index = 1;
    int bit_errors = 0;
    if (llr_data.size() != expected) begin
      fail($sformatf("%s: %0d LLR beats, expected %0d", label, llr_data.size(), expected));
      return;
    end
    if (!llr_user[0][`PVL_TUSER_HEADER] || llr_data[0] !== frame_header || llr_keep[0] !== 8'hFF)
      fail($sformatf(
           "%s: header beat 0x%016h tuser 0x%04h keep 0x%02h",
           label,
           llr_data[0],
           llr_user[0],
           llr_keep[0]
           ));
    for (int n = 0; n < FrameSymbols; n++) begin
      for (int b = 0; b < beats; b++) begin
        logic [15:0] user = '0;
        int lanes = (b == beats - 1) ? data_carriers - 8 * b : 8;
        user[`PVL_TUSER_SOS] = (b == 0);
        user[`PVL_TUSER_EOS] = (b == beats - 1);
        user[`PVL_TUSER_SYMBOL] = 11'(n);
        if (llr_user[index] !== user || llr_keep[index] !== 8'((1 << lanes) - 1) ||
            llr_last[index] !== (n == FrameSymbols - 1 && b == beats - 1))
          fail($sformatf(
               "%s: symbol %0d beat %0d tuser 0x%04h keep 0x%02h last %0d",
               label,
               n,
               b,
               llr_user[index],
               llr_keep[index],
               llr_last[index]
               ));
        for (int lane = 0; lane < lanes; lane++) begin
          logic signed [7:0] llr = llr_data[index][8*lane+:8];
          if (llr == -8'sd128) fail($sformatf("%s: LLR -128", label));
          if ((llr <= 0) != frame_bits[n][8*b+lane]) bit_errors++;
        end
        index++;
      end
    end
    $display("[%0d] %s: %0d LLR beats, %0d hard-decision errors in %0d bits", cycle, label,
             llr_data.size(), bit_errors, FrameSymbols * data_carriers);
    if (bit_errors > 0)
      fail($sformatf("%s: %0d hard-decision errors without noise", label, bit_errors));
  endtask

  // Check report r: status, frame count, boundary, timestamp and header
  task automatic check_report(input int r, input logic [15:0] status, input int count,
                              input string label);
    int offset = 0;
    longint boundary;
    real miss;
    for (int i = 0; i < r; i++) offset += rpt_length[i];
    if (rpt_length[r] != RptBeats || rpt_aborted[r]) begin
      fail($sformatf("%s: report of %0d beats, abort %0d", label, rpt_length[r], rpt_aborted[r]));
      return;
    end
    boundary = longint'(rpt_store[offset+2][47:16]);
    $display("[%0d] %s: report status 0x%04h count %0d B %0d fine %0d/64 header 0x%016h", cycle,
             label, rpt_store[offset][15:0], rpt_store[offset][63:32], boundary,
             $signed(rpt_store[offset+2][15:0]), rpt_store[offset+3]);
    if (rpt_store[offset][15:0] !== status)
      fail($sformatf(
           "%s: report status 0x%04h, expected 0x%04h", label, rpt_store[offset][15:0], status));
    if (rpt_store[offset][63:32] !== 32'(count))
      fail($sformatf(
           "%s: report frame count %0d, expected %0d", label, rpt_store[offset][63:32], count));
    miss = real'(boundary) + real'($signed(rpt_store[offset+2][15:0])) / 64.0 -
        real'(frame_b_index);
    if (miss > 0.125 || miss < -0.125)
      fail($sformatf(
           "%s: frame start %0d and %0d/64, the frame's B is %0d",
           label,
           boundary,
           $signed(
               rpt_store[offset+2][15:0]
           ),
           frame_b_index
           ));
    if (rpt_store[offset+1] !== frame_b_timebase + 64'(boundary - frame_b_index))
      fail($sformatf(
           "%s: timestamp 0x%016h, expected 0x%016h",
           label,
           rpt_store[offset+1],
           frame_b_timebase + 64'(boundary - frame_b_index)
           ));
    if (status[`PVL_ST_HDR_OK] && rpt_store[offset+3] !== frame_header)
      fail($sformatf("%s: report header 0x%016h", label, rpt_store[offset+3]));
  endtask

  // Program the receiver for the test frames and enable it
  task automatic enable_receiver(input string label);
    logic [31:0] status;
    logic [31:0] control;
    step($sformatf("%s: enabling the receiver", label));
    apb_read(`PVL_REG_CTRL, control);
    apb_write(`PVL_REG_EQ_CTRL, 32'h0);
    apb_write(`PVL_REG_XCORR_THRESH, XcorrReset);
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    if (control[0]) begin
      wait_commit_clear(label, cycle, CommitClocks + 16);
    end else begin
      read_status(status);
      if (status[0]) fail($sformatf("%s: commit while disabled still pending", label));
    end
  endtask

  // Writable state that must survive a soft reset or a disable
  logic [31:0] keep_values[$];

  task automatic write_keep_state(input bit random_shadows);
    logic [31:0] pattern;
    keep_values.delete();
    foreach (shadow_regs[i]) begin
      pattern = $urandom() & shadow_regs[i].mask;
      if (!random_shadows || shadow_regs[i].addr == `PVL_REG_LUT_CTRL ||
          shadow_regs[i].addr == `PVL_REG_TABLE_BANK)
        pattern = shadow_regs[i].value;
      if (!random_shadows && shadow_regs[i].addr == `PVL_REG_EQ_CTRL) pattern = 32'h0;
      if (!random_shadows && shadow_regs[i].addr == `PVL_REG_XCORR_THRESH) pattern = XcorrReset;
      keep_values.push_back(pattern);
      apb_write(shadow_regs[i].addr, pattern);
    end
    for (int g = 0; g < 4; g++) begin
      pattern = $urandom() & 32'hFFFF;
      keep_values.push_back(pattern);
      apb_write(16'(`PVL_WIN_TIA_BASE + 16 * g + 4), pattern);
    end
    for (int p = 0; p < 2; p++) begin
      pattern = $urandom() & 32'hFFFF;
      keep_values.push_back(pattern);
      apb_write(16'(`PVL_WIN_CAL_BASE + 4 * (37 * p + 5)), pattern);
    end
    for (int i = 0; i < 4; i++) begin
      pattern = $urandom();
      keep_values.push_back(pattern);
      apb_write(16'(`PVL_WIN_LUT_BASE + 4 * (97 * i + 3)), pattern);
    end
    for (int i = 0; i < 4; i++) begin
      for (int e = 0; e < 8; e++) pattern[4*e+:4] = 4'($urandom_range(0, 10));
      keep_values.push_back(pattern);
      apb_write(16'(`PVL_WIN_TABLE_BASE + 4 * (61 * i + 5)), pattern);
    end
    pattern = $urandom() & 32'h1FF;
    keep_values.push_back(pattern);
    apb_write(`PVL_REG_IRQ_ENABLE, pattern);
  endtask

  task automatic check_keep_state(input string label);
    int n = 0;
    foreach (shadow_regs[i])
      expect_reg(shadow_regs[i].addr, keep_values[n++], shadow_regs[i].mask, {label, ": "});
    for (int g = 0; g < 4; g++)
      expect_reg(16'(`PVL_WIN_TIA_BASE + 16 * g + 4), keep_values[n++], 32'hFFFF, {label, ": TIA "
                 });
    for (int p = 0; p < 2; p++)
      expect_reg(16'(`PVL_WIN_CAL_BASE + 4 * (37 * p + 5)), keep_values[n++], 32'hFFFF, {
                 label, ": calibration "});
    for (int i = 0; i < 4; i++)
      expect_reg(16'(`PVL_WIN_LUT_BASE + 4 * (97 * i + 3)), keep_values[n++], 32'hFFFF_FFFF, {
                 label, ": LUT "});
    for (int i = 0; i < 4; i++)
      expect_reg(16'(`PVL_WIN_TABLE_BASE + 4 * (61 * i + 5)), keep_values[n++], 32'hFFFF_FFFF, {
                 label, ": table "});
    expect_reg(`PVL_REG_IRQ_ENABLE, keep_values[n++], 32'h1FF, {label, ": "});
  endtask

  task automatic restore_defaults();
    foreach (shadow_regs[i]) apb_write(shadow_regs[i].addr, shadow_regs[i].value);
    apb_write(`PVL_REG_EQ_CTRL, 32'h0);
    for (int g = 0; g < 4; g++) apb_write(16'(`PVL_WIN_TIA_BASE + 16 * g + 4), 32'h0000_4000);
    for (int p = 0; p < `PVL_CAL_ENTRIES; p++) apb_write(16'(`PVL_WIN_CAL_BASE + 4 * p), 32'h0);
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0);
  endtask

  // Scenarios
  task automatic test_register_map();
    logic [31:0] data;
    logic [31:0] pattern;
    logic [15:0] unmapped[$];

    step("access types of the shadowed registers");
    foreach (shadow_regs[i]) begin
      pattern = $urandom();
      apb_write(shadow_regs[i].addr, pattern);
      expect_reg(shadow_regs[i].addr, pattern, shadow_regs[i].mask);
      apb_write(shadow_regs[i].addr, ~pattern);
      expect_reg(shadow_regs[i].addr, ~pattern, shadow_regs[i].mask);
      apb_write(shadow_regs[i].addr, shadow_regs[i].value);
    end

    step("byte strobes on register writes");
    apb_write(`PVL_REG_CLIP_LEVELS, 32'h1122_3344);
    apb_write(`PVL_REG_CLIP_LEVELS, 32'hAABB_CCDD, 4'b0101);
    expect_reg(`PVL_REG_CLIP_LEVELS, 32'h11BB_33DD);
    apb_write(`PVL_REG_CLIP_LEVELS, 32'hEEFF_0000, 4'b1000);
    expect_reg(`PVL_REG_CLIP_LEVELS, 32'hEEBB_33DD);
    apb_write(`PVL_REG_CLIP_LEVELS, 32'h7FFF_8000);

    step("read-only registers refuse writes");
    foreach (status_regs[i]) begin
      if (status_regs[i].addr == `PVL_REG_CTRL || status_regs[i].addr == `PVL_REG_IRQ_STATUS ||
          status_regs[i].addr == `PVL_REG_IRQ_ENABLE)
        continue;
      apb_read(status_regs[i].addr, data);
      expect_error(1'b1, status_regs[i].addr, ~data);
      expect_reg(status_regs[i].addr, data, status_regs[i].mask, "after a refused write: ");
    end

    step("RW and W1S fields of CTRL, RW IRQ_ENABLE");
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0000_00A5);
    expect_reg(`PVL_REG_IRQ_ENABLE, 32'h0000_00A5, 32'hFF);
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0);

    step("TIA gain table window");
    for (int g = 0; g < `PVL_TIA_ENTRIES; g += 9) begin
      pattern = $urandom() & 32'hFFFF;
      apb_write(16'(`PVL_WIN_TIA_BASE + 4 * g), pattern);
      expect_reg(16'(`PVL_WIN_TIA_BASE + 4 * g), pattern, 32'hFFFF);
      apb_write(16'(`PVL_WIN_TIA_BASE + 4 * g), 32'h0000_4000);
    end

    step("link calibration window reads back signed 16-bit phases");
    for (int p = 0; p < `PVL_CAL_ENTRIES; p += 7) begin
      pattern = $urandom() & 32'hFFFF;
      apb_write(16'(`PVL_WIN_CAL_BASE + 4 * p), pattern);
      expect_reg(16'(`PVL_WIN_CAL_BASE + 4 * p), pattern, 32'hFFFF, "calibration read back: ");
    end
    apb_write(`PVL_WIN_CAL_BASE + 16'h00FC, 32'h0000_8001);
    expect_reg(`PVL_WIN_CAL_BASE + 16'h00FC, 32'h0000_8001, 32'hFFFF, "last calibration entry: ");
    apb_write(`PVL_WIN_CAL_BASE + 16'h00FC, 32'h0);

    step("TIA and calibration windows: upper bits read zero, byte strobes, no wait state");
    apb_write(`PVL_WIN_CAL_BASE + 16'h0020, 32'hFFFF_1234);
    expect_reg(`PVL_WIN_CAL_BASE + 16'h0020, 32'h0000_1234, 32'hFFFF_FFFF, "calibration: ");
    apb_write(`PVL_WIN_CAL_BASE + 16'h0020, 32'h0000_AB00, 4'b0010);
    expect_reg(`PVL_WIN_CAL_BASE + 16'h0020, 32'h0000_AB34, 32'hFFFF_FFFF, "calibration strobe: ");
    apb_write(`PVL_WIN_TIA_BASE + 16'h0020, 32'hFFFF_2345);
    expect_reg(`PVL_WIN_TIA_BASE + 16'h0020, 32'h0000_2345, 32'hFFFF_FFFF, "TIA: ");
    apb_write(`PVL_WIN_TIA_BASE + 16'h0020, 32'h0000_0067, 4'b0001);
    expect_reg(`PVL_WIN_TIA_BASE + 16'h0020, 32'h0000_2367, 32'hFFFF_FFFF, "TIA strobe: ");
    expect_waits(1'b1, `PVL_WIN_CAL_BASE + 16'h0020, 32'h0, 0, "calibration write");
    expect_waits(1'b0, `PVL_WIN_CAL_BASE + 16'h0020, 32'h0, 0, "calibration read");
    expect_waits(1'b1, `PVL_WIN_TIA_BASE + 16'h0020, 32'h0000_4000, 0, "TIA write");
    expect_waits(1'b0, `PVL_WIN_TIA_BASE + 16'h0020, 32'h0, 0, "TIA read");

    step("PSLVERR on unmapped addresses, a refused read returns zero");
    unmapped = '{
        16'h001C,
        16'h006C,
        16'h0070,
        16'h00FC,
        16'h0148,
        16'h01FC,
        16'h0400,
        16'h0FFC,
        16'h3FFC,
        16'h5000,
        16'h7FFC,
        16'h8400,
        16'hC000,
        16'hFFFC,
        16'h0002,
        16'h4001
    };
    foreach (unmapped[i]) begin
      expect_error(1'b0, unmapped[i]);
      expect_error(1'b1, unmapped[i]);
    end
    expect_reg(`PVL_REG_ID, `PVL_ID_VALUE);

    step("one wait state on the RAM windows, none on registers");
    expect_waits(1'b1, `PVL_WIN_LUT_BASE + 16'h0040, 32'h1357_9BDF, 1, "LUT window write");
    expect_waits(1'b0, `PVL_WIN_LUT_BASE + 16'h0040, 32'h0, 1, "LUT window read");
    expect_waits(1'b1, `PVL_WIN_TABLE_BASE + 16'h0040, 32'h0123_4567, 1, "table window write");
    expect_waits(1'b0, `PVL_WIN_TABLE_BASE + 16'h0040, 32'h0, 1, "table window read");
    expect_waits(1'b0, `PVL_REG_ID, 32'h0, 0, "register read");
    expect_waits(1'b1, `PVL_REG_IRQ_ENABLE, 32'h0, 0, "register write");
    expect_waits(1'b0, `PVL_REG_LLR_SCALE, 32'h0, 0, "shadowed register read");

    step("partial strobes on window writes are refused");
    expect_error(1'b1, `PVL_WIN_LUT_BASE + 16'h0040, 32'hFFFF_FFFF, 4'h7);
    expect_error(1'b1, `PVL_WIN_LUT_BASE + 16'h0040, 32'hFFFF_FFFF, 4'h1);
    expect_reg(`PVL_WIN_LUT_BASE + 16'h0040, 32'h1357_9BDF, 32'hFFFF_FFFF, "LUT after refusal: ");
    expect_error(1'b1, `PVL_WIN_TABLE_BASE + 16'h0040, 32'h0000_0000, 4'hE);
    expect_reg(`PVL_WIN_TABLE_BASE + 16'h0040, 32'h0123_4567, 32'hFFFF_FFFF,
               "table after refusal: ");

    step("loading-table entries above 10 are refused");
    for (int e = 0; e < 8; e++) begin
      for (int value = 11; value < 16; value += 4) begin
        pattern = 32'h2222_2222;
        pattern[4*e+:4] = 4'(value);
        expect_error(1'b1, `PVL_WIN_TABLE_BASE + 16'h0040, pattern);
      end
    end
    expect_reg(`PVL_WIN_TABLE_BASE + 16'h0040, 32'h0123_4567, 32'hFFFF_FFFF,
               "table after refusal: ");
    apb_write(`PVL_WIN_TABLE_BASE + 16'h0040, 32'hAAAA_AAAA);
    expect_reg(`PVL_WIN_TABLE_BASE + 16'h0040, 32'hAAAA_AAAA);
  endtask

  // Window contents by bank, following the committed bank selects
  task automatic test_banks();
    logic [31:0] status;
    step("LUT and table windows address the inactive bank");
    apb_write(`PVL_WIN_LUT_BASE + 16'h0100, 32'hA1A1_0001);
    apb_write(`PVL_WIN_TABLE_BASE + 16'h0100, 32'h1111_1111);
    apb_write(`PVL_REG_LUT_CTRL, 32'h2);
    apb_write(`PVL_REG_TABLE_BANK, 32'h1);
    apb_write(`PVL_REG_CTRL, 32'h4);
    apb_write(`PVL_WIN_LUT_BASE + 16'h0100, 32'hB2B2_0002);
    apb_write(`PVL_WIN_TABLE_BASE + 16'h0100, 32'h2222_2222);
    expect_reg(`PVL_WIN_LUT_BASE + 16'h0100, 32'hB2B2_0002, 32'hFFFF_FFFF, "bank 0: ");
    expect_reg(`PVL_WIN_TABLE_BASE + 16'h0100, 32'h2222_2222, 32'hFFFF_FFFF, "bank 0: ");

    step("a commit that keeps the bank selects leaves the windows where they were");
    apb_write(`PVL_REG_LLR_SCALE, 32'h0000_0101);
    apb_write(`PVL_REG_CTRL, 32'h4);
    expect_reg(`PVL_WIN_LUT_BASE + 16'h0100, 32'hB2B2_0002, 32'hFFFF_FFFF, "bank 0 kept: ");
    expect_reg(`PVL_WIN_TABLE_BASE + 16'h0100, 32'h2222_2222, 32'hFFFF_FFFF, "bank 0 kept: ");

    step("swapping back shows bank 1 again");
    apb_write(`PVL_REG_LUT_CTRL, 32'h0);
    apb_write(`PVL_REG_TABLE_BANK, 32'h0);
    apb_write(`PVL_REG_LLR_SCALE, 32'h0000_0100);
    apb_write(`PVL_REG_CTRL, 32'h4);
    expect_reg(`PVL_WIN_LUT_BASE + 16'h0100, 32'hA1A1_0001, 32'hFFFF_FFFF, "bank 1: ");
    expect_reg(`PVL_WIN_TABLE_BASE + 16'h0100, 32'h1111_1111, 32'hFFFF_FFFF, "bank 1: ");
    read_status(status);
    if (status[0]) fail("commit while disabled still pending");
  endtask

  task automatic test_commit_disabled();
    logic [31:0] status;
    logic [31:0] prior;
    step("commit while disabled and the ADC stalled is taken at once");
    adc_on = 1'b0;
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0000_0020);
    read_status(prior);
    apb_write(`PVL_REG_LLR_SCALE, 32'h0000_0180);
    apb_write(`PVL_REG_CTRL, 32'h0000_0004);
    read_status(status);
    if (status[0] !== 1'b0 || status[1] === prior[1])
      fail($sformatf(
           "commit while disabled: STATUS 0x%08h after the write, before 0x%08h", status, prior));
    expect_reg(`PVL_REG_CTRL, 32'h0, 32'h7, "W1S bits read zero: ");
    expect_reg(`PVL_REG_IRQ_STATUS, 32'h20, 32'hFF, "COMMIT_DONE: ");
    clocks(2);
    if (irq !== 1'b1) fail("irq low with COMMIT_DONE set and enabled");

    step("IRQ_STATUS is write one to clear");
    apb_write(`PVL_REG_IRQ_STATUS, 32'h0000_00DF);
    expect_reg(`PVL_REG_IRQ_STATUS, 32'h20, 32'hFF, "write of zero to COMMIT_DONE: ");
    apb_write(`PVL_REG_IRQ_STATUS, 32'h0000_0020);
    expect_reg(`PVL_REG_IRQ_STATUS, 32'h0, 32'hFF, "after W1C: ");
    clocks(2);
    if (irq !== 1'b0) fail("irq high after the status was cleared");
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0);
    apb_write(`PVL_REG_LLR_SCALE, 32'h0000_0100);
    apb_write(`PVL_REG_CTRL, 32'h0000_0004);
    adc_on = 1'b1;
  endtask

  task automatic test_commit_idle();
    logic [31:0] status;
    logic [31:0] prior;
    longint start;
    int strobes;
    logic [31:0] cal_before;
    step("calibration writes land in the shadow copy before a commit");
    apb_write(`PVL_WIN_CAL_BASE + 16'h0010, 32'h0000_1357);
    expect_reg(`PVL_WIN_CAL_BASE + 16'h0010, 32'h0000_1357, 32'hFFFF, "shadow read: ");
    cal_before = 32'h0000_1357;

    step("commit on an idle enabled link, ADC stalled: held until a sample is accepted");
    enable_receiver("idle commit");
    clocks(64);
    adc_on = 1'b0;
    clocks(4);
    strobes = gain_strobes;
    read_status(prior);
    apb_write(`PVL_REG_AGC_CTRL, 32'h0000_0900);
    expect_reg(`PVL_REG_AGC_CTRL, 32'h0000_0900, 32'h3F01, "shadow read before commit: ");
    clocks(40);
    if (gain_strobes != strobes || m_gain_code !== 6'd0)
      fail($sformatf("gain code %0d driven before the commit", m_gain_code));
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    start = cycle;
    read_status(status);
    if (status[0] !== 1'b1 || status[1] !== prior[1])
      fail($sformatf("commit with the ADC stalled: STATUS 0x%08h, before 0x%08h", status, prior));

    step("requests while the commit is pending");
    expect_error(1'b1, `PVL_REG_CTRL, 32'h0000_0004, 4'hF, "second COMMIT: ");
    expect_reg(`PVL_REG_CTRL, 32'h1, 32'h7, "after a refused COMMIT: ");
    expect_error(1'b1, `PVL_REG_AGC_CTRL, 32'h0000_0500, 4'hF, "shadow write while pending: ");
    expect_error(1'b1, `PVL_REG_LLR_SCALE, 32'h0000_0200, 4'hF, "shadow write while pending: ");
    expect_error(1'b1, `PVL_WIN_TIA_BASE + 16'h0008, 32'h0000_1000, 4'hF,
                 "TIA write while pending: ");
    expect_error(1'b1, `PVL_WIN_CAL_BASE + 16'h0010, 32'h0000_1234, 4'hF,
                 "calibration write while pending: ");
    expect_error(1'b1, `PVL_WIN_LUT_BASE + 16'h0200, 32'h0, 4'hF, "LUT write while pending: ");
    expect_error(1'b1, `PVL_WIN_TABLE_BASE + 16'h0200, 32'h0, 4'hF, "table write while pending: ");
    expect_reg(`PVL_REG_AGC_CTRL, 32'h0000_0900, 32'h3F01, "after refusal: ");
    expect_reg(`PVL_REG_LLR_SCALE, 32'h0000_0100, 32'hFFFF, "after refusal: ");
    expect_reg(`PVL_WIN_TIA_BASE + 16'h0008, 32'h0000_4000, 32'hFFFF, "after refusal: ");
    expect_reg(`PVL_WIN_CAL_BASE + 16'h0010, cal_before, 32'hFFFF, "calibration after refusal: ");
    expect_reg(`PVL_WIN_TABLE_BASE + 16'h0040, 32'hAAAA_AAAA, 32'hFFFF_FFFF, "after refusal: ");
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0000_0001);
    expect_reg(`PVL_REG_IRQ_ENABLE, 32'h0000_0001, 32'hFF, "unshadowed write while pending: ");
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0);
    read_status(status);
    if (status[0] !== 1'b1 || status[1] !== prior[1])
      fail($sformatf("commit taken with no sample accepted: STATUS 0x%08h", status));
    if (gain_strobes != strobes) fail("gain code changed before the commit was taken");

    step("resume the ADC: the commit is taken and clears within the bound");
    adc_on = 1'b1;
    start  = cycle;
    wait_commit_clear("idle commit", start, CommitClocks + 16);
    read_status(status);
    if (status[1] === prior[1]) fail("EPOCH did not toggle at the commit");
    if (gain_strobes != strobes + 1 || last_gain_code != 6'd9)
      fail($sformatf(
           "after the commit: %0d gain strobes, code %0d, expected one strobe to 9",
           gain_strobes - strobes,
           last_gain_code
           ));
    expect_reg(`PVL_REG_GAIN_NOW, 32'd9, 32'hFFFF_FFFF, "committed MANUAL_CODE: ");
    expect_reg(`PVL_REG_IRQ_STATUS, 32'h20, 32'h20, "COMMIT_DONE: ");
    apb_write(`PVL_REG_IRQ_STATUS, 32'hFF);

    step("soft reset with a commit pending clears it");
    adc_on = 1'b0;
    clocks(4);
    read_status(prior);
    apb_write(`PVL_REG_AGC_CTRL, 32'h0000_0000);
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    read_status(status);
    if (status[0] !== 1'b1) fail("commit with the ADC stalled was not pending");
    apb_write(`PVL_REG_CTRL, 32'h0000_0003);
    check_flush_commit("soft reset with a commit pending", prior);
    expect_reg(`PVL_REG_CTRL, 32'h1, 32'h7, "after a soft reset: ");

    step("SOFT_RESET and COMMIT in one write");
    read_status(prior);
    apb_write(`PVL_REG_LLR_SCALE, 32'h0000_0120);
    apb_write(`PVL_REG_CTRL, 32'h0000_0007);
    check_flush_commit("SOFT_RESET and COMMIT in one write", prior);
    apb_write(`PVL_REG_LLR_SCALE, 32'h0000_0100);
    expect_reg(`PVL_REG_LLR_SCALE, 32'h0000_0100, 32'hFFFF, "write after SOFT_RESET and COMMIT: ");
    adc_on = 1'b1;
    clocks(64);
    if (m_gain_code !== 6'd0)
      fail($sformatf("gain code %0d after the flushed commit", m_gain_code));
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    wait_commit_clear("restoring commit", cycle, CommitClocks + 16);
    apb_write(`PVL_REG_IRQ_STATUS, 32'hFF);
  endtask

  // Soft reset or disable on an idle link, with saturated samples on the ADC around the
  // request so that every accepted sample is counted
  task automatic test_flush_idle(input bit disable_it);
    string label = disable_it ? "disable on an idle link" : "soft reset on an idle link";
    logic [31:0] prior;
    logic [31:0] after;
    logic [31:0] data;
    step(label);
    write_keep_state(1'b1);
    apb_read(`PVL_REG_SAT_TOTAL, prior);
    adc_force = 4095;
    apb_write(`PVL_REG_CTRL, disable_it ? 32'h0 : 32'h0000_0003);
    apb_read(`PVL_REG_ID, data);
    if (data !== `PVL_ID_VALUE)
      fail($sformatf("%s: first access after the request read 0x%08h", label, data));
    adc_force = -1;
    clocks(4);
    apb_read(`PVL_REG_SAT_TOTAL, after);
    $display("[%0d] %s: %0d saturated samples counted across the request", cycle, label,
             after - prior);
    if (after - prior != 4)
      fail($sformatf("%s: %0d saturated samples counted, 4 were sent", label, after - prior));
    check_keep_state(label);
    expect_reg(`PVL_REG_CTRL, disable_it ? 32'h0 : 32'h1, 32'h7, {label, ": "});
    restore_defaults();
    if (disable_it) begin
      apb_write(`PVL_REG_CTRL, 32'h0000_0005);
      wait_commit_clear(label, cycle, CommitClocks + 16);
    end
  endtask

  // A clean frame end to end
  int frames_validated = 0;
  int frames_decoded = 0;

  task automatic test_clean_frame(input string label);
    bit seen;
    step(label);
    clear_sinks();
    llr_ready_mode = 2;
    rpt_ready_mode = 2;
    start_frame();
    wait_frame_active(label, seen);
    wait_frame_played();
    frames_validated++;
    frames_decoded++;
    wait_reports(1, label);
    clocks(200);
    check_llr_frame(label);
    if (rpt_length.size() > 0) check_report(0, 16'h0001, frames_validated, label);
    expect_reg(`PVL_REG_CNT_FRAMES, 32'(frames_decoded), 32'hFFFF_FFFF, {label, ": "});
    expect_reg(`PVL_REG_STATUS, 32'h0, 32'h5, {label, ": idle after the frame, "});
  endtask

  // Wait until detection has accepted the frame that is playing
  task automatic wait_frame_active(input string label, output bit seen);
    wait_status_bit(2, 1'b1, GuardSamples + 6000, {label, ": FRAME_ACTIVE"}, seen);
    if (!seen) begin
      logic [31:0] false_alarms;
      logic [31:0] rejects;
      apb_read(`PVL_REG_CNT_FALSE, false_alarms);
      apb_read(`PVL_REG_CNT_REJECT, rejects);
      $display("[%0d] %s: no detection, %0d false alarms and %0d rejects counted", cycle, label,
               false_alarms, rejects);
    end
    if (seen)
      $display("[%0d] %s: frame in flight, %0d samples played", cycle, label, play_position);
  endtask

  // Soft reset or disable while a frame is in flight. An LLR header beat, if the
  // frame has sent one, must be held and followed by an abort beat.
  task automatic test_flush_mid_frame(input bit disable_it, input bit with_commit,
                                      input bit after_header);
    string label = disable_it ? "disable in mid-frame" : "soft reset in mid-frame";
    bit seen;
    bit header_sent;
    logic [63:0] held;
    logic [31:0] prior;
    logic [31:0] status;
    if (with_commit) label = {label, " with a commit pending"};
    if (after_header) label = {label, " with the header beat presented"};
    step(label);
    clear_sinks();
    write_keep_state(1'b0);
    llr_ready_mode = 0;
    rpt_ready_mode = 1;
    start_frame();
    if (after_header) wait_llr_header(label, seen);
    else wait_frame_active(label, seen);
    if (with_commit) begin
      read_status(prior);
      apb_write(`PVL_REG_CTRL, 32'h0000_0005);
      clocks(32);
      read_status(status);
      if (status[0] !== 1'b1 || status[1] !== prior[1])
        fail($sformatf(
             "%s: commit taken inside a frame, STATUS 0x%08h, before 0x%08h", label, status, prior
             ));
    end
    header_sent = m_llr_tvalid === 1'b1;
    held = m_llr_tdata;
    apb_write(`PVL_REG_CTRL, disable_it ? 32'h0 : 32'h0000_0003);
    if (with_commit) check_flush_commit(label, prior);
    else
      expect_reg(`PVL_REG_ID, `PVL_ID_VALUE, 32'hFFFF_FFFF, {
                 label, ": first access after the flush, "});
    clocks(64);
    if (header_sent && (m_llr_tvalid !== 1'b1 || m_llr_tdata !== held))
      fail($sformatf("%s: presented header beat withdrawn", label));
    if (!header_sent && m_llr_tvalid === 1'b1)
      fail($sformatf(
           "%s: LLR beat 0x%016h tuser 0x%04h after a flush before any beat",
           label,
           m_llr_tdata,
           m_llr_tuser
           ));
    llr_ready_mode = 1;
    clocks(16);
    if (header_sent) begin
      if (llr_data.size() != 2)
        fail($sformatf(
             "%s: %0d LLR beats after the flush, expected the header and one abort",
             label,
             llr_data.size()
             ));
      else if (llr_data[1] !== 64'h0 || llr_keep[1] !== 8'h00 || llr_last[1] !== 1'b1 ||
               llr_user[1] !== 16'h0008)
        fail($sformatf(
             "%s: abort beat 0x%016h keep 0x%02h tuser 0x%04h last %0d",
             label,
             llr_data[1],
             llr_keep[1],
             llr_user[1],
             llr_last[1]
             ));
    end
    if (after_header && !header_sent)
      fail($sformatf("%s: header beat not presented at the flush", label));
    wait_frame_played();
    frames_validated++;
    if (header_sent) frames_decoded++;
    wait_reports(1, label);
    if (rpt_length.size() > 0)
      check_report(0, header_sent ? 16'h0011 : 16'h0010, frames_validated, label);
    clocks(LFix);
    if (llr_data.size() > (header_sent ? 2 : 0))
      fail($sformatf("%s: %0d LLR beats for a flushed frame", label, llr_data.size()));
    if (rpt_length.size() > 1)
      fail($sformatf("%s: %0d reports for one frame", label, rpt_length.size()));
    expect_reg(`PVL_REG_STATUS, 32'h0, 32'h5, {label, ": idle after the flush, "});
    check_keep_state(label);
    restore_defaults();
    apb_write(`PVL_REG_IRQ_STATUS, 32'hFF);
    if (disable_it) begin
      apb_write(`PVL_REG_CTRL, 32'h0000_0005);
      wait_commit_clear(label, cycle, CommitClocks + 16);
    end
  endtask

  // Soft reset shortly after the frame's first training body reaches the
  // ADC, so that detection forms that body's peak before its timebase history
  // is refilled. The frame must give no candidate, LLR beat or report.
  task automatic test_flush_early_training();
    string label = "soft reset early in the training";
    step(label);
    clear_sinks();
    llr_ready_mode = 2;
    rpt_ready_mode = 2;
    start_frame();
    while (play_position < frame_b_offset + EarlyFlushSamples) clocks(1);
    apb_write(`PVL_REG_CTRL, 32'h0000_0003);
    $display("[%0d] %s: CTRL written at ADC sample B + %0d", cycle, label,
             play_position - frame_b_offset);
    wait_frame_played();
    clocks(LFix);
    if (llr_data.size() != 0)
      fail($sformatf("%s: %0d LLR beats for a frame flushed in its training", label, llr_data.size()
           ));
    if (rpt_length.size() != 0)
      fail($sformatf("%s: %0d reports for a frame flushed in its training", label, rpt_length.size()
           ));
    expect_reg(`PVL_REG_CNT_FRAMES, 32'(frames_decoded), 32'hFFFF_FFFF, {label, ": "});
    expect_reg(`PVL_REG_STATUS, 32'h0, 32'h5, {label, ": idle after the frame, "});
  endtask

  // Wait for the report of the frame that is playing to present its first beat
  task automatic wait_report_presented(input string label, output bit seen);
    longint start = cycle;
    seen = 1'b0;
    while (m_rpt_tvalid !== 1'b1 && cycle - start < StreamWait) clocks(1);
    seen = m_rpt_tvalid === 1'b1;
    if (!seen) fail($sformatf("%s: no report beat within %0d clocks", label, StreamWait));
    else
      $display("[%0d] %s: report beat presented, %0d samples played", cycle, label, play_position);
  endtask

  // Soft reset or disable with a report beat presented, after some beats or none
  task automatic test_flush_report(input bit disable_it, input int beats_taken);
    string label = $sformatf(
        "%s with report beat %0d presented", disable_it ? "disable" : "soft reset", beats_taken
    );
    logic [63:0] held;
    bit seen;
    step(label);
    clear_sinks();
    llr_ready_mode = 1;
    rpt_ready_mode = 0;
    start_frame();
    wait_frame_played();
    frames_validated++;
    frames_decoded++;
    wait_report_presented(label, seen);
    if (beats_taken > 0) begin
      rpt_ready_mode = 1;
      clocks(beats_taken);
      rpt_ready_mode = 0;
      clocks(4);
      while (m_rpt_tvalid !== 1'b1) clocks(1);
    end
    held = m_rpt_tdata;
    apb_write(`PVL_REG_CTRL, disable_it ? 32'h0 : 32'h0000_0003);
    expect_reg(`PVL_REG_ID, `PVL_ID_VALUE, 32'hFFFF_FFFF, {label, ": first access after the flush, "
               });
    clocks(32);
    if (m_rpt_tvalid !== 1'b1 || m_rpt_tdata !== held)
      fail($sformatf("%s: presented report beat withdrawn", label));
    rpt_ready_mode = 1;
    clocks(16);
    if (rpt_length.size() != 1 || !rpt_aborted[0] || rpt_length[0] >= RptBeats ||
        rpt_store[rpt_store.size()-1] !== 64'h0)
      fail($sformatf(
           "%s: %0d reports, %0d beats, abort %0d",
           label,
           rpt_length.size(),
           rpt_length.size() ? rpt_length[0] : 0,
           rpt_aborted.size() ? rpt_aborted[0] : 0
           ));
    else
      $display(
          "[%0d] %s: report ended after %0d beats with an abort beat", cycle, label, rpt_length[0]
      );
    clocks(256);
    if (rpt_length.size() > 1 || rpt_current.size() > 0)
      fail($sformatf("%s: report beats after the abort beat", label));
    apb_write(`PVL_REG_IRQ_STATUS, 32'hFF);
    if (disable_it) begin
      apb_write(`PVL_REG_CTRL, 32'h0000_0005);
      wait_commit_clear(label, cycle, CommitClocks + 16);
    end
  endtask

  // rst_n while a frame is in flight or its report beat waits on a stalled stream,
  // with a shadow write held through the reset
  task automatic test_reset_mid_traffic(input bit report_presented);
    string label = report_presented ? "rst_n with a report beat presented" : "rst_n in mid-frame";
    int completion;
    bit seen;
    step(label);
    clear_sinks();
    llr_ready_mode = 0;
    rpt_ready_mode = 0;
    start_frame();
    if (report_presented) begin
      wait_frame_played();
      wait_report_presented(label, seen);
    end else begin
      wait_frame_active(label, seen);
    end
    pulse_reset(label, 8, 2, completion);
    adc_play = 1'b0;
    llr_ready_mode = 2;
    rpt_ready_mode = 2;
    clear_sinks();
    expect_reg(`PVL_REG_AGC_TARGET, 32'h0000_1357, 32'hFFFF, {label, ": write held through reset, "
               });
    apb_write(`PVL_REG_AGC_TARGET, 32'h0000_0800);
    check_first_sample(label);
    check_reset_values(label);
    clocks(LFix);
    if (llr_data.size() != 0 || rpt_length.size() != 0 || rpt_current.size() != 0)
      fail($sformatf(
           "%s: %0d LLR beats and %0d report beats after rst_n",
           label,
           llr_data.size(),
           rpt_store.size() + rpt_current.size()
           ));
    frames_validated = 0;
    frames_decoded   = 0;
    enable_receiver(label);
  endtask

  `include "tests_reset_commit.svh"

  // Main sequence
  initial begin
    int completion;
    string commit_case;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;
    s_adc_data = '0;
    s_adc_valid = 1'b0;
    timebase_next = {$urandom(), $urandom()};
    timebase = timebase_next;
    $display("test top_reset: %s build", AcoBuild ? "ACO" : "DCO");
    fill_register_map();
    build_frame();

    // Power-on reset with traffic on every input
    @(posedge clk);
    llr_ready_mode = 2;
    rpt_ready_mode = 2;
    pulse_reset("power-on reset", 16, 1, completion);
    adc_on = 1'b1;
    check_first_sample("power-on reset");
    check_reset_values("power-on reset");

    // Registers and commit rules
    test_register_map();
    test_banks();

    // Commits written with a flush, run alone
    if ($value$plusargs("commit=%s", commit_case)) begin
      if (commit_case == "flush") test_commit_with_flush();
      else if (commit_case == "enable") test_commit_after_enable();
      else if (commit_case == "soft_reset") test_commit_behind_soft_reset();
      else if (commit_case == "lut_write") test_lut_write_after_swap();
      else fail($sformatf("unknown +commit=%s", commit_case));
      test_clean_frame("clean frame after the flushed commits");
      if (errors == 0)
        $display("TEST PASSED: top_reset +commit=%s (%s build)", commit_case, AcoBuild ? "ACO" : "DCO");
      else $error("TEST FAILED: top_reset +commit=%s with %0d errors", commit_case, errors);
      $finish;
    end

    test_commit_disabled();
    test_commit_idle();

    // Soft reset and disable on an idle link
    test_flush_idle(1'b0);
    test_flush_idle(1'b1);

    // Soft reset and disable under traffic
    enable_receiver("traffic");
    test_clean_frame("clean frame");
    test_flush_mid_frame(1'b0, 1'b0, 1'b0);
    test_flush_mid_frame(1'b1, 1'b0, 1'b0);
    test_flush_mid_frame(1'b0, 1'b1, 1'b0);
    test_flush_mid_frame(1'b0, 1'b0, 1'b1);
    test_flush_mid_frame(1'b1, 1'b0, 1'b1);
    test_flush_report(1'b0, 0);
    test_flush_report(1'b1, 10);
    test_clean_frame("clean frame after the flushes");

    // rst_n under traffic and while idle
    test_reset_mid_traffic(1'b0);
    test_reset_mid_traffic(1'b1);
    clocks(1);
    pulse_reset("rst_n while idle", 5, 1, completion);
    check_first_sample("rst_n while idle");
    frames_validated = 0;
    frames_decoded   = 0;
    enable_receiver("after rst_n");
    test_clean_frame("clean frame after rst_n");

    // Soft reset before detection's timebase history is refilled
    test_flush_early_training();
    test_clean_frame("clean frame after the early soft reset");

    if (errors == 0) $display("TEST PASSED: top_reset (%s build)", AcoBuild ? "ACO" : "DCO");
    else $error("TEST FAILED: top_reset with %0d errors", errors);
    $finish;
  end

  // Stop on a bus left in its access phase after the completion clock
  always @(posedge clk) begin
    if (apb_idle_due && apb_done_time < $realtime)
      $fatal(1, "APB bus not returned to idle after an access");
  end

endmodule
