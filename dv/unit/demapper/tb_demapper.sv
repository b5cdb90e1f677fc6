// Demapper unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_demapper;

  parameter ACO_BUILD = 0;

  import "DPI-C" function int dm_model_llr(
    input int b,
    input int axis,
    input int l,
    input int x,
    input int snr,
    input int scale
  );
  import "DPI-C" function int dm_model_search_mismatches();
  import "DPI-C" function int dm_model_weight_mismatches();
  import "DPI-C" function longint dm_model_error(
    input int b,
    input int re,
    input int im
  );

  localparam int LATENCY = 20;
  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int HDR_SUBCARRIERS = 64 * (ACO_BUILD ? 3 : 7);
  localparam int TAG_W = `PVL_STAG_W;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // Device under test
  logic                  flush = 1'b0;
  logic [`PVL_CFG_W-1:0] cfg_new = '0;
  logic [`PVL_CFG_W-1:0] cfg_old = '0;
  logic                  cfg_epoch = 1'b0;
  logic                  hdr_done = 1'b0;
  logic                  hdr_ok = 1'b0;
  logic [          63:0] hdr_bits = '0;
  logic                  tbl_wr = 1'b0;
  logic                  tbl_rd = 1'b0;
  logic [           7:0] tbl_addr = '0;
  logic [          31:0] tbl_wdata = '0;
  logic [          31:0] tbl_rdata;
  logic                  s_valid = 1'b0;
  logic [           8:0] s_k = '0;
  logic [          15:0] s_re = '0;
  logic [          15:0] s_im = '0;
  logic [          15:0] s_snr = '0;
  logic                  s_first = 1'b0;
  logic                  s_last = 1'b0;
  logic [     TAG_W-1:0] s_tag = '0;
  logic                  m_valid;
  logic [           3:0] m_count;
  logic [          79:0] m_llrs;
  logic                  m_first;
  logic                  m_last;
  logic [     TAG_W-1:0] m_tag;
  logic                  hdr_llr_valid;
  logic [           7:0] hdr_llr;
  logic [           5:0] hdr_llr_index;
  logic                  hdr_llr_last;
  logic                  err_valid;
  logic [           8:0] err_k;
  logic [          37:0] err_energy;
  logic [     TAG_W-1:0] err_tag;

  pvl_demapper #(
      .ACO_BUILD(ACO_BUILD)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cfg_new      (cfg_new),
      .cfg_old      (cfg_old),
      .cfg_epoch    (cfg_epoch),
      .hdr_done     (hdr_done),
      .hdr_ok       (hdr_ok),
      .hdr_bits     (hdr_bits),
      .tbl_wr       (tbl_wr),
      .tbl_rd       (tbl_rd),
      .tbl_addr     (tbl_addr),
      .tbl_wdata    (tbl_wdata),
      .tbl_rdata    (tbl_rdata),
      .s_valid      (s_valid),
      .s_k          (s_k),
      .s_re         (s_re),
      .s_im         (s_im),
      .s_snr        (s_snr),
      .s_first      (s_first),
      .s_last       (s_last),
      .s_tag        (s_tag),
      .m_valid      (m_valid),
      .m_count      (m_count),
      .m_llrs       (m_llrs),
      .m_first      (m_first),
      .m_last       (m_last),
      .m_tag        (m_tag),
      .hdr_llr_valid(hdr_llr_valid),
      .hdr_llr      (hdr_llr),
      .hdr_llr_index(hdr_llr_index),
      .hdr_llr_last (hdr_llr_last),
      .err_valid    (err_valid),
      .err_k        (err_k),
      .err_energy   (err_energy),
      .err_tag      (err_tag)
  );

  // Reference state
  int unsigned table_words[2][256];
  int mod_value = 0;
  int table_index = 0;
  int nsym = 0;
  int errors = 0;
  int groups_checked = 0;
  int headers_checked = 0;
  int errs_checked = 0;
  int reads_checked = 0;
  int retries_seen = 0;
  bit old_traffic = 1'b0;
  bit window_enable = 1'b0;
  bit window_writes = 1'b0;

  typedef struct {
    int cycle;
    int count;
    logic [79:0] llrs;
    bit first;
    bit last;
    logic [TAG_W-1:0] tag;
  } group_t;

  typedef struct {
    int cycle;
    int llr;
    int index;
    bit last;
  } header_t;

  typedef struct {
    int cycle;
    int k;
    longint energy;
    bit exact_valid;
    real exact;
    logic [TAG_W-1:0] tag;
  } error_t;

  group_t  expected_groups [$];
  header_t expected_headers[$];
  error_t  expected_errors [$];

  // Report a mismatch
  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Configuration fields
  function automatic int scale_of(input bit epoch);
    logic [`PVL_CFG_W-1:0] cfg;
    cfg = (epoch == cfg_epoch) ? cfg_new : cfg_old;
    return int'(cfg[`PVL_CFG_LLR_SCALE]);
  endfunction

  function automatic int bank_of(input bit epoch);
    logic [`PVL_CFG_W-1:0] cfg;
    cfg = (epoch == cfg_epoch) ? cfg_new : cfg_old;
    return int'(cfg[`PVL_CFG_TABLE_BANK]);
  endfunction

  function automatic bit is_data_subcarrier(input int k);
    bit active;
    active = (k != 0) && (ACO_BUILD == 0 || (k % 2) == 1);
    return active && (k % 32 != 17);
  endfunction

  function automatic int table_entry(input int bank, input int table_id, input int k);
    int unsigned word;
    int entry;
    word  = table_words[bank][table_id*64+k/8];
    entry = (word >> (4 * (k % 8))) & 15;
    return (entry > 10) ? 0 : entry;
  endfunction

  // Draw one coordinate: near a point, inside the grid, anywhere, or a corner value
  int corner_values[] = '{-32768, 32767, 0, 1, -1, 4096, -4096, 2896, -2896, 8192, -8192, 16384};

  function automatic int draw_coordinate(input int b, input int axis);
    int  m;
    int  levels;
    int  level;
    real point;
    int  pick;
    m    = (axis == 0) ? (b + 1) / 2 : b / 2;
    pick = $urandom_range(0, 19);
    if (pick < 8 && m > 0) begin
      real energy;
      energy = ((4.0 ** ((b + 1) / 2) - 1.0) + (4.0 ** (b / 2) - 1.0)) / 3.0;
      levels = 1 << m;
      level  = $urandom_range(0, levels - 1);
      point  = (2.0 * level - levels + 1) / $sqrt(energy) * 4096.0;
      return int'(point) + $urandom_range(0, 600) - 300;
    end else if (pick < 14) begin
      return $urandom_range(0, 12288) - 6144;
    end else if (pick < 18) begin
      return $urandom_range(0, 65535) - 32768;
    end else begin
      return corner_values[$urandom_range(0, corner_values.size()-1)];
    end
  endfunction

  // Draw a coordinate a few LSBs from a point, and give the point
  // Energies in 2^-32 units, the decided point within 0.9 x 2^-16 of the ideal one
  localparam real POINT_BOUND = 0.9;
  bit near_points;
  int exact_checked;

  function automatic int near_coordinate(input int b, input int axis, output real ideal);
    int  m;
    int  levels;
    real energy;
    m = (axis == 0) ? (b + 1) / 2 : b / 2;
    ideal = 0.0;
    if (m > 0) begin
      energy = ((4.0 ** ((b + 1) / 2) - 1.0) + (4.0 ** (b / 2) - 1.0)) / 3.0;
      levels = 1 << m;
      ideal  = (2.0 * $urandom_range(0, levels - 1) - levels + 1) / $sqrt(energy) * 4096.0;
    end
    return int'(ideal) + $urandom_range(0, 6) - 3;
  endfunction

  // Convert a Q10.6 SNR to the SNR float (exact below 2^12)
  function automatic int float_of_q106(int value);
    int position;
    if (value == 0) return 0;
    position = $clog2(value + 1) - 1;
    if (position <= 11) return ((position + 2) << 11) | ((value << (11 - position)) & 2047);
    return ((position + 2) << 11) | ((value >> (position - 11)) & 2047);
  endfunction

  function automatic int draw_snr();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick == 0) return ($urandom_range(0, 1) == 0) ? 0 : 65535;
    if (pick < 4) return $urandom_range(0, 65535);
    if (pick < 7) return float_of_q106($urandom_range(64, 2048));
    return float_of_q106($urandom_range(1, 4095));
  endfunction

  // Expected outputs of one bin
  task automatic expect_bin(input int k, input int re, input int im, input int snr,
                            input logic [TAG_W-1:0] tag, input bit first, input bit last,
                            inout bit first_pending, inout int header_count,
                            input bit exact_valid = 1'b0, input real exact = 0.0);
    int kind;
    int symbol;
    int scale;
    int b;
    bit data_sub;
    int due;
    kind     = int'(tag[`PVL_STAG_TYPE]);
    symbol   = int'(tag[`PVL_STAG_SYMBOL]);
    scale    = scale_of(tag[`PVL_STAG_EPOCH]);
    data_sub = is_data_subcarrier(k);
    due      = cycle + LATENCY + 1;
    if (first) begin
      header_count  = 0;
      first_pending = 1'b1;
    end
    if (kind == `PVL_TYPE_HEADER) begin
      if (data_sub && header_count < HDR_SUBCARRIERS) begin
        header_t h;
        h.cycle = due;
        h.llr   = -dm_model_llr(1, 0, 0, re, snr, scale);
        h.index = header_count % 64;
        h.last  = (header_count == HDR_SUBCARRIERS - 1);
        expected_headers.push_back(h);
      end
      if (data_sub) header_count++;
    end else if (kind == `PVL_TYPE_DATA && symbol < nsym) begin
      if (mod_value != 0) b = mod_value;
      else b = table_entry(bank_of(tag[`PVL_STAG_EPOCH]), table_index, k);
      if ((data_sub && b > 0) || last) begin
        group_t g;
        int lane;
        int bits_re;
        g.cycle = due;
        g.count = (data_sub && b > 0) ? b : 0;
        g.llrs  = '0;
        bits_re = (b + 1) / 2;
        for (lane = 0; lane < g.count; lane++) begin
          int value;
          if (lane < bits_re) value = dm_model_llr(b, 0, lane, re, snr, scale);
          else value = dm_model_llr(b, 1, lane - bits_re, im, snr, scale);
          g.llrs[lane*8+:8] = value[7:0];
        end
        g.first = first_pending;
        g.last = last;
        g.tag = tag;
        first_pending = 1'b0;
        expected_groups.push_back(g);
      end
      if (data_sub && b > 0) begin
        error_t e;
        e.cycle = due;
        e.k = k;
        e.energy = dm_model_error(b, re, im);
        e.exact_valid = exact_valid && b == mod_value;
        e.exact = exact;
        e.tag = tag;
        expected_errors.push_back(e);
      end
    end
  endtask

  // Drive one symbol; pace 0 is four bins in five clocks, 1 every clock, 2 random
  task automatic drive_symbol(input int kind, input int symbol, input bit epoch, input int pace,
                              input int stop_at);
    logic [TAG_W-1:0] tag;
    bit first_pending;
    int header_count;
    int k;
    int b_hint;
    real exact;
    tag = '0;
    tag[`PVL_STAG_EPOCH] = epoch;
    tag[`PVL_STAG_FRAME] = 2'($urandom_range(0, 3));
    tag[`PVL_STAG_TYPE] = 3'(kind);
    tag[`PVL_STAG_SYMBOL] = 11'(symbol);
    tag[`PVL_STAG_BULK] = 16'($urandom);
    tag[`PVL_STAG_RELEASE] = 16'($urandom);
    first_pending = 1'b0;
    header_count = 0;
    b_hint = (mod_value != 0) ? mod_value : $urandom_range(1, 10);
    for (k = 1; k <= 511; k++) begin
      int re;
      int im;
      int snr;
      if (k == stop_at) return;
      if ((pace == 0 && (k % 4) == 0) || (pace == 2 && $urandom_range(0, 3) == 0)) begin
        @(posedge clk);
        s_valid <= 1'b0;
      end
      if (near_points) begin
        real ideal_re;
        real ideal_im;
        re = near_coordinate(b_hint, 0, ideal_re);
        im = near_coordinate(b_hint, 1, ideal_im);
        exact = (16.0 * (re - ideal_re)) ** 2 + (16.0 * (im - ideal_im)) ** 2;
      end else begin
        re = draw_coordinate(b_hint, 0);
        im = draw_coordinate(b_hint, 1);
      end
      snr = draw_snr();
      @(posedge clk);
      s_valid <= 1'b1;
      s_k     <= 9'(k);
      s_re    <= 16'(re);
      s_im    <= 16'(im);
      s_snr   <= 16'(snr);
      s_first <= (k == 1);
      s_last  <= (k == 511);
      s_tag   <= tag;
      expect_bin(k, int'($signed(16'(re))), int'($signed(16'(im))), snr, tag, k == 1, k == 511,
                 first_pending, header_count, near_points, exact);
    end
    @(posedge clk);
    s_valid <= 1'b0;
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Latch a header
  task automatic send_header(input int modulation, input int table_id, input int symbols,
                             input bit ok);
    @(posedge clk);
    hdr_done <= 1'b1;
    hdr_ok   <= ok;
    hdr_bits <= {4'd1, 4'(modulation), 2'(table_id), 11'(symbols), 43'($urandom)};
    @(posedge clk);
    hdr_done <= 1'b0;
    if (ok) begin
      mod_value   = modulation;
      table_index = table_id;
      nsym        = symbols;
    end else begin
      nsym = 0;
    end
  endtask

  // Commit a new configuration
  task automatic commit(input int scale, input int bank);
    @(posedge clk);
    cfg_old <= cfg_new;
    cfg_new[`PVL_CFG_LLR_SCALE] <= 16'(scale);
    cfg_new[`PVL_CFG_TABLE_BANK] <= bank[0];
    cfg_epoch <= ~cfg_epoch;
    @(posedge clk);
  endtask

  // Window access to the inactive bank
  task automatic window_write(input int addr, input int unsigned data);
    int bank;
    bank = 1 - int'(cfg_new[`PVL_CFG_TABLE_BANK]);
    @(posedge clk);
    tbl_wr    <= 1'b1;
    tbl_addr  <= 8'(addr);
    tbl_wdata <= data;
    table_words[bank][addr] = data;
    @(posedge clk);
    tbl_wr <= 1'b0;
  endtask

  task automatic window_read(input int addr);
    int unsigned expected;
    expected = table_words[1-int'(cfg_new[`PVL_CFG_TABLE_BANK])][addr];
    @(posedge clk);
    tbl_rd   <= 1'b1;
    tbl_addr <= 8'(addr);
    @(posedge clk);
    tbl_rd <= 1'b0;
    #0.5;
    if (tbl_rdata !== expected) begin
      fail($sformatf("window read %0d gave %08x, expected %08x", addr, tbl_rdata, expected));
    end
    reads_checked++;
  endtask

  function automatic int unsigned random_word(input int style);
    int unsigned word;
    word = 0;
    for (int e = 0; e < 8; e++) begin
      int entry;
      case (style)
        0: entry = $urandom_range(0, 10);
        1: entry = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 10);
        2: entry = 0;
        default: entry = $urandom_range(0, 15);
      endcase
      word |= entry << (4 * e);
    end
    return word;
  endfunction

  // Fill the inactive bank
  task automatic fill_bank();
    for (int addr = 0; addr < 256; addr++) begin
      int style;
      style = addr / 64;
      window_write(addr, random_word(style));
    end
  endtask

  // Background window traffic
  initial begin
    forever begin
      @(posedge clk);
      if (window_enable) begin
        int addr;
        int bank;
        int gap;
        addr = $urandom_range(0, 255);
        bank = 1 - int'(cfg_new[`PVL_CFG_TABLE_BANK]);
        if (window_writes && !old_traffic && $urandom_range(0, 1) == 1) begin
          int unsigned data;
          data = random_word(0);
          tbl_wr <= 1'b1;
          tbl_addr <= 8'(addr);
          tbl_wdata <= data;
          table_words[bank][addr] = data;
          @(posedge clk);
          tbl_wr <= 1'b0;
        end else begin
          int unsigned expected;
          expected = table_words[bank][addr];
          tbl_rd   <= 1'b1;
          tbl_addr <= 8'(addr);
          @(posedge clk);
          tbl_rd <= 1'b0;
          #0.5;
          if (tbl_rdata !== expected) begin
            fail($sformatf("background read %0d gave %08x, expected %08x", addr, tbl_rdata, expected
                 ));
          end
          reads_checked++;
        end
        gap = $urandom_range(0, 2);
        repeat (gap) @(posedge clk);
      end
    end
  end

  // Count datapath retries
  always @(posedge clk) begin
    if (rst_n && dut.retry_reg) retries_seen++;
  end

  // Output checker
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_valid) begin
        if (expected_groups.size() == 0) begin
          fail("unexpected group");
        end else begin
          group_t g;
          g = expected_groups.pop_front();
          if (g.cycle != cycle) fail($sformatf("group at %0d, expected at %0d", cycle, g.cycle));
          if (m_count != g.count || m_llrs !== g.llrs || m_first != g.first || m_last != g.last
              || m_tag !== g.tag) begin
            fail($sformatf(
                 "group count %0d llrs %020x first %0d last %0d, expected %0d %020x %0d %0d",
                 m_count,
                 m_llrs,
                 m_first,
                 m_last,
                 g.count,
                 g.llrs,
                 g.first,
                 g.last
                 ));
          end
          groups_checked++;
        end
      end
      if (hdr_llr_valid) begin
        if (expected_headers.size() == 0) begin
          fail("unexpected header LLR");
        end else begin
          header_t h;
          h = expected_headers.pop_front();
          if (h.cycle != cycle || $signed(
                  hdr_llr
              ) != h.llr || hdr_llr_index != h.index || hdr_llr_last != h.last) begin
            fail($sformatf(
                 "header LLR %0d index %0d last %0d, expected %0d %0d %0d",
                 $signed(
                     hdr_llr
                 ),
                 hdr_llr_index,
                 hdr_llr_last,
                 h.llr,
                 h.index,
                 h.last
                 ));
          end
          headers_checked++;
        end
      end
      if (err_valid) begin
        if (expected_errors.size() == 0) begin
          fail("unexpected error energy");
        end else begin
          error_t e;
          e = expected_errors.pop_front();
          if (e.cycle != cycle || err_k != e.k || err_energy != e.energy || err_tag !== e.tag) begin
            fail($sformatf(
                 "error k %0d energy %0d, expected k %0d energy %0d",
                 err_k,
                 err_energy,
                 e.k,
                 e.energy
                 ));
          end
          errs_checked++;
          if (e.exact_valid) begin
            real limit;
            real miss;
            // Each axis error moves by at most the point bound
            limit = 2.0 * POINT_BOUND * 2.0 * $sqrt(e.exact) + 2.0 * POINT_BOUND ** 2;
            miss  = real'(err_energy) - e.exact;
            if (miss < 0.0) miss = -miss;
            if (miss > limit) begin
              fail($sformatf("error energy %0d, exact %.2f", err_energy, e.exact));
            end
            exact_checked++;
          end
        end
      end
    end
  end

  // Wait for the pipeline to drain
  task automatic drain();
    idle(LATENCY + 4);
    if (expected_groups.size() != 0 || expected_headers.size() != 0
        || expected_errors.size() != 0) begin
      fail($sformatf(
           "%0d groups, %0d header LLRs and %0d errors never came",
           expected_groups.size(),
           expected_headers.size(),
           expected_errors.size()
           ));
      expected_groups.delete();
      expected_headers.delete();
      expected_errors.delete();
    end
  endtask

  // Drop what a flush or reset removes
  task automatic forget_in_flight();
    expected_groups.delete();
    expected_headers.delete();
    expected_errors.delete();
  endtask

  initial begin
    bit epoch;
    $display("tb_demapper: ACO_BUILD %0d, seed-driven random stimulus", ACO_BUILD);
    cfg_new[`PVL_CFG_LLR_SCALE] = 16'h0100;
    cfg_old[`PVL_CFG_LLR_SCALE] = 16'h0100;
    idle(4);
    @(posedge clk);
    rst_n <= 1'b1;
    idle(2);

    // Load both banks through the window
    $display("loading bank 1 through the window");
    fill_bank();
    commit(16'h0100, 1);
    $display("loading bank 0 through the window");
    fill_bank();
    for (int addr = 0; addr < 256; addr += 7) window_read(addr);
    epoch = cfg_epoch;

    // Every fixed bit count
    for (int b = 1; b <= 10; b++) begin
      $display("MOD %0d: header and data symbols", b);
      commit($urandom_range(1, 4) * 128, 1);
      epoch = cfg_epoch;
      send_header(b, 0, 2, 1'b1);
      drive_symbol(`PVL_TYPE_HEADER, 0, epoch, 0, 0);
      idle(30);
      drive_symbol(`PVL_TYPE_DATA, 0, epoch, 0, 0);
      drive_symbol(`PVL_TYPE_DATA, 1, epoch, 1, 0);
      $display("MOD %0d: symbol beyond N is dropped", b);
      drive_symbol(`PVL_TYPE_DATA, 2, epoch, 0, 0);
      drain();
    end

    // Errors of a few LSBs against the exact distance to the ideal point
    for (int b = 1; b <= 10; b++) begin
      $display("MOD %0d: error energies near the points", b);
      send_header(b, 0, 1, 1'b1);
      near_points = 1'b1;
      drive_symbol(`PVL_TYPE_DATA, 0, epoch, 1, 0);
      near_points = 1'b0;
      drain();
    end
    $display("error energies checked against the exact distance: %0d", exact_checked);

    // Extreme LLR scales
    $display("LLR scale extremes");
    for (int pass = 0; pass < 4; pass++) begin
      int scale;
      scale = (pass == 0) ? 1 : (pass == 1) ? 65535 : (pass == 2) ? 16 : $urandom_range(1, 65535);
      commit(scale, 1);
      epoch = cfg_epoch;
      send_header($urandom_range(1, 10), 0, 1, 1'b1);
      drive_symbol(`PVL_TYPE_DATA, 0, epoch, 2, 0);
      drain();
    end

    // Loading tables from both banks
    for (int t = 0; t < 4; t++) begin
      $display("loading table %0d from bank 1", t);
      commit(16'h0100, 1);
      epoch = cfg_epoch;
      send_header(0, t, 2, 1'b1);
      drive_symbol(`PVL_TYPE_DATA, 0, epoch, 0, 0);
      drive_symbol(`PVL_TYPE_DATA, 1, epoch, 1, 0);
      drain();
    end

    // Bank swap by epoch with window reads hitting the old bank
    $display("bank swap by epoch with window reads during traffic");
    send_header(0, 1, 6, 1'b1);
    drive_symbol(`PVL_TYPE_DATA, 0, epoch, 0, 0);
    commit(16'h0180, 0);
    old_traffic   = 1'b1;
    window_enable = 1'b1;
    drive_symbol(`PVL_TYPE_DATA, 1, epoch, 1, 0);
    drive_symbol(`PVL_TYPE_DATA, 2, epoch, 0, 0);
    epoch = cfg_epoch;
    drain();
    old_traffic   = 1'b0;
    window_writes = 1'b1;
    drive_symbol(`PVL_TYPE_DATA, 3, epoch, 0, 0);
    drive_symbol(`PVL_TYPE_DATA, 4, epoch, 1, 0);
    drain();
    window_enable = 1'b0;
    window_writes = 1'b0;
    idle(4);
    $display("datapath reads retried after a window access: %0d", retries_seen);

    // Header routing and a failed header
    $display("header LLR routing");
    commit($urandom_range(64, 1024), 0);
    epoch = cfg_epoch;
    send_header(4, 0, 1, 1'b1);
    drive_symbol(`PVL_TYPE_HEADER, 0, epoch, 1, 0);
    drive_symbol(`PVL_TYPE_HEADER, 0, epoch, 2, 0);
    drain();
    $display("failed header drops every data symbol");
    send_header(6, 0, 5, 1'b0);
    drive_symbol(`PVL_TYPE_DATA, 0, epoch, 0, 0);
    drive_symbol(`PVL_TYPE_FLUSH, 0, epoch, 0, 0);
    drive_symbol(`PVL_TYPE_TRAIN1, 0, epoch, 0, 0);
    drain();

    // Flush in the middle of a symbol
    $display("flush in the middle of a symbol");
    send_header(10, 0, 3, 1'b1);
    drive_symbol(`PVL_TYPE_DATA, 0, epoch, 1, 200);
    @(posedge clk);
    s_valid <= 1'b0;
    flush   <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    #0.1;
    forget_in_flight();
    nsym = 0;
    drive_symbol(`PVL_TYPE_DATA, 1, epoch, 0, 0);
    drive_symbol(`PVL_TYPE_HEADER, 0, epoch, 0, 0);
    drain();
    send_header(3, 0, 3, 1'b1);
    drive_symbol(`PVL_TYPE_DATA, 1, epoch, 0, 0);
    drain();

    // Reset in the middle of a symbol
    $display("reset in the middle of a symbol");
    send_header(0, 2, 3, 1'b1);
    drive_symbol(`PVL_TYPE_DATA, 0, epoch, 0, 300);
    @(posedge clk);
    s_valid <= 1'b0;
    rst_n   <= 1'b0;
    idle(3);
    forget_in_flight();
    mod_value   = 0;
    table_index = 0;
    nsym        = 0;
    @(posedge clk);
    rst_n <= 1'b1;
    drive_symbol(`PVL_TYPE_DATA, 0, epoch, 0, 0);
    send_header(0, 2, 3, 1'b1);
    drive_symbol(`PVL_TYPE_DATA, 0, epoch, 0, 0);
    drive_symbol(`PVL_TYPE_HEADER, 0, epoch, 0, 0);
    drain();

    // Random soak
    $display("random soak");
    for (int round = 0; round < 12; round++) begin
      int modulation;
      modulation = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 10);
      commit($urandom_range(0, 3) == 0 ? $urandom_range(0, 65535) : $urandom_range(32, 1024),
             $urandom_range(0, 1));
      epoch = cfg_epoch;
      send_header(modulation, $urandom_range(0, 3), 3, 1'b1);
      drive_symbol(`PVL_TYPE_HEADER, 0, epoch, 0, 0);
      for (int n = 0; n < 4; n++) drive_symbol(`PVL_TYPE_DATA, n, epoch, $urandom_range(0, 2), 0);
      drain();
    end

    $display("checked %0d groups, %0d header LLRs, %0d error values, %0d window reads",
             groups_checked, headers_checked, errs_checked, reads_checked);
    if (dm_model_search_mismatches() != 0) begin
      $error("%0d distance products differ from the search over every level",
             dm_model_search_mismatches());
    end
    if (dm_model_weight_mismatches() != 0) begin
      $error("%0d LLRs from the SNR float differ from the Q10.6 weight of the same SNR",
             dm_model_weight_mismatches());
    end
    if (errors == 0 && retries_seen > 0 && dm_model_search_mismatches() == 0 &&
        dm_model_weight_mismatches() == 0) begin
      $display("TEST PASSED");
    end else begin
      if (retries_seen == 0) $error("no window access ever met a datapath read");
      $error("%0d mismatches", errors);
    end
    $finish;
  end

endmodule
