// LLR output unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_llr_out;

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int MIN_SLACK = 7;
  localparam int TAG_W = `PVL_STAG_W;

  // Clock, reset and cycle counter
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  logic [15:0] cycle_count = 16'hFE00;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    cycle_count <= cycle_count + 16'd1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // Device under test
  logic             flush = 1'b0;
  logic             hdr_done = 1'b0;
  logic             hdr_ok = 1'b0;
  logic [     63:0] hdr_bits = '0;
  logic             s_valid = 1'b0;
  logic [      3:0] s_count = '0;
  logic [     79:0] s_llrs = '0;
  logic             s_first = 1'b0;
  logic             s_last = 1'b0;
  logic [TAG_W-1:0] s_tag = '0;
  logic [     63:0] m_llr_tdata;
  logic [      7:0] m_llr_tkeep;
  logic [     15:0] m_llr_tuser;
  logic             m_llr_tlast;
  logic             m_llr_tvalid;
  logic             m_llr_tready = 1'b1;
  logic             ev_llr_drop;
  logic             llr_idle;

  pvl_llr_out dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .cycle_count (cycle_count),
      .hdr_done    (hdr_done),
      .hdr_ok      (hdr_ok),
      .hdr_bits    (hdr_bits),
      .s_valid     (s_valid),
      .s_count     (s_count),
      .s_llrs      (s_llrs),
      .s_first     (s_first),
      .s_last      (s_last),
      .s_tag       (s_tag),
      .m_llr_tdata (m_llr_tdata),
      .m_llr_tkeep (m_llr_tkeep),
      .m_llr_tuser (m_llr_tuser),
      .m_llr_tlast (m_llr_tlast),
      .m_llr_tvalid(m_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .ev_llr_drop (ev_llr_drop),
      .llr_idle    (llr_idle)
  );

  // Expected beats
  typedef struct {
    int frame;
    logic [63:0] data;
    logic [7:0] keep;
    logic [15:0] user;
    bit last;
    bit eos;
    logic [15:0] release_cycle;
  } beat_t;

  beat_t expected[$];
  int errors = 0;
  int beats_checked = 0;
  int releases_checked = 0;
  int aborts_seen = 0;
  int drops_seen = 0;
  int abort_license = 0;
  bit strict_release = 1'b1;
  // Release tags that have passed, or lie past any unpaused lead, when the symbol arrives
  bit passed_tags = 1'b0;
  int frame_number = 0;
  int nsym = 0;
  bit tready_random = 1'b0;
  int tready_percent = 100;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Model of the packing of one symbol
  byte pending_llrs[$];

  task automatic model_symbol(input int symbol, input logic [15:0] release_cycle);
    int total;
    int beats;
    total = pending_llrs.size();
    beats = (total == 0) ? 1 : (total + 7) / 8;
    for (int b = 0; b < beats; b++) begin
      beat_t beat;
      int bytes;
      bytes = (total - 8 * b > 8) ? 8 : total - 8 * b;
      beat.frame = frame_number;
      beat.data = '0;
      for (int i = 0; i < bytes; i++) beat.data[8*i+:8] = pending_llrs[8*b+i];
      beat.keep = (bytes == 8) ? 8'hFF : 8'((1 << bytes) - 1);
      beat.user = '0;
      beat.user[`PVL_TUSER_SOS] = (b == 0);
      beat.user[`PVL_TUSER_EOS] = (b == beats - 1);
      beat.user[`PVL_TUSER_SYMBOL] = 11'(symbol);
      beat.eos = (b == beats - 1);
      beat.last = beat.eos && (symbol == nsym - 1);
      beat.release_cycle = release_cycle;
      expected.push_back(beat);
    end
    pending_llrs.delete();
  endtask

  // Header of a new frame
  task automatic send_header(input int symbols, input bit ok, input bit sent = 1'b1);
    logic [63:0] bits;
    bits = {4'd1, 4'd0, 2'd0, 11'(symbols), 43'($urandom)};
    bits[31:0] = $urandom;
    bits[53:43] = 11'(symbols);
    @(posedge clk);
    hdr_done <= 1'b1;
    hdr_ok   <= ok;
    hdr_bits <= bits;
    @(posedge clk);
    hdr_done <= 1'b0;
    if (ok) nsym = symbols;
    if (ok && sent) begin
      beat_t beat;
      frame_number++;
      nsym = symbols;
      beat.frame = frame_number;
      beat.data = bits;
      beat.keep = 8'hFF;
      beat.user = 16'd1 << `PVL_TUSER_HEADER;
      beat.last = 1'b0;
      beat.eos = 1'b0;
      beat.release_cycle = 16'd0;
      expected.push_back(beat);
    end
  endtask

  // Drive one symbol of groups; a negative count draws random counts
  task automatic drive_symbol(input int symbol, input int groups, input int fixed_count,
                              input int slack, input bit every_clock, input bit record,
                              input int last_count = -1);
    logic [TAG_W-1:0] tag;
    logic [15:0] release_cycle;
    int counts[$];
    logic [79:0] group_llrs[$];
    int clocks;

    // Draw the groups and the clock of the last one
    clocks = 0;
    for (int g = 0; g < groups; g++) begin
      int count;
      logic [79:0] llrs;
      count = (fixed_count >= 0) ? fixed_count : $urandom_range(0, 10);
      if (count == 0 && g != groups - 1) count = 1 + (g % 10);
      if (g == groups - 1 && last_count >= 0) count = last_count;
      llrs = '0;
      for (int i = 0; i < count; i++) begin
        byte value;
        value = byte'($urandom_range(0, 254) - 127);
        llrs[8*i+:8] = value;
        if (record) pending_llrs.push_back(value);
      end
      counts.push_back(count);
      group_llrs.push_back(llrs);
      if (!every_clock && (g % 4) == 3) clocks++;
      clocks++;
    end
    release_cycle = cycle_count + 16'(clocks + slack + 1);
    if (record) model_symbol(symbol, release_cycle);

    tag = '0;
    tag[`PVL_STAG_TYPE] = `PVL_TYPE_DATA;
    tag[`PVL_STAG_SYMBOL] = 11'(symbol);
    tag[`PVL_STAG_RELEASE] = release_cycle;
    for (int g = 0; g < groups; g++) begin
      if (!every_clock && (g % 4) == 3) begin
        @(posedge clk);
        s_valid <= 1'b0;
      end
      @(posedge clk);
      s_valid <= 1'b1;
      s_count <= 4'(counts[g]);
      s_llrs  <= group_llrs[g];
      s_first <= (g == 0);
      s_last  <= (g == groups - 1);
      s_tag   <= tag;
    end
    @(posedge clk);
    s_valid <= 1'b0;
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while (!(llr_idle && expected.size() == 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf("not idle after %0d clocks, %0d beats still expected", limit, expected.size()
           ));
      expected.delete();
    end
  endtask

  // Random ready
  always @(posedge clk) begin
    if (tready_random) m_llr_tready <= ($urandom_range(0, 99) < tready_percent);
  end

  // Stream checker
  logic [15:0] presented_at;
  bit presented;
  int open_frame = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      presented <= 1'b0;
    end else begin
      if (ev_llr_drop) begin
        drops_seen++;
        abort_license++;
      end
      if (m_llr_tvalid && !presented) begin
        presented_at <= cycle_count;
        presented <= 1'b1;
      end
      if (m_llr_tvalid && m_llr_tready) begin
        logic [15:0] shown;
        shown = presented ? presented_at : cycle_count;
        presented <= 1'b0;
        if (m_llr_tuser[`PVL_TUSER_ABORT]) begin
          aborts_seen++;
          if (abort_license == 0) fail("abort beat without a drop or flush");
          else abort_license--;
          if (m_llr_tdata !== 64'd0 || m_llr_tkeep !== 8'd0 || !m_llr_tlast
              || m_llr_tuser !== (16'd1 << `PVL_TUSER_ABORT)) begin
            fail("malformed abort beat");
          end
          if (expected.size() != 0) begin
            int frame;
            frame = (open_frame >= 0) ? open_frame : expected[0].frame;
            while (expected.size() != 0 && expected[0].frame == frame) void'(expected.pop_front());
          end
          open_frame = -1;
        end else if (expected.size() == 0) begin
          fail($sformatf("unexpected beat %016x user %04x", m_llr_tdata, m_llr_tuser));
        end else begin
          beat_t beat;
          beat = expected.pop_front();
          open_frame = beat.last ? -1 : beat.frame;
          if (m_llr_tdata !== beat.data || m_llr_tkeep !== beat.keep || m_llr_tuser !== beat.user
              || m_llr_tlast !== beat.last) begin
            fail($sformatf(
                 "beat %016x keep %02x user %04x last %0d, expected %016x %02x %04x %0d",
                 m_llr_tdata,
                 m_llr_tkeep,
                 m_llr_tuser,
                 m_llr_tlast,
                 beat.data,
                 beat.keep,
                 beat.user,
                 beat.last
                 ));
          end
          if (beat.eos) begin
            if (strict_release && shown !== beat.release_cycle) begin
              fail($sformatf("EOS presented at %04x, release %04x", shown, beat.release_cycle));
            end
            if (!strict_release && !passed_tags && 16'(shown - beat.release_cycle) >= 16'h8000) begin
              fail($sformatf("EOS presented early at %04x, release %04x", shown, beat.release_cycle
                   ));
            end
            releases_checked++;
          end
          beats_checked++;
        end
      end
    end
  end

  // Header of a one-symbol frame whose only group follows in the next clock,
  // with tready high in the clock of hdr_done
  task automatic header_with_group(input int count, input bit sent);
    logic [63:0] bits;
    logic [79:0] llrs;
    logic [TAG_W-1:0] tag;
    logic [15:0] release_cycle;
    bits = {$urandom, $urandom};
    bits[53:43] = 11'd1;
    llrs = '0;
    for (int i = 0; i < count; i++) llrs[8*i+:8] = byte'($urandom_range(0, 254) - 127);
    @(posedge clk);
    hdr_done <= 1'b1;
    hdr_ok <= 1'b1;
    hdr_bits <= bits;
    m_llr_tready <= 1'b1;
    release_cycle = cycle_count + 16'd40;
    tag = '0;
    tag[`PVL_STAG_TYPE] = `PVL_TYPE_DATA;
    tag[`PVL_STAG_RELEASE] = release_cycle;
    @(posedge clk);
    hdr_done <= 1'b0;
    m_llr_tready <= 1'b0;
    s_valid <= 1'b1;
    s_count <= 4'(count);
    s_llrs <= llrs;
    s_first <= 1'b1;
    s_last <= 1'b1;
    s_tag <= tag;
    @(posedge clk);
    s_valid <= 1'b0;
    nsym = 1;
    if (sent) begin
      beat_t beat;
      frame_number++;
      beat.frame = frame_number;
      beat.data = bits;
      beat.keep = 8'hFF;
      beat.user = 16'd1 << `PVL_TUSER_HEADER;
      beat.last = 1'b0;
      beat.eos = 1'b0;
      beat.release_cycle = 16'd0;
      expected.push_back(beat);
      for (int i = 0; i < count; i++) pending_llrs.push_back(byte'(llrs[8*i+:8]));
      model_symbol(0, release_cycle);
    end
  endtask

  // Header of a frame of one-group symbols of nine LLRs, one a clock from the
  // clock after hdr_done, which the unit's group rule allows
  task automatic header_with_short_symbols(input int symbols);
    logic [63:0] bits;
    logic [79:0] llrs;
    logic [TAG_W-1:0] tag;
    logic [15:0] release_cycle;
    bits = {$urandom, $urandom};
    bits[53:43] = 11'(symbols);
    @(posedge clk);
    hdr_done <= 1'b1;
    hdr_ok   <= 1'b1;
    hdr_bits <= bits;
    release_cycle = cycle_count + 16'd60;
    tag = '0;
    tag[`PVL_STAG_TYPE] = `PVL_TYPE_DATA;
    tag[`PVL_STAG_RELEASE] = release_cycle;
    nsym = symbols;
    begin
      beat_t beat;
      frame_number++;
      beat.frame = frame_number;
      beat.data = bits;
      beat.keep = 8'hFF;
      beat.user = 16'd1 << `PVL_TUSER_HEADER;
      beat.last = 1'b0;
      beat.eos = 1'b0;
      beat.release_cycle = 16'd0;
      expected.push_back(beat);
    end
    for (int n = 0; n < symbols; n++) begin
      llrs = '0;
      for (int i = 0; i < 9; i++) begin
        llrs[8*i+:8] = byte'($urandom_range(0, 254) - 127);
        pending_llrs.push_back(byte'(llrs[8*i+:8]));
      end
      model_symbol(n, release_cycle);
      tag[`PVL_STAG_SYMBOL] = 11'(n);
      @(posedge clk);
      hdr_done <= 1'b0;
      s_valid <= 1'b1;
      s_count <= 4'd9;
      s_llrs <= llrs;
      s_first <= 1'b1;
      s_last <= 1'b1;
      s_tag <= tag;
    end
    @(posedge clk);
    s_valid <= 1'b0;
  endtask

  // Fill the buffer with a frame of two 321-beat symbols while the stream is
  // held, leaving the RAM one beat short of full behind the output register
  // and the three-beat read-ahead queue
  task automatic fill_held(input int symbols);
    @(posedge clk);
    m_llr_tready <= 1'b0;
    send_header(symbols, 1'b1);
    idle(20);
    drive_symbol(0, 321, 8, 100, 1'b1, 1'b1);
    idle(40);
    drive_symbol(1, 321, 8, 100, 1'b1, 1'b1);
    idle(20);
    if (dut.level_reg != `PVL_LLR_BUF_BEATS - 1) begin
      fail($sformatf(
           "buffer level %0d after the fill, expected %0d", dut.level_reg, `PVL_LLR_BUF_BEATS - 1));
    end
  endtask

  // One frame of symbols
  task automatic run_frame(input int symbols, input int fixed_count, input int groups,
                           input int slack, input bit every_clock);
    send_header(symbols, 1'b1);
    idle(20);
    for (int n = 0; n < symbols; n++) begin
      drive_symbol(n, groups, fixed_count, slack, every_clock, 1'b1);
      idle(1088 - groups * 5 / 4 > 40 ? 1088 - groups * 5 / 4 : 40);
    end
  endtask

  // Flush pulse, keeping the presented beat
  task automatic pulse_flush(input bit expect_abort);
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    #0.1;
    if (m_llr_tvalid) begin
      while (expected.size() > 1) void'(expected.pop_back());
    end else begin
      expected.delete();
    end
    if (expect_abort) abort_license++;
  endtask

  // Compare the abort beats and drops since a case began with their expected counts
  task automatic check_aborts_drops(input string after, input int aborts_before,
                                    input int drops_before, input int aborts,
                                    input int drops);
    if (aborts_seen != aborts_before + aborts || drops_seen != drops_before + drops) begin
      fail($sformatf("%0d aborts and %0d drops after %s, expected %0d and %0d",
                     aborts_seen - aborts_before, drops_seen - drops_before, after, aborts,
                     drops));
    end
  endtask

  initial begin
    int aborts_before;
    int drops_before;
    $display("tb_llr_out: packing, release, drop and flush");
    idle(3);
    @(posedge clk);
    rst_n <= 1'b1;
    idle(3);
    if (!llr_idle) fail("not idle after reset");

    // Packing for every group count
    for (int count = 0; count <= 10; count++) begin
      $display("packing with %0d LLRs a group", count);
      run_frame(2, count, (count == 0) ? 1 : 37, MIN_SLACK + (count % 3),
                (count <= 8) && (count % 2));
      wait_idle(4000);
    end

    // Random counts and the minimum release slack
    $display("random counts at the minimum release slack");
    run_frame(4, -1, 200, MIN_SLACK, 1'b0);
    wait_idle(4000);

    // Full 1024-QAM symbols at four groups in five clocks
    $display("1024-QAM symbols with tready high");
    run_frame(3, 10, 495, 40, 1'b0);
    wait_idle(4000);

    // Random back-pressure without overflow
    $display("random tready at 60 percent");
    strict_release = 1'b0;
    tready_percent = 60;
    tready_random  = 1'b1;
    run_frame(4, -1, 495, 100, 1'b0);
    run_frame(2, 10, 495, 100, 1'b0);
    wait_idle(20000);
    if (drops_seen != 0) fail("drop without overflow");

    // Overflow during a 1024-QAM symbol, then a clean frame
    $display("stall during 1024-QAM symbols, expecting a drop");
    tready_random = 1'b0;
    @(posedge clk);
    m_llr_tready <= 1'b0;
    aborts_before = aborts_seen;
    run_frame(3, 10, 495, 100, 1'b0);
    if (drops_seen != 1) fail($sformatf("%0d drops, expected 1", drops_seen));
    idle(200);
    @(posedge clk);
    m_llr_tready <= 1'b1;
    wait_idle(20000);
    if (aborts_seen != aborts_before + 1) fail("no abort beat after the drop");
    $display("clean frame after the drop");
    strict_release = 1'b1;
    run_frame(2, 8, 300, 60, 1'b0);
    wait_idle(4000);

    // Flush with a beat presented in the middle of a frame
    $display("flush with a beat presented");
    strict_release = 1'b0;
    aborts_before  = aborts_seen;
    send_header(3, 1'b1);
    idle(20);
    drive_symbol(0, 100, 6, 200, 1'b0, 1'b1);
    @(posedge clk);
    m_llr_tready <= 1'b0;
    idle(10);
    pulse_flush(1'b1);
    idle(30);
    if (!m_llr_tvalid) fail("presented beat withdrawn by the flush");
    @(posedge clk);
    m_llr_tready <= 1'b1;
    wait_idle(4000);
    if (aborts_seen != aborts_before + 1) fail("no abort beat after the flush");

    // Flush in the middle of a frame with tready high
    $display("flush in the middle of a frame");
    aborts_before = aborts_seen;
    send_header(3, 1'b1);
    idle(20);
    drive_symbol(0, 50, 8, 300, 1'b0, 1'b1);
    idle(20);
    pulse_flush(1'b1);
    wait_idle(4000);
    if (aborts_seen != aborts_before + 1) fail("no abort beat after the flush");

    // Flush between frames sends nothing
    $display("flush between frames");
    aborts_before = aborts_seen;
    pulse_flush(1'b0);
    idle(50);
    if (aborts_seen != aborts_before) fail("abort beat after a flush between frames");

    // A failed header sends nothing
    $display("failed header");
    send_header(2, 1'b0);
    drive_symbol(0, 30, 4, 50, 1'b0, 1'b0);
    idle(100);
    if (!llr_idle) fail("not idle after a failed header");

    // Empty last group after a whole number of beats
    $display("empty last group after whole beats");
    strict_release = 1'b1;
    send_header(2, 1'b1);
    idle(20);
    drive_symbol(0, 41, 8, MIN_SLACK, 1'b0, 1'b1, 0);
    idle(300);
    drive_symbol(1, 21, 4, MIN_SLACK, 1'b1, 1'b1, 0);
    wait_idle(4000);

    // A new header while a frame is open ends it with an abort
    $display("new header while a frame is open");
    aborts_before = aborts_seen;
    send_header(3, 1'b1);
    idle(20);
    drive_symbol(0, 60, -1, 50, 1'b0, 1'b1);
    idle(100);
    abort_license++;
    run_frame(1, 5, 80, 30, 1'b0);
    wait_idle(4000);
    if (aborts_seen != aborts_before + 1) fail("open frame not ended by an abort");

    // Too many short symbols waiting for release
    $display("release entries run out while the stream is stalled");
    strict_release = 1'b0;
    aborts_before  = aborts_seen;
    @(posedge clk);
    m_llr_tready <= 1'b0;
    send_header(30, 1'b1);
    idle(20);
    for (int n = 0; n < 24; n++) begin
      drive_symbol(n, 1, 0, 400, 1'b0, 1'b1);
      idle(10);
    end
    idle(50);
    @(posedge clk);
    m_llr_tready <= 1'b1;
    wait_idle(8000);
    if (aborts_seen != aborts_before + 1) fail("no abort after the release entries ran out");
    if (drops_seen != 2) fail($sformatf("%0d drops, expected 2", drops_seen));

    // A pause of the ADC port leaves a symbol's release tag behind by the time its
    // first group arrives, or wraps it far ahead: its EOS beat leaves at once
    $display("release tags passed or wrapped when the symbol arrives");
    strict_release = 1'b0;
    passed_tags = 1'b1;
    send_header(16, 1'b1);
    idle(20);
    for (int n = 0; n < 16; n++) begin
      int eos_before;
      int slack;
      slack = (n < 12) ? n - 10 : (n == 12) ? -40000 : (n == 13) ? 8200 : (n == 14) ? 30000 : -3;
      eos_before = releases_checked;
      drive_symbol(n, 4, 8, slack, 1'b1, 1'b1);
      idle(16);
      if (releases_checked != eos_before + 1)
        fail($sformatf("symbol %0d with release slack %0d: EOS beat not presented 16 clocks after its last group",
                       n, slack));
    end
    wait_idle(4000);
    passed_tags = 1'b0;

    // Reset in the middle of a frame
    $display("reset in the middle of a frame");
    strict_release = 1'b1;
    send_header(2, 1'b1);
    idle(20);
    drive_symbol(0, 300, 10, 400, 1'b0, 1'b1);
    @(posedge clk);
    rst_n <= 1'b0;
    idle(2);
    expected.delete();
    abort_license = 0;
    open_frame = -1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (m_llr_tvalid) fail("tvalid high after reset");
    run_frame(2, -1, 120, MIN_SLACK, 1'b0);
    wait_idle(4000);

    // A frame dropped at its header beat takes no group into the ring
    $display("header beat refused with a group in the same clock");
    strict_release = 1'b0;
    aborts_before  = aborts_seen;
    drops_before   = drops_seen;
    fill_held(2);
    header_with_group(6, 1'b0);
    idle(20);
    @(posedge clk);
    m_llr_tready <= 1'b1;
    wait_idle(4000);
    check_aborts_drops("a refused header", aborts_before, drops_before, 1, 1);

    // A group of a new frame waits behind the owed abort and its own header
    $display("group of a new frame while an abort is owed");
    strict_release = 1'b1;
    aborts_before  = aborts_seen;
    drops_before   = drops_seen;
    send_header(3, 1'b1);
    idle(20);
    drive_symbol(0, 30, 8, MIN_SLACK, 1'b0, 1'b1);
    idle(20);
    abort_license++;
    header_with_group(5, 1'b1);
    @(posedge clk);
    m_llr_tready <= 1'b1;
    wait_idle(4000);
    check_aborts_drops("a new header", aborts_before, drops_before, 1, 0);

    // Groups that find the ring full while it waits behind the owed abort
    // and header beats drop the frame instead of overrunning the ring
    $display("short symbols right after a new header while an abort is owed");
    strict_release = 1'b0;
    aborts_before  = aborts_seen;
    drops_before   = drops_seen;
    send_header(3, 1'b1);
    idle(20);
    drive_symbol(0, 30, 8, MIN_SLACK, 1'b0, 1'b1);
    idle(20);
    abort_license++;
    header_with_short_symbols(3);
    wait_idle(4000);
    check_aborts_drops("short symbols", aborts_before, drops_before, 2, 1);

    // Every frame ended during a stall with the buffer full owes its abort beat
    $display("six frames end while the buffer is full");
    strict_release = 1'b0;
    aborts_before  = aborts_seen;
    drops_before   = drops_seen;
    fill_held(3);
    drive_symbol(2, 4, 8, 100, 1'b1, 1'b1);
    idle(20);
    for (int f = 0; f < 5; f++) begin
      send_header(2, 1'b1, 1'b0);
      idle(10);
    end
    send_header(2, 1'b0);
    abort_license += 4;
    idle(20);
    @(posedge clk);
    m_llr_tready <= 1'b1;
    wait_idle(4000);
    check_aborts_drops("a stall", aborts_before, drops_before, 6, 2);
    // Past 255 owed abort beats the count saturates and never wraps
    $display("300 frames end while the buffer is full");
    aborts_before = aborts_seen;
    drops_before  = drops_seen;
    fill_held(3);
    drive_symbol(2, 4, 8, 100, 1'b1, 1'b1);
    idle(20);
    for (int f = 0; f < 300; f++) begin
      send_header(2, 1'b1, 1'b0);
      idle(4);
    end
    send_header(2, 1'b0);
    abort_license += 254;
    idle(20);
    if (dut.abort_count_reg != 8'd255) begin
      fail($sformatf("%0d abort beats owed, expected the count to hold at 255", dut.abort_count_reg
           ));
    end
    @(posedge clk);
    m_llr_tready <= 1'b1;
    wait_idle(8000);
    check_aborts_drops("a long stall", aborts_before, drops_before, 256, 2);
    $display("clean frame after the stall");
    strict_release = 1'b1;
    run_frame(2, 8, 120, 60, 1'b0);
    wait_idle(4000);

    $display("checked %0d beats, %0d releases, %0d aborts, %0d drops", beats_checked,
             releases_checked, aborts_seen, drops_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", errors);
    end
    $finish;
  end

endmodule
