// Statistics and report unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_stats_report;

  import "DPI-C" function int model_evm_qdb(
    input int count,
    input int sum,
    input int touched
  );
  import "DPI-C" function int model_snr_qdb(
    input int snr,
    input int touched
  );
  import "DPI-C" function int model_mean_evm(
    input int total,
    input int symbols,
    input int count
  );
  import "DPI-C" function int model_float_of(input longint unsigned energy);
  import "DPI-C" function int model_float_add(
    input int a,
    input int b
  );
  import "DPI-C" function longint unsigned model_snr_fixed(input int snr);
  import "DPI-C" function int model_mean_snr(
    input longint unsigned total,
    input int count
  );

`ifdef TB_ACO
  localparam int ACO_BUILD = 1;
`else
  localparam int ACO_BUILD = 0;
`endif
  localparam longint WATCHDOG_CYCLES = 2000000;
  localparam int BEATS = `PVL_RPT_BEATS;
  localparam int SCRUB_WAIT = 600;

  localparam logic [15:0] ST_OK = 16'h0001;
  localparam logic [15:0] ST_CRC = 16'h0002;
  localparam logic [15:0] ST_DROP = 16'h0008;
  localparam logic [15:0] ST_ABORT = 16'h0010;
  localparam logic [15:0] ST_NO_STATS = 16'h0020;
  localparam logic [15:0] ST_HDR_TIMEOUT = 16'h0040;

  // Clock and stimulus
  logic clk = 1'b0;
  always #0.9375 clk = ~clk;

  logic                   rst_n;
  logic                   flush;
  logic                   hdr_done;
  logic                   hdr_ok;
  logic [           63:0] hdr_bits;
  logic                   err_valid;
  logic [            8:0] err_k;
  logic [           37:0] err_energy;
  logic [`PVL_STAG_W-1:0] err_tag;
  logic                   eq_valid;
  logic [            8:0] eq_k;
  logic [           15:0] eq_snr;
  logic [`PVL_STAG_W-1:0] eq_tag;
  logic                   fr_valid;
  logic [           15:0] fr_status;
  logic [           63:0] fr_timestamp;
  logic [           31:0] fr_boundary;
  logic [           15:0] fr_fine;
  logic [           15:0] fr_rate;
  logic [           63:0] fr_header;
  logic [            5:0] gain_code;
  logic [           15:0] ambient;
  logic [           15:0] sat_frame;
  logic [           23:0] sco_rate;
  logic                   ev_slip;
  logic                   ev_insert;
  wire  [           63:0] m_rpt_tdata;
  wire  [            0:0] m_rpt_tuser;
  wire                    m_rpt_tlast;
  wire                    m_rpt_tvalid;
  logic                   m_rpt_tready;
  wire                    ev_rpt_discard;
  wire                    ev_no_stats;
  wire                    rpt_idle;

  pvl_stats_report #(
      .ACO_BUILD(ACO_BUILD)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .hdr_done      (hdr_done),
      .hdr_ok        (hdr_ok),
      .hdr_bits      (hdr_bits),
      .err_valid     (err_valid),
      .err_k         (err_k),
      .err_energy    (err_energy),
      .err_tag       (err_tag),
      .eq_valid      (eq_valid),
      .eq_k          (eq_k),
      .eq_snr        (eq_snr),
      .eq_tag        (eq_tag),
      .fr_valid      (fr_valid),
      .fr_status     (fr_status),
      .fr_timestamp  (fr_timestamp),
      .fr_boundary   (fr_boundary),
      .fr_fine       (fr_fine),
      .fr_rate       (fr_rate),
      .fr_header     (fr_header),
      .gain_code     (gain_code),
      .ambient       (ambient),
      .sat_frame     (sat_frame),
      .sco_rate      (sco_rate),
      .ev_slip       (ev_slip),
      .ev_insert     (ev_insert),
      .m_rpt_tdata   (m_rpt_tdata),
      .m_rpt_tuser   (m_rpt_tuser),
      .m_rpt_tlast   (m_rpt_tlast),
      .m_rpt_tvalid  (m_rpt_tvalid),
      .m_rpt_tready  (m_rpt_tready),
      .ev_rpt_discard(ev_rpt_discard),
      .ev_no_stats   (ev_no_stats),
      .rpt_idle      (rpt_idle)
  );

  // Cycle count and watchdog
  longint cyc = 0;
  int errors = 0;
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  typedef struct {
    logic [63:0] beats[BEATS];
    bit          aborted;
  } report_t;

  report_t        expected        [$];
  logic    [63:0] received        [$];
  int             reports_seen;
  int             discard_pulses;
  int             no_stats_pulses;

  // Report consumer, ready pattern chosen by the scenario
  int             ready_mode;
  always @(negedge clk) begin
    case (ready_mode)
      0: m_rpt_tready <= ($urandom % 100) < 70;
      1: m_rpt_tready <= 1'b0;
      3: m_rpt_tready <= !(m_rpt_tvalid && m_rpt_tlast);
      4: m_rpt_tready <= !(m_rpt_tvalid && (m_rpt_tlast || received.size() == BEATS - 2));
      default: m_rpt_tready <= 1'b1;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      received.delete();
    end else begin
      if (ev_rpt_discard) discard_pulses++;
      if (ev_no_stats) no_stats_pulses++;
      if (m_rpt_tvalid && m_rpt_tready) begin
        if (m_rpt_tuser[0]) begin
          if (m_rpt_tdata != 64'd0 || !m_rpt_tlast) begin
            $error("cycle %0d: malformed abort beat", cyc);
            errors++;
          end
        end
        received.push_back(m_rpt_tdata);
        if (m_rpt_tlast) begin
          check_report(m_rpt_tuser[0]);
          received.delete();
        end
      end
    end
  end

  task automatic check_report(input bit abort_beat);
    report_t e;
    int length;
    reports_seen++;
    if (expected.size() == 0) begin
      $error("cycle %0d: unexpected report of %0d beats", cyc, received.size());
      errors++;
      return;
    end
    e = expected.pop_front();
    length = abort_beat ? received.size() - 1 : received.size();
    if (abort_beat != e.aborted) begin
      $error("cycle %0d: report abort %0b, expected %0b", cyc, abort_beat, e.aborted);
      errors++;
    end
    if (!abort_beat && length != BEATS) begin
      $error("cycle %0d: report of %0d beats", cyc, length);
      errors++;
    end
    for (int b = 0; b < length && b < BEATS; b++) begin
      if (received[b] !== e.beats[b]) begin
        $error("cycle %0d: report beat %0d is %h, expected %h", cyc, b, received[b], e.beats[b]);
        errors++;
        break;
      end
    end
  endtask

  // Reference frame
  typedef struct {
    logic [15:0] status;
    logic [63:0] stamp;
    logic [31:0] boundary;
    logic [15:0] fine;
    logic [15:0] rate;
    logic [63:0] header;
    logic [5:0]  gain;
    logic [15:0] ambient;
    logic [15:0] sat;
    logic [23:0] sco;
    int          slips;
    int          inserts;
    bit          stats;
    int          symbols;
    int          error_sum[512];
    longint      exact_sum[512];
    bit          touched[512];
    int          snr[512];
  } frame_t;

  int frame_count;
  int slip_count;
  int insert_count;

  // Error energies are in 2^-32 units of the constellation energy, at most 2^37.
  localparam logic [37:0] ENERGY_MAX = 38'h20_0000_0000;
  localparam real ENERGY_UNIT = 4294967296.0;
  // A field may miss the exact -4 x EVM by its rounding and the stated bound.
  localparam real FIELD_BOUND = 0.5 + 0.09;
  localparam real MEAN_BOUND = 0.5 + 0.1;
  int  fields_checked;
  real worst_field_miss;
  real worst_mean_miss;

  // Draw an energy: zero, or any octave of the range
  function automatic logic [37:0] draw_energy();
    int octave;
    logic [37:0] energy;
    if ($urandom % 16 == 0) return 38'd0;
    octave = $urandom % 38;
    energy = (38'd1 << octave) | (({6'd0, $urandom} << 6 | 38'($urandom % 64)) & ((38'd1 << octave) - 1));
    return (energy > ENERGY_MAX) ? ENERGY_MAX : energy;
  endfunction

  task automatic add_energy(inout frame_t f, input int k, input logic [37:0] energy);
    f.error_sum[k] = model_float_add(f.error_sum[k], model_float_of(energy));
    f.exact_sum[k] += longint'(energy);
  endtask

  // Compare a field with the exact EVM of its mean error energy
  function automatic real exact_qdb(input real mean_energy);
    return -40.0 * $log10(mean_energy / ENERGY_UNIT);
  endfunction

  function automatic void check_field_accuracy(input int k, input logic [7:0] field,
                                               input real mean_energy);
    real exact;
    real miss;
    exact = (mean_energy > 0.0) ? exact_qdb(mean_energy) : 1.0e9;
    if (exact < 0.0) exact = 0.0;
    if (exact > 255.0) exact = 255.0;
    miss = real'(field) - exact;
    if (miss < 0.0) miss = -miss;
    fields_checked++;
    if (miss > worst_field_miss) worst_field_miss = miss;
    if (miss > FIELD_BOUND) begin
      $error("cycle %0d: EVM field of k %0d is %0d, exact %.3f quarter dB", cyc, k, field, exact);
      errors++;
    end
  endfunction

  function automatic void check_mean_accuracy(input logic [15:0] mean, input real mean_energy);
    real exact;
    real miss;
    exact = -exact_qdb(mean_energy);
    miss  = real'($signed(mean)) - exact;
    if (miss < 0.0) miss = -miss;
    if (miss > worst_mean_miss) worst_mean_miss = miss;
    if (miss > MEAN_BOUND) begin
      $error("cycle %0d: mean EVM is %0d, exact %.3f quarter dB", cyc, $signed(mean), exact);
      errors++;
    end
  endfunction

  function automatic report_t build_report(input frame_t f);
    report_t r;
    r.aborted  = 1'b0;
    r.beats[0] = {32'(frame_count), f.rate, f.status};
    r.beats[1] = f.stamp;
    r.beats[2] = {10'd0, f.gain, f.boundary, f.fine};
    r.beats[3] = f.header;
    r.beats[4] = {16'(f.inserts), 16'(f.slips), f.sat, f.ambient};
    r.beats[5] = {32'd0, {8{f.sco[23]}}, f.sco};
    if (f.stats) begin
      int error_total = 0;
      real exact_total = 0.0;
      longint unsigned snr_total = 0;
      int count = 0;
      for (int k = 0; k < 512; k++) begin
        if (f.touched[k] && (ACO_BUILD == 0 || k % 2 == 1)) begin
          error_total = model_float_add(error_total, f.error_sum[k]);
          exact_total += real'(f.exact_sum[k]);
          snr_total += model_snr_fixed(f.snr[k]);
          count++;
        end
      end
      r.beats[5][47:32] = 16'(model_mean_evm(error_total, f.symbols, count));
      r.beats[5][63:48] = 16'(model_mean_snr(snr_total, count));
      if (count > 0 && exact_total > 0.0) begin
        check_mean_accuracy(r.beats[5][47:32], exact_total / (real'(f.symbols) * real'(count)));
      end
    end
    for (int j = 0; j < 128; j++) begin
      r.beats[6+j] = 64'd0;
      for (int i = 0; i < 4; i++) begin
        int k = 4 * j + i;
        bit touched = f.stats && f.touched[k] && (ACO_BUILD == 0 || k % 2 == 1);
        r.beats[6+j][16*i+:8]   = 8'(model_snr_qdb(f.snr[k], touched));
        r.beats[6+j][16*i+8+:8] = 8'(model_evm_qdb(f.symbols, f.error_sum[k], touched));
        if (touched) begin
          check_field_accuracy(k, r.beats[6+j][16*i+8+:8], real'(f.exact_sum[k]) / real'(f.symbols));
        end
      end
    end
    return r;
  endfunction

  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic new_frame(output frame_t f);
    f.status = ST_OK;
    f.stamp = {$urandom, $urandom};
    f.boundary = $urandom;
    f.fine = 16'($urandom);
    f.rate = 16'($urandom);
    f.header = {$urandom, $urandom};
    f.gain = 6'($urandom);
    gain_code = f.gain;
    f.ambient = 16'($urandom);
    f.sat = 16'($urandom);
    f.sco = 24'($urandom);
    f.stats = 1'b0;
    f.symbols = 0;
    for (int k = 0; k < 512; k++) begin
      f.error_sum[k] = 0;
      f.exact_sum[k] = 0;
      f.touched[k] = 1'b0;
      f.snr[k] = 0;
    end
  endtask

  task automatic header_done(input bit ok, input bit expect_no_stats);
    int pulses_before = no_stats_pulses;
    @(negedge clk);
    hdr_done = 1'b1;
    hdr_ok   = ok;
    hdr_bits = {$urandom, $urandom};
    @(negedge clk);
    hdr_done = 1'b0;
    step(2);
    if ((no_stats_pulses - pulses_before) != int'(expect_no_stats)) begin
      $error("cycle %0d: ev_no_stats pulses %0d, expected %0d", cyc,
             no_stats_pulses - pulses_before, expect_no_stats);
      errors++;
    end
  endtask

  function automatic bit is_data(input int k);
    if (k == 0 || (k >= 17 && (k - 17) % 32 == 0)) return 1'b0;
    if (ACO_BUILD != 0 && k % 2 == 0) return 1'b0;
    return 1'b1;
  endfunction

  // One data symbol: SNR and error energy on each loaded subcarrier
  task automatic data_symbol(inout frame_t f, input int symbol, input bit collect,
                             input int stride);
    for (int k = 1; k < 512; k += stride) begin
      bit loaded = is_data(k) && (k % 7 != 3);
      logic [37:0] energy = draw_energy();
      logic [15:0] snr = ($urandom % 2 == 0) ? 16'($urandom % 65536) :
          {5'(6 + $urandom % 25), 11'($urandom % 2048)};
      @(negedge clk);
      eq_valid = 1'b1;
      eq_k = 9'(k);
      eq_snr = snr;
      eq_tag = '0;
      eq_tag[`PVL_STAG_TYPE] = `PVL_TYPE_DATA;
      eq_tag[`PVL_STAG_SYMBOL] = 11'(symbol);
      err_valid = loaded;
      err_k = 9'(k);
      err_energy = energy;
      err_tag = eq_tag;
      ev_slip = ($urandom % 50) == 0;
      ev_insert = ($urandom % 60) == 0;
      slip_count += ev_slip;
      insert_count += ev_insert;
      if (collect) begin
        f.snr[k] = snr;
        if (loaded) begin
          f.touched[k] = 1'b1;
          add_energy(f, k, energy);
          if (symbol + 1 > f.symbols) f.symbols = symbol + 1;
        end
      end
      if ($urandom % 5 == 0) begin
        @(negedge clk);
        eq_valid  = 1'b0;
        err_valid = 1'b0;
        ev_slip   = 1'b0;
        ev_insert = 1'b0;
      end
    end
    @(negedge clk);
    eq_valid  = 1'b0;
    err_valid = 1'b0;
    ev_slip   = 1'b0;
    ev_insert = 1'b0;
  endtask

  // End the frame; the report is expected unless it is to be discarded
  task automatic frame_valid(inout frame_t f, input bit sent);
    @(negedge clk);
    fr_valid = 1'b1;
    fr_status = f.status & ~ST_NO_STATS;
    fr_timestamp = f.stamp;
    fr_boundary = f.boundary;
    fr_fine = f.fine;
    fr_rate = f.rate;
    fr_header = f.header;
    // The AGC may already drive the next frame's code when the report is captured
    gain_code = 6'($urandom);
    ambient = f.ambient;
    sat_frame = f.sat;
    sco_rate = f.sco;
    frame_count++;
    f.slips = slip_count;
    f.inserts = insert_count;
    slip_count = 0;
    insert_count = 0;
    if (sent) expected.push_back(build_report(f));
    @(negedge clk);
    fr_valid = 1'b0;
  endtask

  // A complete frame with a good header
  task automatic good_frame(output frame_t f, input int nsym, input bit has_stats, input bit sent);
    new_frame(f);
    header_done(1'b1, !has_stats);
    f.stats = has_stats;
    if (!has_stats) f.status |= ST_NO_STATS;
    for (int n = 0; n < nsym; n++) data_symbol(f, n, has_stats, 1);
    step(10);
    frame_valid(f, sent);
  endtask

  task automatic wait_idle(input string where);
    int guard = 0;
    while (!(rpt_idle && !m_rpt_tvalid) && guard < 20000) begin
      step();
      guard++;
    end
    step(SCRUB_WAIT);
    if (expected.size() != 0) begin
      $error("%s: %0d reports missing", where, expected.size());
      errors++;
      expected.delete();
    end
  endtask

  task automatic check_discards(input int count, input string where);
    if (discard_pulses != count) begin
      $error("%s: %0d discards, expected %0d", where, discard_pulses, count);
      errors++;
    end
    discard_pulses = 0;
  endtask

  task automatic pulse_flush();
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  // Scenarios
  frame_t f1;
  frame_t f2;
  frame_t f3;
  frame_t f4;
  int sent_before;

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    hdr_done = 1'b0;
    hdr_ok = 1'b0;
    hdr_bits = '0;
    err_valid = 1'b0;
    err_k = '0;
    err_energy = '0;
    err_tag = '0;
    eq_valid = 1'b0;
    eq_k = '0;
    eq_snr = '0;
    eq_tag = '0;
    fr_valid = 1'b0;
    fr_status = '0;
    fr_timestamp = '0;
    fr_boundary = '0;
    fr_fine = '0;
    fr_rate = '0;
    fr_header = '0;
    gain_code = '0;
    ambient = '0;
    sat_frame = '0;
    sco_rate = '0;
    ev_slip = 1'b0;
    ev_insert = 1'b0;
    ready_mode = 2;
    frame_count = 0;
    slip_count = 0;
    insert_count = 0;
    step(3);
    rst_n = 1'b1;
    step(SCRUB_WAIT);

    $display("[%0d] report fields against the reference", cyc);
    for (int n = 0; n < 4; n++) begin
      ready_mode = n % 2 == 0 ? 2 : 0;
      good_frame(f1, 1 + $urandom % 4, 1'b1, 1'b1);
      wait_idle("fields");
    end
    check_discards(0, "fields");

    $display("[%0d] failed header and dropped frame", cyc);
    new_frame(f1);
    header_done(1'b0, 1'b0);
    f1.status = ST_CRC;
    frame_valid(f1, 1'b1);
    wait_idle("failed header");
    new_frame(f1);
    header_done(1'b0, 1'b0);
    f1.status = ST_HDR_TIMEOUT;
    frame_valid(f1, 1'b1);
    wait_idle("header timeout");
    new_frame(f1);
    header_done(1'b1, 1'b0);
    f1.stats = 1'b1;
    data_symbol(f1, 0, 1'b1, 1);
    data_symbol(f1, 1, 1'b1, 3);
    f1.status = ST_OK | ST_DROP;
    frame_valid(f1, 1'b1);
    wait_idle("dropped frame");

    $display("[%0d] back-to-back updates of one word", cyc);
    new_frame(f1);
    header_done(1'b1, 1'b0);
    f1.stats = 1'b1;
    begin
      static int pattern[$] = '{5, 5, 5, 5, 6, 5, 7, 5, 8, 8, 9, 5, 10, 11, 12, 5, 5, 13, 5};
      for (int rep = 0; rep < 3; rep++) begin
        foreach (pattern[p]) begin
          automatic logic [37:0] energy = draw_energy();
          automatic int k = pattern[p];
          @(negedge clk);
          err_valid = 1'b1;
          err_k = 9'(k);
          err_energy = energy;
          err_tag = '0;
          err_tag[`PVL_STAG_TYPE] = `PVL_TYPE_DATA;
          err_tag[`PVL_STAG_SYMBOL] = 11'(rep);
          f1.touched[k] = 1'b1;
          add_energy(f1, k, energy);
          f1.symbols = rep + 1;
          if (rep == 2 && p % 3 == 0) begin
            @(negedge clk);
            err_valid = 1'b0;
          end
        end
      end
      @(negedge clk);
      err_valid = 1'b0;
    end
    step(10);
    frame_valid(f1, 1'b1);
    wait_idle("hazard");

    $display("[%0d] largest error sums", cyc);
    new_frame(f1);
    header_done(1'b1, 1'b0);
    f1.stats = 1'b1;
    // Fill two words and the total to their largest exponents over the
    // largest frame (symbol numbers up to 2046)
    for (int n = 0; n < 2047; n++) begin
      for (int lane = 0; lane < 2; lane++) begin
        automatic int k = lane ? 35 : 33;
        automatic logic [37:0] energy = (n == 2046 && lane == 1) ? 38'd356 : ENERGY_MAX;
        @(negedge clk);
        err_valid = 1'b1;
        err_k = 9'(k);
        err_energy = energy;
        err_tag = '0;
        err_tag[`PVL_STAG_TYPE] = `PVL_TYPE_DATA;
        err_tag[`PVL_STAG_SYMBOL] = 11'(n);
        f1.touched[k] = 1'b1;
        add_energy(f1, k, energy);
        f1.symbols = n + 1;
      end
    end
    @(negedge clk);
    err_valid = 1'b0;
    step(5);
    frame_valid(f1, 1'b1);
    wait_idle("largest sums");

    $display("[%0d] EVM at the top of the range", cyc);
    new_frame(f1);
    header_done(1'b1, 1'b0);
    f1.stats = 1'b1;
    for (int n = 0; n < 700; n++) begin
      for (int lane = 0; lane < 2; lane++) begin
        automatic int k = lane ? 11 : 9;
        automatic logic [37:0] energy = (lane == 1 && n == 350) ? 38'd1 : 38'd0;
        @(negedge clk);
        err_valid = 1'b1;
        err_k = 9'(k);
        err_energy = energy;
        err_tag = '0;
        err_tag[`PVL_STAG_TYPE] = `PVL_TYPE_DATA;
        err_tag[`PVL_STAG_SYMBOL] = 11'(n);
        f1.touched[k] = 1'b1;
        add_energy(f1, k, energy);
        f1.symbols = n + 1;
      end
    end
    @(negedge clk);
    err_valid = 1'b0;
    step(5);
    frame_valid(f1, 1'b1);
    wait_idle("EVM range");

    $display("[%0d] second header before the report moves the bank", cyc);
    new_frame(f1);
    header_done(1'b1, 1'b0);
    data_symbol(f1, 0, 1'b0, 5);
    header_done(1'b1, 1'b0);
    f1.stats = 1'b1;
    data_symbol(f1, 0, 1'b1, 1);
    frame_valid(f1, 1'b1);
    wait_idle("second header");

    $display("[%0d] discarded report gives its bank back", cyc);
    ready_mode = 1;
    new_frame(f1);
    header_done(1'b0, 1'b0);
    f1.status = ST_CRC;
    frame_valid(f1, 1'b1);
    good_frame(f2, 1, 1'b1, 1'b1);
    good_frame(f3, 1, 1'b1, 1'b0);
    step(20);
    check_discards(1, "discard with bank");
    ready_mode = 2;
    wait_idle("discard with bank");
    good_frame(f4, 1, 1'b1, 1'b1);
    ready_mode = 1;
    good_frame(f1, 1, 1'b1, 1'b1);
    ready_mode = 2;
    wait_idle("banks after discard");

    $display("[%0d] ready held low across three back-to-back frames", cyc);
    ready_mode = 1;
    good_frame(f1, 2, 1'b1, 1'b1);
    good_frame(f2, 2, 1'b1, 1'b1);
    good_frame(f3, 2, 1'b0, 1'b0);
    step(20);
    check_discards(1, "three frames");
    step(20000);
    ready_mode = 0;
    wait_idle("three frames");
    good_frame(f4, 3, 1'b1, 1'b1);
    wait_idle("bank reused");

    $display("[%0d] no free bank while the queue drains", cyc);
    ready_mode = 1;
    good_frame(f1, 1, 1'b1, 1'b1);
    good_frame(f2, 1, 1'b1, 1'b1);
    new_frame(f3);
    header_done(1'b1, 1'b1);
    f3.status |= ST_NO_STATS;
    data_symbol(f3, 0, 1'b0, 1);
    ready_mode = 2;
    while (expected.size() != 0) step();
    frame_valid(f3, 1'b1);
    wait_idle("no stats");
    check_discards(0, "no stats");

    $display("[%0d] last beat stalled while the next report waits", cyc);
    ready_mode = 4;
    good_frame(f1, 2, 1'b1, 1'b1);
    good_frame(f2, 2, 1'b1, 1'b1);
    while (!(m_rpt_tvalid && received.size() == BEATS - 2)) step();
    step(400);
    ready_mode = 2;
    wait_idle("stalled last beat");
    good_frame(f3, 1, 1'b1, 1'b1);
    good_frame(f4, 1, 1'b1, 1'b1);
    wait_idle("banks after stalled last beat");
    check_discards(0, "stalled last beat");

    $display("[%0d] flush with a stalled beat and a waiting report", cyc);
    ready_mode = 1;
    good_frame(f1, 1, 1'b1, 1'b1);
    good_frame(f2, 1, 1'b1, 1'b0);
    step(50);
    expected[0].aborted = 1'b1;
    pulse_flush();
    step(3);
    if (!m_rpt_tvalid || m_rpt_tuser[0]) begin
      $error("stalled beat not held through the flush");
      errors++;
    end
    ready_mode = 2;
    step(5);
    check_discards(1, "flush stalled");
    wait_idle("flush stalled");

    $display("[%0d] flush between beats, abort beat in the next clock", cyc);
    ready_mode = 2;
    good_frame(f1, 1, 1'b1, 1'b1);
    while (received.size() < 20) step();
    while (m_rpt_tvalid) step();
    expected[0].aborted = 1'b1;
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    if (!m_rpt_tvalid || !m_rpt_tuser[0] || !m_rpt_tlast) begin
      $error("cycle %0d: abort beat not presented in the clock after the flush", cyc);
      errors++;
    end
    wait_idle("flush between beats");

    $display("[%0d] flush during the mean scan", cyc);
    ready_mode = 2;
    good_frame(f1, 1, 1'b1, 1'b1);
    while (received.size() < 5) step();
    step(100);
    expected[0].aborted = 1'b1;
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    if (!m_rpt_tvalid || !m_rpt_tuser[0]) begin
      $error("cycle %0d: no abort beat after a flush in the mean scan", cyc);
      errors++;
    end
    wait_idle("flush in scan");
    good_frame(f2, 1, 1'b1, 1'b1);
    wait_idle("after flush in scan");

    $display("[%0d] flush during collection, then the aborted frame reports", cyc);
    new_frame(f1);
    header_done(1'b1, 1'b0);
    data_symbol(f1, 0, 1'b0, 2);
    pulse_flush();
    f1.status = ST_OK | ST_ABORT;
    frame_valid(f1, 1'b1);
    wait_idle("flush collecting");
    good_frame(f2, 2, 1'b1, 1'b1);
    wait_idle("after flush");

    $display("[%0d] flush on the last beat ends no report", cyc);
    ready_mode = 2;
    ready_mode = 3;
    good_frame(f1, 1, 1'b1, 1'b1);
    while (!(m_rpt_tvalid && m_rpt_tlast)) step();
    ready_mode = 1;
    pulse_flush();
    ready_mode = 2;
    wait_idle("flush on last");

    $display("[%0d] reset in mid-report", cyc);
    ready_mode = 0;
    good_frame(f1, 1, 1'b1, 1'b0);
    step(300);
    @(negedge clk);
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    if (m_rpt_tvalid) begin
      $error("tvalid after reset");
      errors++;
    end
    frame_count  = 0;
    slip_count   = 0;
    insert_count = 0;
    step(SCRUB_WAIT);
    good_frame(f1, 2, 1'b1, 1'b1);
    wait_idle("after reset");
    check_discards(0, "end");

    step(20);
    $display("[%0d] %0d reports received", cyc, reports_seen);
    $display("[%0d] %0d EVM fields within %.3f of exact, worst %.3f, worst mean %.3f", cyc,
             fields_checked, FIELD_BOUND, worst_field_miss, worst_mean_miss);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d mismatches", errors);
    $finish;
  end

endmodule
