// Pamplona-VLC top-level testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"
`include "tb_stream.svh"

`ifndef ACO_BUILD
`define ACO_BUILD 0
`endif

module tb_top;

  localparam int AcoBuild = `ACO_BUILD;
  localparam int LFix = `PVL_L_FIX;
  localparam int RptBeats = `PVL_RPT_BEATS;
  localparam int ResetClocks = 16;
  localparam int DrainClocks = 12000;
  localparam int CommitClocks = 2100;
  localparam int MaxFrames = 256;
  localparam int SpecLFix = 4096;
  localparam int MaxNsym = 2000;
  localparam real LutGainDb = 3.0;
  localparam real ClampLimit = 1.0e-3;
  localparam real StepBerLimit = 2.0e-3;

  // Frame outcomes on the two streams
  localparam int LlrFull = 0;
  localparam int LlrNone = 1;
  localparam int LlrDrop = 2;
  localparam int RptSent = 0;
  localparam int RptNone = 1;
  localparam int RptDiscard = 2;
  localparam int HdrCrcError = 1;
  localparam int HdrFieldError = 2;

  // Model interface
  import "DPI-C" function void pvl_model_reset();
  import "DPI-C" function int pvl_model_set_channel(input string name);
  import "DPI-C" function void pvl_model_set_build(input int aco);
  import "DPI-C" function void pvl_model_set_snr(input real snr_db);
  import "DPI-C" function void pvl_model_set_sco(input real ppm);
  import "DPI-C" function void pvl_model_set_seed(input int seed);
  import "DPI-C" function void pvl_model_set_lead_in(input int samples);
  import "DPI-C" function void pvl_model_set_frames(input int count);
  import "DPI-C" function void pvl_model_set_frame(
    input int frame, input int modulation, input int loading, input int nsym, input int guard);
  import "DPI-C" function int pvl_model_get_table_entry(input int loading, input int k);
  import "DPI-C" function int pvl_model_build();
  import "DPI-C" function string pvl_model_error();
  import "DPI-C" function int pvl_model_next_adc();
  import "DPI-C" function longint pvl_model_stream_length();
  import "DPI-C" function void pvl_model_gain_apply(input int code, input longint first_sample);
  import "DPI-C" function int pvl_model_gain_delay();
  import "DPI-C" function int pvl_model_inverse_gain_q14(input int code);
  import "DPI-C" function int pvl_model_frame_gain(input int frame);
  import "DPI-C" function void pvl_model_set_frame_gain(input int frame, input int code);
  import "DPI-C" function void pvl_model_set_frame_jitter(input int on);
  import "DPI-C" function void pvl_model_set_frame_header_error(input int frame, input int kind);
  import "DPI-C" function void pvl_model_set_frame_decoy(input int frame, input int length,
                                                         input int gap);
  import "DPI-C" function longint pvl_model_slips_before(input int frame, input int symbol);
  import "DPI-C" function int pvl_model_fixed_rejects();
  import "DPI-C" function real pvl_model_true_start(input int frame);
  import "DPI-C" function longint pvl_model_frame_b(input int frame);
  import "DPI-C" function longint pvl_model_frame_end(input int frame);
  import "DPI-C" function longint pvl_model_eos_sample(input int frame, input int symbol);
  import "DPI-C" function longint pvl_model_frame_header(input int frame);
  import "DPI-C" function int pvl_model_frame_field(input int frame, input int field);
  import "DPI-C" function int pvl_model_llr_beats(input int frame);
  import "DPI-C" function int pvl_model_llr_beat(
    input int frame, input int beat, output longint data, output int keep, output int user,
    output int last, output int tx_bits, output int exact);
  import "DPI-C" function int pvl_model_report_expect(
    input int frame, output int status, output longint boundary, output longint header,
    output int gain_code);
  import "DPI-C" function real pvl_model_rx_evm_db(input int frame);
  import "DPI-C" function real pvl_model_ber_limit(input int frame);
  import "DPI-C" function void pvl_model_set_register(input int addr, input int value);
  import "DPI-C" function int pvl_model_fixed_frame(
    input int frame, output longint boundary, output int background, output int fine_gain,
    output int ambient);
  import "DPI-C" function int pvl_model_fixed_false_alarms();
  import "DPI-C" function int pvl_model_fixed_fine(input int frame, output int fine);
  import "DPI-C" function int pvl_model_fixed_sco(input int frame, output int rate, output int slips,
                                                 output int inserts);
  import "DPI-C" function int pvl_model_fixed_fine_rate(input int frame, output int rate);
  import "DPI-C" function int pvl_model_fixed_carried(input int frame, output int slips,
                                                      output int inserts);
  import "DPI-C" function real pvl_model_sco_ppm();
  import "DPI-C" function int pvl_model_lut_word(input int index);
  import "DPI-C" function void pvl_model_set_lut_curve(input int inverse);
  import "DPI-C" function int pvl_model_lut_bias();
  import "DPI-C" function int pvl_model_lut_fine_ref(input int frame);
  import "DPI-C" function longint pvl_model_lut_clamped(input int frame);
  import "DPI-C" function int pvl_model_lut_on(input int frame);
  import "DPI-C" function int pvl_model_fixed_report_beat(
    input int frame, input int beat, output longint data);
  import "DPI-C" function longint pvl_model_saturated_total();
  import "DPI-C" function int pvl_model_saturated_frame(input int frame);
  import "DPI-C" function string pvl_model_bitexact_note(input int unit);
  import "DPI-C" function int pvl_model_bitexact_unit(input int unit);
  import "DPI-C" function string pvl_model_bitexact_name(input int unit);

  // Clock, reset and timebase
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] timebase;
  longint unsigned cycle = 0;

  always #0.9375 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    timebase <= timebase + 64'd1;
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

  // Test settings
  string test_name = "top_regs";
  string channel_name = "flat";
  int llr_ready_pct = 80;
  int rpt_ready_pct = 50;
  real snr_db = 40.0;
  int num_frames = 0;
  int model_seed = 1;
  int uses_tables = 0;
  int uses_lut = 0;
  longint stream_length = 0;
  longint watchdog_limit = 0;
  int frame_llr_mode[MaxFrames];
  int frame_rpt_mode[MaxFrames];
  int frame_status_extra[MaxFrames];
  int frame_hdr_error[MaxFrames];
  bit frame_judge_hard[MaxFrames];
  int llr_stall_frame = -1;
  int llr_stall_symbol = 0;
  int llr_stall_clocks = 0;
  int llr_stall_left = 0;
  bit llr_stall_done = 1'b0;
  longint rpt_stall_until = -1;
  longint commit_at[$];
  // For a commit requested where the specification defers it to the next gap: the
  // sample its drain may not complete before, and the sample the model takes it at
  longint commit_after[$];
  longint commit_model_at[$];
  logic [15:0] commit_reg[$];
  int commit_value[$];
  int lut_curve = 0;
  int lut_pass_frames = 0;
  int step_symbol = -1;
  int llr_scale = 32'h100;
  bit check_false_alarms = 1'b0;
  bit check_evm = 1'b0;
  bit check_lfix = 1'b0;
  bit measure_slope = 1'b0;
  bit count_misses = 1'b0;
  bit judge_start = 1'b1;
  int cand_drops = 0;
  bit require_exact = 1'b0;
  int aco_lut_bias = 0;
  int adc_offset = 32'h0000_0800;
  bit ignore_streams = 1'b0;

  // Random streams of the test, made before the first draw
  int unsigned stream_seed = 0;
  tb_stream apb_stream;
  tb_stream llr_ready_stream;
  tb_stream rpt_ready_stream;
  tb_stream register_stream;

  // Seed every stream from the test's seed and name, and the main process too
  function automatic void make_streams();
    tb_stream start_stream;
    process main_process = process::self();
    stream_seed = int'($get_initial_random_seed());
    void'($value$plusargs("stream_seed=%d", stream_seed));
    start_stream = new(stream_seed, test_name, "start");
    apb_stream = new(stream_seed, test_name, "apb");
    llr_ready_stream = new(stream_seed, test_name, "llr_ready");
    rpt_ready_stream = new(stream_seed, test_name, "rpt_ready");
    register_stream = new(stream_seed, test_name, "registers");

    // Draws made with $urandom in the main process and its children follow this seed
    main_process.srandom(int'(start_stream.next()));
    timebase = {start_stream.next(), start_stream.next()};
    model_seed = int'(start_stream.range(1, 1 << 30));
    $display("random streams of %s from seed %0d: model seed %0d, timebase 0x%016h", test_name,
             stream_seed, model_seed, timebase);
  endfunction

  // Results
  int errors = 0;
  int llr_beats_seen = 0;
  int llr_frames_done = 0;
  int reports_seen = 0;
  int lfix_checked = 0;
  int lfix_min = 0;
  int lfix_max = 0;
  int fine_misses = 0;
  int fine_checked = 0;
  real fine_worst = 0.0;
  longint bits_checked = 0;
  longint bit_errors = 0;
  int gain_strobes = 0;
  bit sco_enabled = 1'b1;
  int exact_beats = 0;
  int drops_seen = 0;
  int slip_track[MaxFrames];
  bit slip_tracked[MaxFrames];
  int slip_previous = 0;
  int slip_checked = 0;
  int slip_worst = 0;
  real evm_worst = 0.0;
  int evm_checked = 0;
  int slope_symbols = 0;
  real slope_square = 0.0;
  real slope_worst = 0.0;
  int slope_saturated = 0;
  int slope_points = 0;
  real slope_magnitude = 0.0;
  int sco_errors[$];
  int slope_llr[$];
  int slope_bit[$];
  int data_k[$];
  real frame_evm[MaxFrames];
  bit frame_evm_seen[MaxFrames];
  int symbol_errors[MaxNsym];
  int symbol_bits[MaxNsym];

  // Failures are also counted against the frame whose beat or report was being checked
  int fail_frame = -1;
  int frame_fails[MaxFrames];
  int frame_unmodelled[MaxFrames];

  task automatic fail(input string message);
    errors++;
    if (fail_frame >= 0 && fail_frame < MaxFrames) frame_fails[fail_frame]++;
    $error("[%0d] %s", cycle, message);
  endtask

  // Print a value with an explicit sign
  function automatic string signed_text(input real value, input int digits);
    string text = digits > 2 ? $sformatf("%.3f", value) : $sformatf("%.2f", value);
    return text[0] == "-" ? text : {"+", text};
  endfunction

  // A comparison that the model's bit-exact path cannot make fails where every value is required
  task automatic fail_unmodelled(input string message);
    if (fail_frame >= 0 && fail_frame < MaxFrames) frame_unmodelled[fail_frame]++;
    fail(message);
  endtask

  // ADC driver: one sample per clock from the model, stalled only where a scenario pauses it
  logic adc_running = 1'b0;
  longint adc_driven = 0;
  longint adc_first_cycle = -1;
  logic [63:0] adc_first_timebase;
  longint adc_stall_index = -1;
  longint adc_stall_clocks = 0;

  always @(posedge clk) begin
    if (adc_running) begin
      s_adc_data <= 12'(pvl_model_next_adc());
      s_adc_valid <= 1'b1;
      if (adc_driven == 0) begin
        adc_first_cycle <= cycle + 1;
        adc_first_timebase <= timebase + 64'd1;
      end

      // Note the sample that resumes the stream after a pause and the clocks lost
      if (adc_driven > 0 && adc_stall_index < 0 &&
          longint'(cycle) + 1 > adc_first_cycle + adc_driven) begin
        adc_stall_index <= adc_driven;
        adc_stall_clocks <= longint'(cycle) + 1 - adc_first_cycle - adc_driven;
      end
      adc_driven <= adc_driven + 1;
    end else begin
      s_adc_valid <= 1'b0;
    end
  end

  // Sample i is accepted at cycle adc_first_cycle + i, later by the clocks of a pause before it,
  // with the timebase of that clock.
  function automatic longint accept_cycle(input longint index);
    if (edges_gaps_active()) return edges_accept_cycle(index);
    if (adc_stall_index >= 0 && index >= adc_stall_index) return adc_first_cycle + index + adc_stall_clocks;
    return adc_first_cycle + index;
  endfunction

  // Index of the sample accepted at the current edge
  function automatic longint accepted_now();
    if (adc_stall_index >= 0 && longint'(cycle) >= accept_cycle(adc_stall_index))
      return longint'(cycle) - adc_first_cycle - adc_stall_clocks;
    return longint'(cycle) - adc_first_cycle;
  endfunction

  // TIA follows the gain strobe after the programmed delay
  int gain_delay = 16;
  always @(posedge clk) begin
    if (rst_n && m_gain_apply) begin
      gain_strobes++;
      pvl_model_gain_apply(int'(m_gain_code), accepted_now() + gain_delay);
      $display("[%0d] gain code %0d applied from sample %0d", cycle, m_gain_code,
               accepted_now() + gain_delay);
    end
  end

  // APB master
  initial begin
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;
    m_llr_tready = 1'b0;
    m_rpt_tready = 1'b0;
    s_adc_data = '0;
    s_adc_valid = 1'b0;
  end

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            output int waits, input int limit = 100);
    int guard;
    @(posedge clk);
    s_apb_psel <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= write;
    s_apb_paddr <= addr;
    s_apb_pwdata <= wdata;
    s_apb_pstrb <= write ? strb : 4'h0;
    s_apb_pprot <= 3'(apb_stream.range(0, 7));
    @(posedge clk);
    s_apb_penable <= 1'b1;
    waits = 0;
    guard = 0;
    @(posedge clk);
    while (!s_apb_pready) begin
      waits++;
      guard++;
      if (guard > limit) begin
        fail($sformatf("APB access to 0x%04h: no pready in %0d clocks", addr, limit));
        break;
      end
      @(posedge clk);
    end
    rdata = s_apb_prdata;
    err = s_apb_pslverr;
    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb_access(1'b1, addr, data, strb, rdata, err, waits);
    if (err) fail($sformatf("APB write 0x%08h to 0x%04h got PSLVERR", data, addr));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    int waits;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, err, waits);
    if (err) fail($sformatf("APB read of 0x%04h got PSLVERR", addr));
  endtask

  task automatic apb_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("register 0x%04h reads 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data,
                     expected, mask));
  endtask

  task automatic apb_expect_error(input bit write, input logic [15:0] addr,
                                  input logic [31:0] data = 32'hA5A5_5A5A,
                                  input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb_access(write, addr, data, strb, rdata, err, waits);
    if (!err) fail($sformatf("%s of 0x%04h: PSLVERR expected", write ? "write" : "read", addr));
    if (!write && rdata !== 32'h0)
      fail($sformatf("read of 0x%04h with PSLVERR returned 0x%08h", addr, rdata));
  endtask

  // Write a shadowed register and tell the model
  task automatic write_config(input logic [15:0] addr, input logic [31:0] data);
    apb_write(addr, data);
    pvl_model_set_register(int'(addr), int'(data));
  endtask

  // Poll STATUS until COMMIT_PENDING clears
  task automatic wait_commit(input int limit);
    logic [31:0] status;
    longint start = cycle;
    do begin
      apb_read(`PVL_REG_STATUS, status);
      if (cycle - start > limit) begin
        fail($sformatf("COMMIT_PENDING still set %0d clocks after the commit", cycle - start));
        return;
      end
    end while (status[0]);
    $display("[%0d] commit done after %0d clocks, epoch %0d", cycle, cycle - start, status[1]);
  endtask

  // Stream checkers
  int llr_frame = 0;
  int llr_beat = 0;
  int llr_frame_errors = 0;
  int llr_frame_inexact = 0;
  int llr_frame_bits = 0;
  logic llr_waiting = 1'b0;
  int headers_seen = 0;
  int pending_beats[$];
  logic [63:0] pending_data[$];
  longint llr_last_transfer = 0;
  int rpt_frame = 0;
  int last_background = 0;
  int last_ambient = 0;
  logic [15:0] last_fine = '0;
  logic [63:0] last_stamp = '0;
  logic [63:0] rpt_beats[RptBeats];
  int rpt_index = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_llr_tready <= 1'b0;
      m_rpt_tready <= 1'b0;
      llr_waiting <= 1'b0;
    end else begin
      if (!ignore_streams) begin
        fail_frame = llr_frame;
        if (m_llr_tvalid && !llr_waiting) check_presentation();
        if (m_llr_tvalid && m_llr_tready) begin
          check_llr_beat();
          llr_last_transfer = cycle;
        end
        fail_frame = rpt_frame;
        if (m_rpt_tvalid && m_rpt_tready) take_report_beat();
        fail_frame = -1;
      end
      llr_waiting <= m_llr_tvalid && !m_llr_tready;
      watch_drop_irq();

      // Stall the LLR stream from the first beat of the chosen symbol
      if (m_llr_tvalid && !llr_stall_done && llr_frame == llr_stall_frame &&
          m_llr_tuser[`PVL_TUSER_SOS] && int'(m_llr_tuser[`PVL_TUSER_SYMBOL]) == llr_stall_symbol) begin
        llr_stall_done = 1'b1;
        llr_stall_left = llr_stall_clocks;
        $display("[%0d] LLR stream stalled for %0d clocks at frame %0d symbol %0d", cycle,
                 llr_stall_clocks, llr_frame, llr_stall_symbol);
      end
      if (llr_stall_left > 0) begin
        llr_stall_left--;
        m_llr_tready <= 1'b0;
      end else begin
        m_llr_tready <= (llr_ready_stream.range(0, 99) < llr_ready_pct);
      end
      if (adc_driven < rpt_stall_until) m_rpt_tready <= 1'b0;
      else m_rpt_tready <= (rpt_ready_stream.range(0, 99) < rpt_ready_pct);
    end
  end

  // Measure L_FIX on the clock an EOS beat is first presented
  task automatic check_presentation();
    int symbol;
    longint sample;
    longint expected_cycle;
    int latency;
    if (!m_llr_tuser[`PVL_TUSER_EOS] || llr_frame >= num_frames) return;
    symbol = int'(m_llr_tuser[`PVL_TUSER_SYMBOL]);
    sample = pvl_model_eos_sample(llr_frame, symbol);
    if (sample < 0) return;
    expected_cycle = accept_cycle(sample) + LFix;
    latency = int'(longint'(cycle) - accept_cycle(sample));
    if (lfix_checked == 0 || latency < lfix_min) lfix_min = latency;
    if (lfix_checked == 0 || latency > lfix_max) lfix_max = latency;
    lfix_checked++;
    if (gaps_random_owns()) begin
      gaps_random_latency(symbol, sample, latency);
      return;
    end
    if (edges_gaps_active()) begin
      edges_gaps_latency(symbol, sample, latency);
      return;
    end
    if (sco_enabled && llr_ready_pct == 100 && llr_frame != llr_stall_frame) begin
      track_slips(symbol, sample);
    end else if (sco_enabled) begin
      // Slips move the last raw sample, so only the bound is checked here
      if (latency < LFix - 2)
        fail($sformatf("frame %0d symbol %0d: EOS presented early, %0d clocks", llr_frame, symbol,
                       latency));
    end else if (llr_last_transfer < expected_cycle - 1) begin
      if (latency != LFix)
        fail($sformatf("frame %0d symbol %0d: EOS presented %0d clocks after sample %0d, L_FIX %0d",
                       llr_frame, symbol, latency, sample, LFix));
    end else if (latency < LFix) begin
      fail($sformatf("frame %0d symbol %0d: EOS presented early, %0d clocks", llr_frame, symbol,
                     latency));
    end
  endtask

  // Derive the net slips of a symbol from its EOS time on a stream that never stalls
  task automatic track_slips(input int symbol, input longint sample);
    longint nominal;
    int net;
    int predicted;
    nominal = sample - pvl_model_slips_before(llr_frame, symbol);
    net = int'(longint'(cycle) - accept_cycle(nominal)) - LFix;
    predicted = int'(pvl_model_slips_before(llr_frame, symbol));
    if (symbol > 0 && slip_tracked[llr_frame] && (net - slip_previous > 1 || slip_previous - net > 1))
      fail($sformatf("frame %0d symbol %0d: EOS moved by %0d samples from the symbol before",
                     llr_frame, symbol, net - slip_previous));
    if (net - predicted > slip_worst) slip_worst = net - predicted;
    if (predicted - net > slip_worst) slip_worst = predicted - net;
    if (net - predicted > 1 || predicted - net > 1)
      fail($sformatf("frame %0d symbol %0d: EOS time gives %0d net slips, the true timing %0d",
                     llr_frame, symbol, net, predicted));
    slip_previous = net;
    slip_track[llr_frame] = net;
    slip_tracked[llr_frame] = 1'b1;
    slip_checked++;
    note_net_slips(llr_frame, symbol, net);
  endtask

  // Skip to the frame whose header arrived, and report the frames passed over
  task automatic resync_llr_frame();
    for (int f = llr_frame; f < num_frames; f++) begin
      if (pvl_model_frame_header(f) == m_llr_tdata && frame_llr_mode[f] != LlrNone) begin
        for (int g = llr_frame; g < f; g++)
          if (frame_llr_mode[g] != LlrNone) begin
            if (count_misses) note_llr_missing(g);
            else fail($sformatf("frame %0d missing on the LLR stream", g));
          end
        llr_frames_done += f - llr_frame;
        llr_frame = f;
        return;
      end
    end
  endtask

  task automatic check_llr_beat();
    longint data;
    int keep;
    int user;
    int last;
    int tx_bits;
    int exact;
    int count;
    llr_beats_seen++;
    record_header_beat();
    edge_beat_taken();
    if (llr_frame >= num_frames) begin
      fail($sformatf("LLR beat 0x%016h tuser 0x%04h after the last expected frame", m_llr_tdata,
                     m_llr_tuser));
      return;
    end
    if (m_llr_tuser[`PVL_TUSER_ABORT]) begin
      if (frame_llr_mode[llr_frame] != LlrDrop || llr_beat == 0)
        fail($sformatf("frame %0d: abort beat after %0d beats", llr_frame, llr_beat));
      else
        $display("[%0d] frame %0d: abort beat after %0d of %0d beats", cycle, llr_frame, llr_beat,
                 pvl_model_llr_beats(llr_frame));
      if (m_llr_tdata !== 64'h0 || m_llr_tkeep !== 8'h00 || m_llr_tlast !== 1'b1 ||
          m_llr_tuser !== 16'(1 << `PVL_TUSER_ABORT))
        fail($sformatf("frame %0d: abort beat tdata 0x%016h tkeep 0x%02h tuser 0x%04h tlast %0d",
                       llr_frame, m_llr_tdata, m_llr_tkeep, m_llr_tuser, m_llr_tlast));
      drops_seen++;
      defer_llr_values();
      next_llr_frame();
      return;
    end
    if (llr_beat == 0 && m_llr_tuser[`PVL_TUSER_HEADER]) begin
      resync_llr_frame();
      headers_seen = llr_frame + 1;
    end
    void'(pvl_model_llr_beat(llr_frame, llr_beat, data, keep, user, last, tx_bits, exact));
    if (m_llr_tkeep !== 8'(keep) || m_llr_tuser !== 16'(user) || m_llr_tlast !== 1'(last)) begin
      fail($sformatf("frame %0d beat %0d: tkeep 0x%02h tuser 0x%04h tlast %0d, expected 0x%02h 0x%04h %0d",
                     llr_frame, llr_beat, m_llr_tkeep, m_llr_tuser, m_llr_tlast, keep, user, last));
    end
    if (llr_beat == 0) begin
      if (m_llr_tdata !== data)
        fail($sformatf("frame %0d: header beat 0x%016h, expected 0x%016h", llr_frame, m_llr_tdata,
                       data));
    end else begin
      count = $countones(keep);
      for (int lane = 0; lane < count; lane++) begin
        logic signed [7:0] llr;
        llr = m_llr_tdata[8*lane+:8];
        if (llr == -8'sd128) fail($sformatf("frame %0d beat %0d: LLR -128", llr_frame, llr_beat));
        if ((llr <= 0) != tx_bits[lane]) llr_frame_errors++;
        llr_frame_bits++;
        if (llr_frame == 0 && step_symbol >= 0) begin
          symbol_bits[m_llr_tuser[`PVL_TUSER_SYMBOL]]++;
          if ((llr <= 0) != tx_bits[lane]) symbol_errors[m_llr_tuser[`PVL_TUSER_SYMBOL]]++;
        end
        if (measure_slope) begin
          slope_llr.push_back(int'(llr));
          slope_bit.push_back(int'(tx_bits[lane]));
        end
      end
      if (measure_slope && m_llr_tuser[`PVL_TUSER_EOS]) measure_symbol_slope();
      pending_beats.push_back(llr_beat);
      pending_data.push_back(m_llr_tdata);
    end
    llr_beat++;
    if (m_llr_tlast) begin
      if (frame_llr_mode[llr_frame] == LlrDrop)
        fail($sformatf("frame %0d: received whole, a drop was expected", llr_frame));
      if (llr_beat != pvl_model_llr_beats(llr_frame))
        fail($sformatf("frame %0d: tlast after %0d beats, expected %0d", llr_frame, llr_beat,
                       pvl_model_llr_beats(llr_frame)));
      finish_llr_frame();
    end
  endtask

  // Compare LLR values once the model has the whole frame
  task automatic check_llr_values();
    compare_llr_values(llr_frame, pending_beats, pending_data);
    pending_beats.delete();
    pending_data.delete();
  endtask

  // An aborted frame can end before its last sample reaches the model, so its beats wait
  int deferred_frame[$];
  int deferred_beats[$];
  logic [63:0] deferred_data[$];
  int deferred_count[$];

  int deferred_fine_frame[$];
  int deferred_fine[$];
  logic [15:0] deferred_fit_rate[$];
  logic [31:0] deferred_loop_rate[$];
  logic [31:0] deferred_counts[$];

  task automatic defer_llr_values();
    deferred_frame.push_back(llr_frame);
    deferred_count.push_back(pending_beats.size());
    foreach (pending_beats[i]) begin
      deferred_beats.push_back(pending_beats[i]);
      deferred_data.push_back(pending_data[i]);
    end
    pending_beats.delete();
    pending_data.delete();
  endtask

  always @(posedge clk) begin
    if (deferred_frame.size() > 0 &&
        adc_driven > pvl_model_frame_end(deferred_frame[0]) + 16) begin
      int beats[$];
      logic [63:0] values[$];
      beats.delete();
      values.delete();
      for (int i = 0; i < deferred_count[0]; i++) begin
        beats.push_back(deferred_beats.pop_front());
        values.push_back(deferred_data.pop_front());
      end
      fail_frame = deferred_frame[0];
      compare_llr_values(deferred_frame[0], beats, values);
      fail_frame = -1;
      void'(deferred_frame.pop_front());
      void'(deferred_count.pop_front());
    end
    if (deferred_fine_frame.size() > 0 &&
        adc_driven > pvl_model_frame_end(deferred_fine_frame[0]) + 16) begin
      int expected;
      fail_frame = deferred_fine_frame[0];
      if (pvl_model_fixed_fine(deferred_fine_frame[0], expected) != 0)
        fail_unmodelled($sformatf("report %0d: the model's bit-exact path gives no fine offset (SCO_EN %0d)",
                                  deferred_fine_frame[0], sco_enabled));
      else if (deferred_fine[0] != expected)
        fail($sformatf("report %0d: fine offset %0d/64, bit-exact chain gives %0d/64",
                       deferred_fine_frame[0], deferred_fine[0], expected));
      check_fit_and_loop(deferred_fine_frame[0], deferred_fit_rate[0], deferred_loop_rate[0],
                         deferred_counts[0]);
      fail_frame = -1;
      void'(deferred_fine_frame.pop_front());
      void'(deferred_fine.pop_front());
      void'(deferred_fit_rate.pop_front());
      void'(deferred_loop_rate.pop_front());
      void'(deferred_counts.pop_front());
    end
  end

  task automatic compare_llr_values(input int frame, input int beats[$], input logic [63:0] values[$]);
    longint data;
    int keep;
    int user;
    int last;
    int tx_bits;
    int exact;
    int mismatches = 0;
    int unmodelled = 0;
    foreach (beats[i]) begin
      void'(pvl_model_llr_beat(frame, beats[i], data, keep, user, last, tx_bits, exact));
      if (exact == 0) begin
        unmodelled++;
        if (frame == llr_frame) llr_frame_inexact++;
        continue;
      end
      exact_beats++;
      for (int lane = 0; lane < $countones(keep); lane++) begin
        if (values[i][8*lane+:8] !== data[8*lane+:8]) begin
          mismatches++;
          if (mismatches <= 8)
            fail($sformatf("frame %0d beat %0d lane %0d: LLR %0d, expected %0d", frame,
                           beats[i], lane, $signed(values[i][8*lane+:8]),
                           $signed(data[8*lane+:8])));
        end
      end
    end
    if (mismatches > 8)
      fail($sformatf("frame %0d: %0d LLR values differ from the model in all", frame,
                     mismatches));
    if (require_exact && unmodelled > 0)
      fail_unmodelled($sformatf("frame %0d: the model's bit-exact path gives no value for %0d LLR beats (SCO_EN %0d)",
                                frame, unmodelled, sco_enabled));
  endtask

  task automatic finish_llr_frame();
    real limit;
    real rate;
    check_llr_values();
    limit = pvl_model_ber_limit(llr_frame);
    rate = llr_frame_bits ? real'(llr_frame_errors) / real'(llr_frame_bits) : 0.0;
    bits_checked += llr_frame_bits;
    bit_errors += llr_frame_errors;
    $display("[%0d] frame %0d LLRs done: %0d beats, %0d bit errors in %0d (limit %.2e), model EVM %.2f dB",
             cycle, llr_frame, llr_beat, llr_frame_errors, llr_frame_bits, limit,
             pvl_model_rx_evm_db(llr_frame));
    // A frame compared bit for bit with the fixed-point model needs no hard-decision limit
    if (!frame_judge_hard[llr_frame])
      $display("[%0d] frame %0d: hard decisions not judged, the double-precision receiver always linearizes the LED",
               cycle, llr_frame);
    else if (llr_frame_inexact == 0 && llr_frame_bits > 0)
      $display("[%0d] frame %0d: every LLR compared bit for bit, hard-decision rate %.2e (double-precision model %.2e)",
               cycle, llr_frame, rate, limit);
    else if (rate > limit)
      fail($sformatf("frame %0d: hard-decision error rate %.2e above the model's %.2e", llr_frame,
                     rate, limit));
    if (llr_frame == 0 && step_symbol >= 0) check_step_symbols();
    next_llr_frame();
  endtask

  // Fit the phase slope of the equalized QPSK points of one symbol, from its LLR pairs
  task automatic measure_symbol_slope();
    real sum_k = 0.0;
    real sum_kk = 0.0;
    real sum_a = 0.0;
    real sum_ka = 0.0;
    real sum_re = 0.0;
    real count = 0.0;
    real slope;
    real offset;
    real re[$];
    real im[$];
    int ks[$];
    for (int i = 0; 2 * i + 1 < slope_llr.size() && i < data_k.size(); i++) begin
      int li = slope_llr[2*i];
      int lq = slope_llr[2*i+1];
      real xi = slope_bit[2*i] ? 1.0 : -1.0;
      real xq = slope_bit[2*i+1] ? 1.0 : -1.0;
      slope_points++;
      if (li == 127 || li == -127 || lq == 127 || lq == -127 || (li == 0 && lq == 0)) begin
        slope_saturated++;
        continue;
      end
      slope_magnitude += (li < 0 ? -li : li) + (lq < 0 ? -lq : lq);
      // A positive LLR favours bit 0, which sends the lower level
      re.push_back(-real'(li) * xi - real'(lq) * xq);
      im.push_back(-real'(lq) * xi + real'(li) * xq);
      ks.push_back(data_k[i]);
      sum_re += re[$];
    end
    slope_llr.delete();
    slope_bit.delete();
    if (ks.size() < 16) return;
    foreach (ks[i]) begin
      real angle = sum_re < 0.0 ? $atan2(-im[i], -re[i]) : $atan2(im[i], re[i]);
      sum_k += ks[i];
      sum_kk += real'(ks[i]) * ks[i];
      sum_a += angle;
      sum_ka += ks[i] * angle;
      count += 1.0;
    end
    slope = (count * sum_ka - sum_k * sum_a) / (count * sum_kk - sum_k * sum_k);
    offset = slope * 1024.0 / (2.0 * 3.14159265358979);
    slope_square += offset * offset;
    if ((offset < 0 ? -offset : offset) > slope_worst) slope_worst = offset < 0 ? -offset : offset;
    slope_symbols++;
    if (slope_symbols % 250 == 0)
      $display("[%0d] %0d symbols: residual timing %.5f sample in the last, RMS %.5f", cycle,
               slope_symbols, offset, $sqrt(slope_square / slope_symbols));
  endtask

  // Collect the loop's timing errors from the probe, in 2^-14 samples
  function automatic void note_sco_error(input int value);
    sco_errors.push_back(value);
  endfunction

  // Judge the loop's residual timing error over the data symbols of the frame
  task automatic check_loop_error();
    real square = 0.0;
    real worst = 0.0;
    real rms;
    int count = 0;
    // The first error belongs to the header, which the loop skips
    for (int i = 1; i < sco_errors.size(); i++) begin
      real value = real'(sco_errors[i]) / 16384.0;
      square += value * value;
      if ((value < 0 ? -value : value) > worst) worst = value < 0 ? -value : value;
      count++;
    end
    if (count == 0) begin
      fail("no SCO timing error reached the loop");
      return;
    end
    rms = $sqrt(square / count);
    for (int i = 0; i < 6 && i < sco_errors.size(); i++)
      $display("  loop timing error %0d: %.5f sample", i, real'(sco_errors[i]) / 16384.0);
    $display("  loop timing error over %0d symbols: RMS %.5f sample, worst %.5f (target below %.5f)",
             count, rms, worst, 1.0 / 32.0);
    if (rms >= 1.0 / 32.0)
      fail($sformatf("loop residual timing error %.5f sample RMS, target below 1/32", rms));
  endtask

  task automatic next_llr_frame();
    llr_frames_done++;
    llr_frame++;
    llr_beat = 0;
    llr_frame_errors = 0;
    llr_frame_inexact = 0;
    llr_frame_bits = 0;
  endtask

  task automatic take_report_beat();
    if (rpt_index < RptBeats) rpt_beats[rpt_index] = m_rpt_tdata;
    if (m_rpt_tuser[0]) fail($sformatf("report %0d: abort beat", rpt_frame));
    rpt_index++;
    if (m_rpt_tlast) begin
      if (rpt_index != RptBeats)
        fail($sformatf("report %0d: tlast on beat %0d", rpt_frame, rpt_index - 1));
      else check_report();
      rpt_index = 0;
      rpt_frame++;
      reports_seen++;
    end else if (rpt_index >= RptBeats) begin
      fail($sformatf("report %0d: no tlast on beat %0d", rpt_frame, RptBeats - 1));
    end
  endtask

  // Fit rate, loop rate and slip counts of a report against the bit-exact path
  task automatic check_fit_and_loop(input int frame, input logic [15:0] fit_rate,
                                    input logic [31:0] loop_rate, input logic [31:0] counts);
    int fit_expected;
    int rate_expected;
    int slips_expected;
    int inserts_expected;
    if (pvl_model_fixed_fine_rate(frame, fit_expected) == 0) begin
      if (fit_rate !== 16'(fit_expected))
        fail($sformatf("report %0d: fit rate %0d, bit-exact fit gives %0d (2^-27 samples per sample)",
                       frame, $signed(fit_rate), fit_expected));
    end else if (require_exact) begin
      fail_unmodelled($sformatf("report %0d: the model's bit-exact path gives no fit rate", frame));
    end
    if (!sco_enabled) return;
    if (pvl_model_fixed_sco(frame, rate_expected, slips_expected, inserts_expected) == 0) begin
      if (loop_rate !== 32'(rate_expected))
        fail($sformatf("report %0d: SCO rate %0d, bit-exact loop gives %0d", frame,
                       $signed(loop_rate), rate_expected));
      if (counts[15:0] !== 16'(slips_expected) || counts[31:16] !== 16'(inserts_expected))
        fail($sformatf("report %0d: %0d slips and %0d inserts, bit-exact resampler gives %0d and %0d",
                       frame, counts[15:0], counts[31:16], slips_expected, inserts_expected));
    end else if (require_exact) begin
      fail_unmodelled($sformatf("report %0d: the model's bit-exact path gives no loop rate", frame));
    end
  endtask

  task automatic check_report();
    int status;
    longint boundary;
    longint header;
    int gain_code;
    longint got_boundary;
    int count;
    real start;
    bit fixed;
    longint fixed_boundary;
    longint later_boundary;
    int background;
    int fine_gain;
    int ambient;
    int fine_expected;
    int slips_expected;
    int inserts_expected;
    longint expected_beat;
    int report_mismatches = 0;
    if (rpt_frame >= num_frames) begin
      fail($sformatf("report %0d beyond the %0d frames sent", rpt_frame, num_frames));
      return;
    end
    for (int f = rpt_frame; f < num_frames; f++) begin
      if (longint'(rpt_beats[2][47:16]) - pvl_model_frame_b(f) <= 4 &&
          pvl_model_frame_b(f) - longint'(rpt_beats[2][47:16]) <= 4) begin
        for (int g = rpt_frame; g < f; g++)
          if (frame_rpt_mode[g] == RptSent) begin
            if (count_misses) note_missed_frame(g);
            else fail($sformatf("report %0d missing", g));
          end
        reports_seen += f - rpt_frame;
        rpt_frame = f;
        break;
      end
    end
    if (frame_rpt_mode[rpt_frame] != RptSent)
      fail($sformatf("report %0d sent, but it should have been %s", rpt_frame,
                     frame_rpt_mode[rpt_frame] == RptNone ? "rejected" : "discarded"));
    void'(pvl_model_report_expect(rpt_frame, status, boundary, header, gain_code));
    status |= frame_status_extra[rpt_frame];
    fixed = pvl_model_fixed_frame(rpt_frame, fixed_boundary, background, fine_gain, ambient) == 0;
    if (fixed && ambient_source(rpt_frame) != rpt_frame)
      void'(pvl_model_fixed_frame(ambient_source(rpt_frame), later_boundary, background, fine_gain,
                                  ambient));
    if (fixed) begin
      last_background = background;
      last_ambient = ambient;
      if (longint'(rpt_beats[2][47:16]) != fixed_boundary)
        fail($sformatf("report %0d: B %0d, bit-exact detection gives %0d", rpt_frame,
                       rpt_beats[2][47:16], fixed_boundary));
      if ($signed(rpt_beats[4][15:0]) != ambient)
        fail($sformatf("report %0d: ambient %0d, expected %0d (background %0d, fine gain 0x%04h)",
                       rpt_frame, $signed(rpt_beats[4][15:0]), ambient, background, fine_gain));
    end else begin
      $display("[%0d] report %0d: the bit-exact detection found no boundary for this frame", cycle,
               rpt_frame);
      if (require_exact)
        fail_unmodelled($sformatf("report %0d: no bit-exact boundary to compare", rpt_frame));
    end
    if (pvl_model_fixed_fine(rpt_frame, fine_expected) == 0) begin
      if ($signed(rpt_beats[2][15:0]) != fine_expected)
        fail($sformatf("report %0d: fine offset %0d/64, bit-exact chain gives %0d/64", rpt_frame,
                       $signed(rpt_beats[2][15:0]), fine_expected));
      check_fit_and_loop(rpt_frame, rpt_beats[0][31:16], rpt_beats[5][31:0], rpt_beats[4][63:32]);
    end else if (require_exact && adc_driven <= pvl_model_frame_end(rpt_frame) + 16) begin
      // A dropped frame reports before its last sample reaches the model
      deferred_fine_frame.push_back(rpt_frame);
      deferred_fine.push_back(int'($signed(rpt_beats[2][15:0])));
      deferred_fit_rate.push_back(rpt_beats[0][31:16]);
      deferred_loop_rate.push_back(rpt_beats[5][31:0]);
      deferred_counts.push_back(rpt_beats[4][63:32]);
    end else begin
      if (require_exact)
        fail_unmodelled($sformatf("report %0d: the model's bit-exact path gives no fine offset (SCO_EN %0d)",
                                  rpt_frame, sco_enabled));
      check_fit_and_loop(rpt_frame, rpt_beats[0][31:16], rpt_beats[5][31:0], rpt_beats[4][63:32]);
    end
    if (!sco_enabled && rpt_beats[5][31:0] !== 32'h0)
      fail($sformatf("report %0d: SCO rate %0d with the loop off", rpt_frame,
                     $signed(rpt_beats[5][31:0])));
    last_fine = rpt_beats[2][15:0];
    last_stamp = rpt_beats[1];
    count = int'(rpt_beats[0][63:32]);
    got_boundary = longint'(rpt_beats[2][47:16]);
    start = pvl_model_true_start(rpt_frame);
    $display("[%0d] report %0d: status 0x%04h count %0d B %0d fine %0d/64 gain %0d header 0x%016h",
             cycle, rpt_frame, rpt_beats[0][15:0], count, got_boundary,
             int'($signed(rpt_beats[2][15:0])), rpt_beats[2][53:48], rpt_beats[3]);
    if (sco_enabled)
      $display("[%0d] report %0d: SCO rate %.2f ppm, %0d slips, %0d inserts", cycle, rpt_frame,
               real'($signed(rpt_beats[5][31:0])) / 1073.741824, rpt_beats[4][47:32],
               rpt_beats[4][63:48]);
    if (rpt_beats[0][15:0] !== 16'(status))
      fail($sformatf("report %0d: status 0x%04h, expected 0x%04h", rpt_frame, rpt_beats[0][15:0],
                     status));
    if (count != validated_before(rpt_frame) + 1)
      fail($sformatf("report %0d: frame count %0d, expected %0d", rpt_frame, count,
                     validated_before(rpt_frame) + 1));
    if (got_boundary != boundary && !(start - real'(boundary) > 0.375 ||
                                      real'(boundary) - start > 0.375))
      fail($sformatf("report %0d: B %0d, expected %0d (true start %.4f)", rpt_frame, got_boundary,
                     boundary, start));
    if (rpt_beats[1] !== adc_first_timebase + 64'(accept_cycle(got_boundary) - adc_first_cycle))
      fail($sformatf("report %0d: timestamp 0x%016h, expected 0x%016h for sample %0d", rpt_frame,
                     rpt_beats[1], adc_first_timebase + 64'(accept_cycle(got_boundary) - adc_first_cycle),
                     got_boundary));
    check_frame_start(got_boundary, int'($signed(rpt_beats[2][15:0])));
    if (rpt_beats[2][53:48] !== 6'(gain_code))
      fail($sformatf("report %0d: gain code %0d, expected %0d", rpt_frame, rpt_beats[2][53:48],
                     gain_code));
    if (rpt_beats[2][63:54] !== 10'h0) fail($sformatf("report %0d: reserved bits set", rpt_frame));
    if (pvl_model_saturated_frame(rpt_frame) == 0 && rpt_beats[4][31:16] !== 16'h0)
      fail($sformatf("report %0d: %0d saturated samples, none were sent", rpt_frame,
                     rpt_beats[4][31:16]));
    if (rpt_beats[3] !== header)
      fail($sformatf("report %0d: header 0x%016h, expected 0x%016h", rpt_frame, rpt_beats[3],
                     header));
    if (!sco_enabled && rpt_beats[4][63:32] !== 32'h0)
      fail($sformatf("report %0d: %0d slips and %0d inserts without SCO", rpt_frame,
                     rpt_beats[4][47:32], rpt_beats[4][63:48]));
    // The CP before the FLUSH that ends a frame can still take one slip or insert in the
    // direction of the drift (datapath specification, Resampler), after the last EOS beat.
    // The report also counts those made after the report of a dropped frame before it.
    if (pvl_model_fixed_carried(rpt_frame, slips_expected, inserts_expected) != 0) begin
      slips_expected = 0;
      inserts_expected = 0;
    end
    if (slip_tracked[rpt_frame] && frame_llr_mode[rpt_frame] == LlrFull &&
        int'(rpt_beats[4][47:32]) - int'(rpt_beats[4][63:48]) - slips_expected + inserts_expected !=
        slip_track[rpt_frame] &&
        int'(rpt_beats[4][47:32]) - int'(rpt_beats[4][63:48]) - slips_expected + inserts_expected !=
        slip_track[rpt_frame] + (pvl_model_sco_ppm() > 0.0 ? 1 : -1))
      fail($sformatf("report %0d: %0d slips and %0d inserts, but the last EOS beat shows %0d net",
                     rpt_frame, rpt_beats[4][47:32], rpt_beats[4][63:48], slip_track[rpt_frame]));
    if (check_evm) check_report_evm();
    eq_check_report();
    frame_evm[rpt_frame] = real'($signed(rpt_beats[5][47:32])) / 4.0;
    frame_evm_seen[rpt_frame] = 1'b1;
    if (lut_curve) check_lut_frame();
    if (status[`PVL_ST_NO_STATS] && rpt_beats[5][63:32] !== 32'h0)
      fail($sformatf("report %0d: NO_STATS with mean SNR and EVM 0x%08h", rpt_frame,
                     rpt_beats[5][63:32]));
    for (int j = 6; j < RptBeats; j++)
      if (status[`PVL_ST_NO_STATS] && rpt_beats[j] !== 64'h0)
        fail($sformatf("report %0d: NO_STATS with beat %0d 0x%016h", rpt_frame, j, rpt_beats[j]));
    if (status == 1 && pvl_model_fixed_report_beat(rpt_frame, 5, expected_beat) == 0) begin
      if (rpt_beats[5][63:32] !== expected_beat[63:32])
        fail($sformatf("report %0d: mean EVM %0d and SNR %0d (quarter dB), expected %0d and %0d",
                       rpt_frame, $signed(rpt_beats[5][47:32]), $signed(rpt_beats[5][63:48]),
                       $signed(expected_beat[47:32]), $signed(expected_beat[63:48])));
      for (int j = 6; j < RptBeats; j++) begin
        void'(pvl_model_fixed_report_beat(rpt_frame, j, expected_beat));
        if (rpt_beats[j] !== expected_beat) begin
          report_mismatches++;
          if (report_mismatches <= 4)
            fail($sformatf("report %0d beat %0d: 0x%016h, expected 0x%016h", rpt_frame, j,
                           rpt_beats[j], expected_beat));
        end
      end
    end else if (require_exact && status == 1) begin
      fail_unmodelled($sformatf("report %0d: the model's bit-exact path gives no statistics beats (SCO_EN %0d)",
                                rpt_frame, sco_enabled));
    end
    for (int j = 0; j < RptBeats - 6; j++) begin
      for (int i = 0; i < 4; i++) begin
        int k = 4 * j + i;
        if ((k == 0 || (AcoBuild != 0 && k % 2 == 0)) && rpt_beats[6+j][16*i+:16] !== 16'h0)
          fail($sformatf("report %0d: subcarrier %0d is inactive and reports 0x%04h", rpt_frame, k,
                         rpt_beats[6+j][16*i+:16]));
      end
    end
  endtask

  // Frames before this one that produced a report, sent or discarded
  function automatic int validated_before(input int frame);
    int count = 0;
    for (int f = 0; f < frame; f++) count += frame_rpt_mode[f] != RptNone;
    return count;
  endfunction

  // Compare the reported mean EVM with the double-precision receiver
  task automatic check_report_evm();
    real reported;
    real expected;
    real difference;
    reported = real'($signed(rpt_beats[5][47:32])) / 4.0;
    expected = pvl_model_rx_evm_db(rpt_frame);
    difference = reported - expected;
    if (difference < 0) difference = -difference;
    if (difference > evm_worst) evm_worst = difference;
    evm_checked++;
    $display("[%0d] report %0d: mean EVM %.2f dB, double-precision model %.2f dB", cycle, rpt_frame,
             reported, expected);
    if (difference > 0.5)
      fail($sformatf("report %0d: mean EVM %.2f dB is %.2f dB from the model's %.2f dB", rpt_frame,
                     reported, difference, expected));
  endtask

  // Check the LUT state of a frame and the samples it clamped
  task automatic check_lut_frame();
    longint clamped;
    int lut_on;
    int body_samples;
    lut_on = pvl_model_lut_on(rpt_frame);
    if (lut_on != (rpt_frame < lut_pass_frames))
      fail($sformatf("report %0d: the model has LUT_EN %0d for this frame", rpt_frame, lut_on));
    $display("[%0d] report %0d: LUT_EN %0d, mean EVM %.2f dB, double-precision model %.2f dB", cycle,
             rpt_frame, lut_on, frame_evm[rpt_frame], pvl_model_rx_evm_db(rpt_frame));
    if (lut_on != 1) return;
    clamped = pvl_model_lut_clamped(rpt_frame);
    body_samples = 1024 * (3 + pvl_model_frame_field(rpt_frame, 2));
    $display("[%0d] report %0d: %0d of %0d body samples clamped at the LUT input", cycle, rpt_frame,
             clamped, body_samples);
    if (clamped < 0) fail($sformatf("report %0d: no LUT clamp count from the model", rpt_frame));
    else if (real'(clamped) > ClampLimit * body_samples)
      fail($sformatf("report %0d: %0d body samples clamped at the LUT input", rpt_frame, clamped));
  endtask

  // Check that the symbols after the ambient step decide cleanly
  task automatic check_step_symbols();
    for (int n = 0; n < pvl_model_frame_field(0, 2); n++) begin
      real rate = symbol_bits[n] ? real'(symbol_errors[n]) / real'(symbol_bits[n]) : 0.0;
      $display("[%0d] frame 0 symbol %0d: %0d bit errors in %0d%s", cycle, n, symbol_errors[n],
               symbol_bits[n], n == step_symbol ? " (ambient step)" : "");
      if (n > step_symbol && rate > StepBerLimit)
        fail($sformatf("frame 0 symbol %0d after the ambient step: error rate %.2e above %.2e", n,
                       rate, StepBerLimit));
    end
  endtask

  // Compare the mean EVM of the frames with the LUT against those without it
  task automatic check_lut_gain();
    real with_lut = 0.0;
    real without_lut = 0.0;
    int count_with = 0;
    int count_without = 0;
    for (int f = 0; f < num_frames; f++) begin
      if (!frame_evm_seen[f]) continue;
      if (f < lut_pass_frames) begin
        with_lut += frame_evm[f];
        count_with++;
      end else begin
        without_lut += frame_evm[f];
        count_without++;
      end
    end
    if (count_with == 0 || count_without == 0) begin
      fail("no report in one of the two LUT passes");
      return;
    end
    with_lut /= count_with;
    without_lut /= count_without;
    $display("  mean EVM with the inverse LUT %.2f dB over %0d frames, without %.2f dB over %0d",
             with_lut, count_with, without_lut, count_without);
    if (without_lut - with_lut < LutGainDb)
      fail($sformatf("the LUT improves the mean EVM by %.2f dB, at least %.1f dB expected",
                     without_lut - with_lut, LutGainDb));
  endtask

  `include "tests_time.svh"

  // Protocol assertions
  property stream_holds(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  llr_hold :
  assert property (stream_holds(m_llr_tvalid, m_llr_tready,
                                {m_llr_tdata, m_llr_tkeep, m_llr_tuser, m_llr_tlast}))
  else fail("LLR beat withdrawn or changed while stalled");

  rpt_hold :
  assert property (stream_holds(m_rpt_tvalid, m_rpt_tready,
                                {m_rpt_tdata, m_rpt_tuser, m_rpt_tlast}))
  else fail("report beat withdrawn or changed while stalled");

  gain_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_gain_apply |=> !m_gain_apply)
  else fail("gain strobe longer than one clock");

  gain_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !m_gain_apply |=> $stable(m_gain_code) || m_gain_apply)
  else fail("gain code changed without a strobe");

  apb_ready_idle :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready && !m_llr_tvalid && !m_rpt_tvalid && !m_gain_apply)
  else fail("port active in the clock after reset");

  // Cycle watchdog
  always @(posedge clk) begin
    if (watchdog_limit > 0 && cycle > watchdog_limit)
      $fatal(1, "watchdog: test %s still running after %0d clocks", test_name, cycle);
  end

  `include "tests_frame.svh"
  `include "tests_eq.svh"
  `include "tests_track.svh"
  `include "tests_records.svh"
  `include "tests_calibration.svh"
  `include "tests_random.svh"
  `include "tests_edges.svh"
  `include "tests_frame_edges.svh"
  `include "tests_stress.svh"
  `include "tests_gaps_random.svh"
  `include "tests_agc.svh"
  `include "tests_evm_report.svh"

  // Scenario set-up
  task automatic setup_scenario();
    int guard = `PVL_GUARD_MIN;
    pvl_model_reset();
    pvl_model_set_build(AcoBuild);
    pvl_model_set_seed(model_seed);
    for (int f = 0; f < MaxFrames; f++) begin
      frame_llr_mode[f] = LlrFull;
      frame_rpt_mode[f] = RptSent;
      frame_status_extra[f] = 0;
      frame_hdr_error[f] = 0;
      frame_judge_hard[f] = 1'b1;
      frame_evm_seen[f] = 1'b0;
      slip_tracked[f] = 1'b0;
    end
    for (int k = 1; k < 512; k++)
      if ((AcoBuild == 0 || k % 2 == 1) && !(k >= 17 && (k - 17) % 32 == 0)) data_k.push_back(k);
    case (test_name)
      "top_regs": begin
        num_frames = 0;
      end
      "top_clean_mod2": begin
        num_frames = 1;
        pvl_model_set_frame(0, 2, 0, 4, 8704);
      end
      "top_mod_sweep": begin
        num_frames = 10;
        snr_db = 45.0;
        for (int f = 0; f < 10; f++) pvl_model_set_frame(f, f + 1, 0, 2, 8704);
      end
      "top_table": begin
        num_frames = 4;
        snr_db = 45.0;
        uses_tables = 1;
        for (int f = 0; f < 4; f++) pvl_model_set_frame(f, 0, f, 2, 8704);
      end
      "top_lut_identity": begin
        num_frames = 2;
        uses_lut = 1;
        for (int f = 0; f < 2; f++) pvl_model_set_frame(f, 4, 0, 3, 8704);
      end
      "top_gain_change": begin
        num_frames = 4;
        for (int f = 0; f < 4; f++) begin
          pvl_model_set_frame(f, 4, 0, 1, guard);
          pvl_model_set_frame_gain(f, 8 + 4 * (f % 2));
        end
      end
      "top_timestamp": begin
        num_frames = 100;
        snr_db = 15.0;
        void'($value$plusargs("frames=%d", num_frames));
        calibrate = 1'b1;
        loop_always = $test$plusargs("loop_on");
        pvl_model_set_frame_jitter(1);
        for (int f = 0; f < num_frames; f++) pvl_model_set_frame(f, 2, 0, 1, guard);
      end
      "top_back_to_back": begin
        num_frames = 5;
        for (int f = 0; f < 5; f++) pvl_model_set_frame(f, 4, 0, 1 + f % 3, guard);
      end
      "top_qam1024": begin
        num_frames = 3;
        snr_db = 45.0;
        llr_ready_pct = 100;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 10, 0, 3, f ? guard : 8704);
      end
      "top_llr_drop": begin
        // Two 1024-QAM symbols outgrow the 640-beat buffer while the stream is stalled
        num_frames = 3;
        snr_db = 45.0;
        llr_ready_pct = 100;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 10, 0, 4, 8704);
        frame_llr_mode[1] = LlrDrop;
        frame_status_extra[1] = 1 << `PVL_ST_LLR_DROP;
        llr_stall_frame = 1;
        llr_stall_symbol = 1;
        llr_stall_clocks = 4000;
      end
      "top_hdr_crc", "top_hdr_field": begin
        num_frames = 3;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 4, 0, 2, 8704);
        frame_hdr_error[1] = test_name == "top_hdr_crc" ? HdrCrcError : HdrFieldError;
        pvl_model_set_frame_header_error(1, frame_hdr_error[1]);
        frame_llr_mode[1] = LlrNone;
      end
      "top_nsym_1": begin
        num_frames = 1;
        pvl_model_set_frame(0, 6, 0, 1, 8704);
      end
      "top_nsym_2000": begin
        num_frames = 1;
        pvl_model_set_frame(0, 2, 0, 2000, 8704);
      end
      "top_rpt_stall": begin
        // One report is sent and one waits, so the third finds no bank and is discarded
        num_frames = 4;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 4, 0, 2, guard);
        pvl_model_set_frame(3, 4, 0, 2, 24000);
        frame_rpt_mode[2] = RptDiscard;
        frame_status_extra[2] = 1 << `PVL_ST_NO_STATS;
      end
      "top_commit_preamble": begin
        num_frames = 3;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 4, 0, 2, 8704);
        frame_llr_mode[1] = LlrNone;
        frame_rpt_mode[1] = RptNone;
      end
      "top_commit_window", "top_commit_window_gain": begin
        num_frames = 3;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 4, 0, 2, 8704);
      end
      "top_commit_scale": begin
        num_frames = 3;
        uses_tables = 1;
        uses_lut = 1;
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 0, 2, 2, 8704);
      end
      "top_commit_lut_sco": begin
        // A long frame at +100 ppm through the identity LUT, and LUT_EN cleared during its data
        num_frames = 2;
        uses_lut = 1;
        snr_db = 35.0;
        channel_name = "sco_plus100ppm";
        pvl_model_set_frame(0, 6, 0, 800, 8704);
        pvl_model_set_frame(1, 4, 0, 3, 8704);
      end
      "top_false_alarm": begin
        // A noise burst that repeats at lag 512 ends 300 and 3000 samples before a preamble
        num_frames = 2;
        check_false_alarms = 1'b1;
        for (int f = 0; f < 2; f++) pvl_model_set_frame(f, 4, 0, 2, 8704);
        pvl_model_set_frame_decoy(0, 1400, 300);
        pvl_model_set_frame_decoy(1, 1400, 3000);
      end
      "top_ambient_step": begin
        num_frames = 1;
        channel_name = "ambient_step";
        pvl_model_set_frame(0, 4, 0, 6, 8704);
      end
      "top_lut_curve", "top_lut_ambient_step": begin
        // Send three 64-QAM frames through the inverse LUT, then three with LUT_EN 0
        num_frames = 6;
        lut_pass_frames = 3;
        snr_db = 30.0;
        uses_lut = 1;
        lut_curve = 1;
        channel_name = test_name == "top_lut_curve" ? "led_curve_strong" : "led_curve_strong_step";
        if (test_name == "top_lut_ambient_step") step_symbol = 2;
        for (int f = 0; f < 6; f++) begin
          pvl_model_set_frame(f, 6, 0, 6, 8704);
          frame_judge_hard[f] = f < lut_pass_frames;
        end
        pvl_model_set_lut_curve(1);
      end
      "top_sco_sweep": begin
        num_frames = 1;
        snr_db = 30.0;
        channel_name = "sco_plus100ppm";
        llr_ready_pct = 100;
        llr_scale = 32'h0004;
        measure_slope = 1'b1;
        pvl_model_set_frame(0, 2, 0, 2000, 8704);
      end
      "top_evm_clip": begin
        num_frames = 4;
        snr_db = 30.0;
        channel_name = "clip_both_rails";
        check_evm = 1'b1;
        for (int f = 0; f < 4; f++) pvl_model_set_frame(f, 4, 0, 8, 8704);
      end
      "top_lfix": begin
        num_frames = 11;
        snr_db = 45.0;
        uses_tables = 1;
        llr_ready_pct = 100;
        check_lfix = 1'b1;
        for (int f = 0; f < 11; f++) pvl_model_set_frame(f, f, 1, 2, 8704);
      end
      "top_lfix_sco": begin
        num_frames = 4;
        snr_db = 45.0;
        channel_name = "sco_plus100ppm";
        llr_ready_pct = 100;
        check_lfix = 1'b1;
        for (int f = 0; f < 4; f++) pvl_model_set_frame(f, 1 + f, 0, 30, 8704);
      end
      "top_sco_qam1024": begin
        num_frames = 3;
        snr_db = 45.0;
        channel_name = "sco_plus100ppm";
        for (int f = 0; f < 3; f++) pvl_model_set_frame(f, 10, 0, f ? 30 : 1, 8704);
      end
      "top_hdr_fields", "top_rpt_banks", "top_rpt_banks_drop", "top_frame_extremes",
      "top_adc_gaps":
        void'(frame_edges_setup());
      default:
        if (!frame_test_setup() && !time_scenario() && !eq_setup() && !record_test_setup() &&
            !calibration_test_setup() && !random_test_setup() &&
            !edge_test_setup() && !stress_test_setup() && !gaps_random_setup() &&
            !agc_setup() && !evm_report_setup())
          $fatal(1, "unknown test %s", test_name);
    endcase
    void'($value$plusargs("snr=%f", snr_db));
    eq_plusargs();
    void'($value$plusargs("channel=%s", channel_name));
    void'($value$plusargs("llr_scale=%h", llr_scale));
    if (pvl_model_set_channel(channel_name) != 0)
      $fatal(1, "channel %s: %s", channel_name, pvl_model_error());
    pvl_model_set_snr(snr_db);
    pvl_model_set_frames(num_frames);
    eq_before_build();
    stream_length = longint'(pvl_model_build());
    if (stream_length < 0) $fatal(1, "model build failed: %s", pvl_model_error());
    gain_delay = pvl_model_gain_delay();
    watchdog_limit = stream_length + 200000;
    frame_test_schedule();
    record_test_schedule();
    calibration_test_schedule();
    frame_edges_schedule();
    if (test_name == "top_commit_preamble") begin
      commit_at.push_back(pvl_model_frame_b(1) - 1152 + 100);
      commit_reg.push_back(`PVL_REG_LLR_SCALE);
      commit_value.push_back(32'h00C0);
    end
    // Commits requested inside frame 1's detection window wait for the gap after it
    if (test_name == "top_commit_window") begin
      commit_at.push_back(pvl_model_frame_b(1));
      commit_reg.push_back(`PVL_REG_LLR_SCALE);
      commit_value.push_back(32'h00C0);
      commit_after.push_back(pvl_model_frame_end(1));
      commit_model_at.push_back(pvl_model_frame_end(1) + 64);
    end
    if (test_name == "top_commit_window_gain") begin
      commit_at.push_back(pvl_model_frame_b(1) + 800);
      commit_reg.push_back(`PVL_REG_AGC_CTRL);
      commit_value.push_back(32'h0000_0C00);
      commit_after.push_back(pvl_model_frame_end(1));
      commit_model_at.push_back(pvl_model_frame_end(1) + 64);
    end
    if (test_name == "top_rpt_stall") rpt_stall_until = pvl_model_frame_end(2) + LFix + 4000;
    if (test_name == "top_commit_scale") begin
      for (int f = 1; f < 3; f++) begin
        commit_at.push_back(pvl_model_frame_end(f - 1) + 500);
        commit_reg.push_back(`PVL_REG_LLR_SCALE);
        commit_value.push_back(f == 1 ? 32'h0180 : 32'h0090);
      end
    end
    if (test_name == "top_commit_lut_sco") begin
      commit_at.push_back(pvl_model_frame_end(0) - 10000);
      commit_reg.push_back(`PVL_REG_LUT_CTRL);
      commit_value.push_back(32'h0000_0002);
    end
    if (lut_curve) begin
      commit_at.push_back(pvl_model_frame_end(lut_pass_frames - 1) + 500);
      commit_reg.push_back(`PVL_REG_LUT_CTRL);
      commit_value.push_back(32'h0000_0002);
    end
    $display("test %s: %s build, channel %s, %.1f dB, %0d frames, %0d samples, model seed %0d",
             test_name, AcoBuild ? "ACO" : "DCO", channel_name, snr_db, num_frames, stream_length,
             model_seed);
    for (int f = 0; f < num_frames; f++)
      $display("  frame %0d: MOD %0d table %0d N %0d guard %0d, B %0d, true start %.4f", f,
               pvl_model_frame_field(f, 0), pvl_model_frame_field(f, 1),
               pvl_model_frame_field(f, 2), pvl_model_frame_field(f, 4), pvl_model_frame_b(f),
               pvl_model_true_start(f));
  endtask

  // Register smoke test
  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
    logic [31:0] mask;
  } reg_entry_t;

  task automatic register_smoke();
    reg_entry_t status_regs[$];
    reg_entry_t shadow_regs[$];
    logic [31:0] data;
    logic [31:0] pattern;
    logic [15:0] unmapped[$];
    logic [31:0] rdata;
    bit err;
    int waits;

    $display("[%0d] reset values of the status registers", cycle);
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
    foreach (status_regs[i]) apb_expect(status_regs[i].addr, status_regs[i].value, status_regs[i].mask);

    $display("[%0d] reset values and write masks of the shadowed registers", cycle);
    shadow_regs = '{
      '{`PVL_REG_ADC_OFFSET, 32'h0, 32'h0000_0FFF},
      '{`PVL_REG_GAIN_TIMING, 32'h0000_2010, 32'h0000_FFFF},
      '{`PVL_REG_AGC_CTRL, 32'h0, 32'h0000_3F01},
      '{`PVL_REG_AGC_TARGET, 32'h0000_0800, 32'h0000_FFFF},
      '{`PVL_REG_AGC_LIMITS, 32'h0010_3F00, 32'hFFFF_3F3F},
      '{`PVL_REG_DET_THRESH, 32'h4000_8000, 32'hFFFF_FFFF},
      '{`PVL_REG_XCORR_THRESH, AcoBuild ? 32'(`PVL_XCORR_RESET_ACO) : 32'(`PVL_XCORR_RESET_DCO),
        32'h0000_FFFF},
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
    foreach (shadow_regs[i]) begin
      apb_expect(shadow_regs[i].addr, shadow_regs[i].value, shadow_regs[i].mask);
      pattern = register_stream.next();
      apb_write(shadow_regs[i].addr, pattern);
      apb_expect(shadow_regs[i].addr, pattern, shadow_regs[i].mask);
      apb_write(shadow_regs[i].addr, ~pattern);
      apb_expect(shadow_regs[i].addr, ~pattern, shadow_regs[i].mask);
    end

    $display("[%0d] byte strobes on register writes", cycle);
    apb_write(`PVL_REG_AGC_TARGET, 32'h0000_1234);
    apb_write(`PVL_REG_AGC_TARGET, 32'h0000_ABCD, 4'b0010);
    apb_expect(`PVL_REG_AGC_TARGET, 32'h0000_AB34, 32'h0000_FFFF);
    apb_write(`PVL_REG_AGC_TARGET, 32'h0000_00EF, 4'b0001);
    apb_expect(`PVL_REG_AGC_TARGET, 32'h0000_ABEF, 32'h0000_FFFF);
    foreach (shadow_regs[i]) apb_write(shadow_regs[i].addr, shadow_regs[i].value);
    foreach (shadow_regs[i]) apb_expect(shadow_regs[i].addr, shadow_regs[i].value, shadow_regs[i].mask);

    $display("[%0d] TIA gain table reset values", cycle);
    for (int g = 0; g < 64; g++) apb_expect(16'(`PVL_WIN_TIA_BASE + 4 * g), 32'h0000_4000, 32'h0000_FFFF);
    apb_write(`PVL_WIN_TIA_BASE + 16'h0004, 32'h0000_2345);
    apb_expect(`PVL_WIN_TIA_BASE + 16'h0004, 32'h0000_2345, 32'h0000_FFFF);
    apb_write(`PVL_WIN_TIA_BASE + 16'h0004, 32'h0000_4000);

    $display("[%0d] PSLVERR on unmapped addresses and read-only registers", cycle);
    unmapped = '{16'h001C, 16'h006C, 16'h0070, 16'h00FC, 16'h0148, 16'h01FC, 16'h0400, 16'h0FFC,
                 16'h3FFC, 16'h5000, 16'h7FFC, 16'h8400, 16'hC000, 16'hFFFC};
    foreach (unmapped[i]) begin
      apb_expect_error(1'b0, unmapped[i]);
      apb_expect_error(1'b1, unmapped[i]);
    end
    apb_expect_error(1'b0, 16'h0002);
    apb_expect_error(1'b1, 16'h0101);
    apb_expect_error(1'b0, `PVL_WIN_LUT_BASE + 16'h0013);
    apb_expect_error(1'b1, `PVL_REG_ID);
    apb_expect_error(1'b1, `PVL_REG_BUILD);
    apb_expect_error(1'b1, `PVL_REG_VERSION);
    apb_expect_error(1'b1, `PVL_REG_STATUS);
    apb_expect_error(1'b1, `PVL_REG_CNT_FRAMES);
    apb_expect(`PVL_REG_ID, `PVL_ID_VALUE);

    $display("[%0d] RAM windows: wait state, strobes and range", cycle);
    apb_access(1'b1, `PVL_WIN_LUT_BASE + 16'h0010, 32'h1234_5678, 4'hF, rdata, err, waits);
    if (err || waits != 1) fail($sformatf("LUT window write: PSLVERR %0d, %0d wait states", err, waits));
    apb_access(1'b0, `PVL_WIN_LUT_BASE + 16'h0010, 32'h0, 4'h0, rdata, err, waits);
    if (err || waits != 1 || rdata !== 32'h1234_5678)
      fail($sformatf("LUT window read: 0x%08h, PSLVERR %0d, %0d wait states", rdata, err, waits));
    apb_access(1'b0, `PVL_REG_ID, 32'h0, 4'h0, rdata, err, waits);
    if (waits != 0) fail($sformatf("register read took %0d wait states", waits));
    apb_access(1'b1, `PVL_WIN_LUT_BASE + 16'h0010, 32'h0, 4'h7, rdata, err, waits);
    if (!err || waits != 1)
      fail($sformatf("LUT window write with a partial strobe: PSLVERR %0d, %0d wait states", err,
                     waits));
    apb_expect(`PVL_WIN_LUT_BASE + 16'h0010, 32'h1234_5678);
    apb_write(`PVL_WIN_TABLE_BASE + 16'h0008, 32'hAAAA_5555);
    apb_expect(`PVL_WIN_TABLE_BASE + 16'h0008, 32'hAAAA_5555);
    apb_expect_error(1'b1, `PVL_WIN_TABLE_BASE + 16'h0008, 32'h0000_000B);
    apb_expect_error(1'b1, `PVL_WIN_TABLE_BASE + 16'h0008, 32'hF000_0000);
    apb_expect_error(1'b1, `PVL_WIN_TABLE_BASE + 16'h0008, 32'h0000_0000, 4'h1);
    apb_expect(`PVL_WIN_TABLE_BASE + 16'h0008, 32'hAAAA_5555);

    $display("[%0d] commit while disabled", cycle);
    apb_expect(`PVL_REG_CTRL, 32'h0, 32'h7);
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0000_0020);
    apb_write(`PVL_REG_CTRL, 32'h0000_0004);
    apb_expect(`PVL_REG_CTRL, 32'h0, 32'h6);
    wait_commit(CommitClocks + 200);
    apb_expect(`PVL_REG_STATUS, 32'h2, 32'h3);
    apb_expect(`PVL_REG_IRQ_STATUS, 32'h20, 32'hFF);
    repeat (2) @(posedge clk);
    if (irq !== 1'b1) fail("irq low with COMMIT_DONE set and enabled");
    apb_write(`PVL_REG_IRQ_STATUS, 32'h0000_0020);
    apb_expect(`PVL_REG_IRQ_STATUS, 32'h0, 32'hFF);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq high after the status was cleared");

    // Commit on an enabled idle link, which stays pending until the tagged sample drains
    $display("[%0d] commit while enabled and idle", cycle);
    apb_write(`PVL_REG_LLR_SCALE, 32'h0000_0180);
    apb_write(`PVL_REG_CTRL, 32'h0000_0001);
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    apb_expect(`PVL_REG_STATUS, 32'h1, 32'h1);
    apb_expect_error(1'b1, `PVL_REG_CTRL, 32'h0000_0005);
    apb_expect_error(1'b1, `PVL_REG_LLR_SCALE, 32'h0000_0200);
    apb_expect_error(1'b1, `PVL_WIN_LUT_BASE + 16'h0010, 32'h0);
    apb_expect_error(1'b1, `PVL_WIN_TABLE_BASE, 32'h0);
    apb_expect_error(1'b1, `PVL_WIN_TIA_BASE, 32'h0);
    apb_expect(`PVL_REG_LLR_SCALE, 32'h0000_0180, 32'h0000_FFFF);
    apb_expect(`PVL_REG_CTRL, 32'h1, 32'h7);
    wait_commit(CommitClocks + 200);
    apb_expect(`PVL_REG_STATUS, 32'h0, 32'h3);
    apb_write(`PVL_REG_LLR_SCALE, 32'h0000_0100);
    apb_expect(`PVL_REG_LLR_SCALE, 32'h0000_0100, 32'h0000_FFFF);
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0);
    apb_write(`PVL_REG_CTRL, 32'h0);
    apb_expect(`PVL_REG_CTRL, 32'h0, 32'h7);

    $display("[%0d] soft reset while idle", cycle);
    apb_write(`PVL_REG_CTRL, 32'h0000_0002);
    apb_expect(`PVL_REG_CTRL, 32'h0, 32'h2);
    apb_expect(`PVL_REG_ID, `PVL_ID_VALUE);
  endtask

  // Receiver programming for frame tests
  task automatic program_receiver();
    logic [31:0] word;
    $display("[%0d] programming the TIA gain table", cycle);
    for (int g = 0; g < 64; g++)
      apb_write(16'(`PVL_WIN_TIA_BASE + 4 * g), 32'(pvl_model_inverse_gain_q14(g)));
    write_config(`PVL_REG_GAIN_TIMING, {16'h0, 8'd32, 8'(gain_delay)});
    write_config(`PVL_REG_AGC_CTRL, {18'h0, 6'(pvl_model_frame_gain(0)), 8'h0});
    write_config(`PVL_REG_ADC_OFFSET, 32'(adc_offset));
    write_config(`PVL_REG_LUT_BIAS, AcoBuild ? 32'(aco_lut_bias) : 32'h0000_8000);
    if (llr_scale != 32'h100) write_config(`PVL_REG_LLR_SCALE, 32'(llr_scale));

    // Turn the SCO loop off on channels without SCO, so the model can follow every LLR
    sco_enabled = pvl_model_sco_ppm() != 0.0 || loop_always;
    write_config(`PVL_REG_EQ_CTRL, sco_enabled ? 32'h0000_0002 : 32'h0);
    eq_program();
    apb_write(`PVL_REG_IRQ_ENABLE, 32'h0000_00FF);
    if (uses_tables) begin
      $display("[%0d] loading tables into bank 1", cycle);
      for (int w = 0; w < 256; w++) begin
        word = '0;
        for (int e = 0; e < 8; e++) word[4*e+:4] = 4'(pvl_model_get_table_entry(w / 64, 8 * (w % 64) + e));
        apb_write(16'(`PVL_WIN_TABLE_BASE + 4 * w), word);
      end
      for (int w = 0; w < 256; w += 37) begin
        word = '0;
        for (int e = 0; e < 8; e++) word[4*e+:4] = 4'(pvl_model_get_table_entry(w / 64, 8 * (w % 64) + e));
        apb_expect(16'(`PVL_WIN_TABLE_BASE + 4 * w), word);
      end
      apb_write(`PVL_REG_TABLE_BANK, 32'h1);
    end
    if (lut_curve) begin
      $display("[%0d] inverse LED curve: LUT_BIAS 0x%04h, FINE_REF 0x%04h", cycle,
               pvl_model_lut_bias(), pvl_model_lut_fine_ref(0));
      write_config(`PVL_REG_LUT_BIAS, 32'(pvl_model_lut_bias()));
      write_config(`PVL_REG_FINE_REF, 32'(pvl_model_lut_fine_ref(0)));
    end
    if (uses_lut) begin
      $display("[%0d] LED LUT into bank 1", cycle);
      for (int i = 0; i < `PVL_LUT_ENTRIES; i++)
        apb_write(16'(`PVL_WIN_LUT_BASE + 4 * i), 32'(pvl_model_lut_word(i)));
      for (int i = 0; i < `PVL_LUT_ENTRIES; i += 97)
        apb_expect(16'(`PVL_WIN_LUT_BASE + 4 * i), 32'(pvl_model_lut_word(i)));
      write_config(`PVL_REG_LUT_CTRL, 32'h0000_0003);
    end
    if (calibrate) program_calibration();
    calibration_program();
    apb_write(`PVL_REG_CTRL, 32'h0000_0005);
    pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
    wait_commit(CommitClocks + 200);
  endtask

  // Wait for every frame's LLRs and report, changing the gain after each decoded header
  task automatic wait_outputs();
    longint last_sample;
    int gain_frame = 0;
    int code = pvl_model_frame_gain(0);
    last_sample = pvl_model_frame_end(num_frames - 1);
    while (adc_driven < last_sample + LFix + DrainClocks &&
           (llr_frames_done < num_frames || reports_seen < num_frames)) begin
      @(posedge clk);
      if (gain_frame + 1 < num_frames && headers_seen > gain_frame && edge_mode != EdgeGap) begin
        gain_frame++;
        if (pvl_model_frame_gain(gain_frame) != code) begin
          code = pvl_model_frame_gain(gain_frame);
          $display("[%0d] header of frame %0d seen, gain code %0d requested", cycle,
                   gain_frame - 1, code);
          write_config(`PVL_REG_AGC_CTRL, {18'h0, 6'(code), 8'h0});
          apb_write(`PVL_REG_CTRL, 32'h0000_0005);
        end
      end
    end
    if (count_misses) return;
    if (llr_frames_done < num_frames)
      fail($sformatf("only %0d of %0d frames completed on the LLR stream", llr_frames_done,
                     num_frames));
    if (reports_seen < num_frames)
      fail($sformatf("only %0d of %0d reports arrived", reports_seen, num_frames));
  endtask

  task automatic check_counters();
    logic [31:0] data;
    int passed = 0;
    int header_errors = 0;
    int llr_drops = 0;
    int rejects = 0;
    int report_drops = 0;
    int no_stats = 0;
    logic [7:0] events = 8'h21;
    for (int f = 0; f < num_frames; f++) begin
      if (frame_rpt_mode[f] == RptNone) rejects++;
      else if (frame_hdr_error[f] != 0) header_errors++;
      else passed++;
      if (frame_llr_mode[f] == LlrDrop) llr_drops++;
      if (frame_rpt_mode[f] == RptDiscard) report_drops++;
      if (frame_status_extra[f][`PVL_ST_NO_STATS]) no_stats++;
    end
    // A dropped candidate leaves no report either, but it is no reject
    rejects -= cand_drops;
    if (header_errors) events[1] = 1'b1;
    if (llr_drops) events[2] = 1'b1;
    if (report_drops) events[3] = 1'b1;
    if (rejects) events[6] = 1'b1;
    if (no_stats) events[7] = 1'b1;
    $display("[%0d] counters after the run", cycle);
    apb_expect(`PVL_REG_CNT_FRAMES, 32'(passed));
    apb_expect(`PVL_REG_CNT_HDR_ERR, 32'(header_errors));
    apb_expect(`PVL_REG_CNT_LLR_DROP, 32'(llr_drops));
    apb_expect(`PVL_REG_CNT_REJECT, 32'(rejects));
    apb_expect(`PVL_REG_CNT_RPT_DROP, 32'(report_drops));
    apb_expect(`PVL_REG_CNT_NO_STATS, 32'(no_stats));
    if (rejects != pvl_model_fixed_rejects())
      fail($sformatf("the bit-exact detection rejects %0d candidates, the scenario %0d",
                     pvl_model_fixed_rejects(), rejects));
    if (llr_drops != drops_seen)
      fail($sformatf("%0d abort beats on the LLR stream, %0d drops expected", drops_seen, llr_drops));
    apb_expect(`PVL_REG_CTRL, 32'h1, 32'h7);
    apb_expect(`PVL_REG_BACKGROUND, 32'(last_background));
    apb_expect(`PVL_REG_AMBIENT, 32'(last_ambient));
    apb_expect(`PVL_REG_FINE_OFFSET, {{16{last_fine[15]}}, last_fine});
    if (!sco_enabled) apb_expect(`PVL_REG_SCO_RATE, 32'h0);
    apb_expect(`PVL_REG_STAMP_LO, last_stamp[31:0]);
    apb_expect(`PVL_REG_STAMP_HI, last_stamp[63:32]);
    apb_expect(`PVL_REG_IRQ_STATUS, 32'(events), 32'h0000_00EF);
    apb_expect(`PVL_REG_CNT_CAND_DROP, 32'(cand_drops));
    apb_expect(`PVL_REG_IRQ_STATUS, cand_drops ? 32'h100 : 32'h0, 32'h0000_0100);
    if (irq !== 1'b1) fail("irq low with FRAME_DONE set and enabled");
    apb_expect(`PVL_REG_SAT_TOTAL, 32'(pvl_model_saturated_total()));
    apb_read(`PVL_REG_CNT_FALSE, data);
    $display("[%0d] false alarms: %0d counted, %0d in the model", cycle, data,
             pvl_model_fixed_false_alarms());
    if (check_false_alarms) begin
      if (data != 32'(pvl_model_fixed_false_alarms()))
        fail($sformatf("CNT_FALSE %0d, bit-exact detection counts %0d", data,
                       pvl_model_fixed_false_alarms()));
      apb_expect(`PVL_REG_IRQ_STATUS, data != 0 ? 32'h10 : 32'h0, 32'h0000_0010);
    end
    if (check_lfix) apb_expect(`PVL_REG_BUILD, 32'(SpecLFix) << 16, 32'hFFFF_0000);
  endtask

  // Take each scheduled commit at its sample and wait for it to drain
  task automatic run_commits();
    for (int i = 0; i < commit_at.size(); i++) begin
      while (adc_driven < commit_at[i]) @(posedge clk);
      $display("[%0d] commit at sample %0d: register 0x%03h set to 0x%04h", cycle, adc_driven,
               commit_reg[i], commit_value[i]);
      write_config(commit_reg[i], 32'(commit_value[i]));
      apb_write(`PVL_REG_CTRL, 32'h0000_0005);
      // The frame in flight ends before the gap in which the commit is taken, and
      // COMMIT_PENDING stays set while it is in flight
      if (i < commit_model_at.size()) begin
        logic [31:0] status;
        do begin
          apb_read(`PVL_REG_STATUS, status);
          if (!status[0] && adc_driven < commit_after[i]) begin
            fail($sformatf("commit done at sample %0d, before sample %0d of the frame in flight",
                           adc_driven, commit_after[i]));
            break;
          end
        end while (adc_driven < commit_model_at[i]);
      end
      pvl_model_set_register(int'(`PVL_REG_CTRL), 32'h5);
      wait_commit(30000);
    end
  endtask

  // Summary
  task automatic summary();
    $display("summary of %s:", test_name);
    $display("  frames %0d, LLR frames %0d, LLR beats %0d, reports %0d", num_frames,
             llr_frames_done, llr_beats_seen, reports_seen);
    $display("  hard decisions: %0d errors in %0d bits", bit_errors, bits_checked);
    if (lfix_checked > 0)
      $display("  L_FIX over %0d EOS beats: %0d to %0d clocks (specified %0d)", lfix_checked,
               lfix_min, lfix_max, LFix);
    if (fine_checked > 0)
      $display("  frame start: %0d of %0d outside 1/64 sample, worst %.4f", fine_misses,
               fine_checked, fine_worst);
    $display("  gain strobes %0d", gain_strobes);
    $display("  LLR beats checked bit for bit: %0d of %0d", exact_beats, llr_beats_seen);
    if (slip_checked > 0)
      $display("  net slips read from %0d EOS times, at most %0d from the true timing", slip_checked,
               slip_worst);
    if (evm_checked > 0)
      $display("  mean EVM of %0d reports, at most %.2f dB from the model", evm_checked, evm_worst);
    if (measure_slope) begin
      $display("  residual timing over %0d symbols: RMS %.5f sample, worst %.5f (target below %.5f)",
               slope_symbols, slope_symbols ? $sqrt(slope_square / slope_symbols) : 0.0,
               slope_worst, 1.0 / 32.0);
      $display("  LLR pairs: %0d used, %0d saturated or zero, mean magnitude %.1f",
               slope_points - slope_saturated, slope_saturated,
               slope_points > slope_saturated ? slope_magnitude / (2.0 * (slope_points - slope_saturated)) : 0.0);
      check_loop_error();
      if (slope_symbols == 0) fail("no symbol gave a residual timing measurement");
      else if ($sqrt(slope_square / slope_symbols) >= 1.0 / 32.0)
        fail($sformatf("residual timing error %.5f sample RMS, target below 1/32",
                       $sqrt(slope_square / slope_symbols)));
    end
    if (lut_curve) check_lut_gain();
    time_summary();
    eq_summary();
    for (int unit = 0; pvl_model_bitexact_unit(unit) >= 0; unit++)
      if (pvl_model_bitexact_unit(unit) < 2)
        $display("  model %s bit-exact for %s (%s)",
                 pvl_model_bitexact_unit(unit) ? "partly" : "not", pvl_model_bitexact_name(unit),
                 pvl_model_bitexact_note(unit));
    // The start target is a 99% figure, so it is judged only over 100 frames or more
    if (judge_start && fine_checked >= 100 && fine_misses * 100 > fine_checked)
      fail($sformatf("%0d of %0d frame starts outside 1/64 sample", fine_misses, fine_checked));
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $error("TEST FAILED: %s with %0d errors", test_name, errors);
  endtask

  // Main sequence
  initial begin
    void'($value$plusargs("test=%s", test_name));
    make_streams();
    void'($value$plusargs("llr_ready_pct=%d", llr_ready_pct));
    void'($value$plusargs("rpt_ready_pct=%d", rpt_ready_pct));
    void'($value$plusargs("model_seed=%d", model_seed));
    setup_scenario();

    rst_n = 1'b0;
    repeat (ResetClocks) @(posedge clk);
    rst_n <= 1'b1;
    $display("[%0d] reset released", cycle);

    if (test_name == "top_regs") begin
      // Access in the first clock after reset, and start the ADC behind it
      apb_expect(`PVL_REG_ID, `PVL_ID_VALUE);
      adc_running <= 1'b1;
      register_smoke();
      repeat (64) @(posedge clk);
    end else if (test_name == "top_time_target") begin
      repeat (3) @(posedge clk);
      run_time_target();
    end else if (test_name == "top_random") begin
      repeat (3) @(posedge clk);
      run_random();
    end else if (edge_test_owns()) begin
      repeat (3) @(posedge clk);
      run_edge_test();
    end else if (stress_test_owns()) begin
      repeat (3) @(posedge clk);
      run_stress_test();
    end else if (gaps_random_owns()) begin
      repeat (3) @(posedge clk);
      run_gaps_random();
    end else if (agc_owns()) begin
      repeat (3) @(posedge clk);
      run_agc_test();
    end else if (evm_report_owns()) begin
      repeat (3) @(posedge clk);
      run_evm_report_test();
    end else begin
      repeat (3) @(posedge clk);
      adc_running <= 1'b1;
      program_receiver();
      fork
        run_commits();
        frame_test_stimulus();
        record_test_stimulus();
        calibration_stimulus();
        frame_edges_stimulus();
      join_none
      wait_outputs();
      if (!count_misses) check_counters();
      frame_test_check();
      record_test_check();
      calibration_check();
      frame_edges_check();
    end
    summary();
    $finish;
  end

endmodule
