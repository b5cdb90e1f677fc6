// LED post-distortion testbench
`include "pvl_defs.vh"

module tb_led_lut;

  localparam LATENCY = `PVL_LAT_LUT;
  localparam ENTRIES = `PVL_LUT_ENTRIES;
  localparam WATCHDOG_CLOCKS = 300000;

  logic                       clk = 1'b0;
  logic                       rst_n;
  logic                       flush;
  logic [     `PVL_CFG_W-1:0] cfg_new;
  logic [     `PVL_CFG_W-1:0] cfg_old;
  logic                       cfg_epoch;
  logic                       s_valid;
  logic [  `PVL_SAMPLE_W-1:0] s_sample;
  logic [   `PVL_INDEX_W-1:0] s_index;
  logic                       s_epoch;
  logic                       lutp_valid;
  logic [   `PVL_INDEX_W-1:0] lutp_index;
  logic [  `PVL_SAMPLE_W-1:0] lutp_background;
  logic [  `PVL_SAMPLE_W-1:0] lutp_fine_gain;
  logic                       lut_wr;
  logic                       lut_rd;
  logic                       lut_ready;
  logic [`PVL_LUT_ADDR_W-1:0] lut_addr;
  logic [`PVL_LUT_DATA_W-1:0] lut_wdata;
  logic [`PVL_LUT_DATA_W-1:0] lut_rdata;
  logic                       m_valid;
  logic [  `PVL_SAMPLE_W-1:0] m_sample;
  logic [   `PVL_INDEX_W-1:0] m_index;
  logic                       m_epoch;

  pvl_led_lut dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_new        (cfg_new),
      .cfg_old        (cfg_old),
      .cfg_epoch      (cfg_epoch),
      .s_valid        (s_valid),
      .s_sample       (s_sample),
      .s_index        (s_index),
      .s_epoch        (s_epoch),
      .lutp_valid     (lutp_valid),
      .lutp_index     (lutp_index),
      .lutp_background(lutp_background),
      .lutp_fine_gain (lutp_fine_gain),
      .lut_wr         (lut_wr),
      .lut_rd         (lut_rd),
      .lut_ready      (lut_ready),
      .lut_addr       (lut_addr),
      .lut_wdata      (lut_wdata),
      .lut_rdata      (lut_rdata),
      .m_valid        (m_valid),
      .m_sample       (m_sample),
      .m_index        (m_index),
      .m_epoch        (m_epoch)
  );

  always #5 clk = ~clk;

  typedef struct {
    logic [31:0] index;
    logic [15:0] background;
    logic [15:0] fine_gain;
  } entry_t;

  typedef struct {
    int                  due;
    logic [15:0] sample;
    logic [31:0]         index;
    logic                epoch;
  } expect_t;

  typedef struct {
    logic                present;
    logic                eligible;
    int                  cycle;
    logic [15:0] sample;
    logic [31:0]         index;
    logic                epoch;
  } pending_t;

  // Reference state
  logic [31:0] bank_model[2][ENTRIES];
  logic [`PVL_CFG_W-1:0] epoch_cfg[2];
  entry_t queue_model[$];
  expect_t expect_queue[$];
  pending_t pending;
  logic [15:0] active_background;
  logic [15:0] active_fine_gain;
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int activations = 0;
  typedef struct {
    int          due;
    logic [31:0] word;
  } read_t;
  read_t read_queue[$];
  bit read_taken = 1'b0;
  int reads_taken = 0;
  int reads_held = 0;
  bit write_taken = 1'b0;
  int writes_taken = 0;
  int writes_held = 0;

  // Bank read by the datapath in each of the last clocks, newest first
  typedef struct {
    logic       read;
    logic       bank;
  } bank_use_t;
  bank_use_t bank_use[8];

  // Stimulus state
  logic [31:0] next_index = 32'hFFFF_F000;
  logic stream_epoch = 1'b0;
  int valid_percent = 100;

  // Transfer function of the specification
  function automatic logic [15:0] reference(input logic [15:0] y, input logic [15:0] bg,
                                            input logic [15:0] fg,
                                            input logic [`PVL_CFG_W-1:0] cfg);
    longint t, p, u, f, value, slope, out;
    int i;
    logic [31:0] word;
    if (!cfg[`PVL_CFG_LUT_EN]) return y;
    t = longint'($signed(y)) - longint'($signed(bg));
    p = (t * longint'(fg) + 8192) >>> 14;
    u = p + longint'(cfg[`PVL_CFG_LUT_BIAS]);
    if (u < 0) u = 0;
    if (u > 65535) u = 65535;
    i = int'(u >> 6);
    f = u & 63;
    word = bank_model[cfg[`PVL_CFG_LUT_BANK]][i];
    value = longint'($signed(word[15:0]));
    slope = longint'($signed(word[31:16]));
    out = value + ((slope * f + 32) >>> 6);
    if (out > 32767) out = 32767;
    if (out < -32768) out = -32768;
    return out[15:0];
  endfunction

  // Reset the reference
  task automatic reset_model();
    queue_model.delete();
    expect_queue.delete();
    pending.present = 1'b0;
    active_background = 16'd0;
    active_fine_gain = 16'h4000;
    read_queue.delete();
    foreach (bank_use[k]) bank_use[k].read = 1'b0;
  endtask

  // Reference model, clocked on the inputs of each clock
  always @(posedge clk) begin
    logic activate;
    logic [15:0] bg;
    logic [15:0] fg;
    expect_t e;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: no finish after %0d clocks", cycle);
    if (!rst_n) begin
      reset_model();
    end else begin
      // Resolve the sample presented in the previous clock
      activate = 1'b0;
      if (pending.present) begin
        activate = pending.eligible && !flush;
        bg = activate ? queue_model[0].background : active_background;
        fg = activate ? queue_model[0].fine_gain : active_fine_gain;
        e.due = pending.cycle + LATENCY;
        e.index = pending.index;
        e.epoch = pending.epoch;
        e.sample = reference(pending.sample, bg, fg, epoch_cfg[pending.epoch]);
        expect_queue.push_back(e);
      end

      // Compare the sample of this clock with the head
      pending.present = s_valid;
      pending.cycle = cycle;
      pending.sample = s_sample;
      pending.index = s_index;
      pending.epoch = s_epoch;
      pending.eligible = s_valid && !flush && !activate && queue_model.size() != 0 &&
          ($signed(s_index - queue_model[0].index) >= 0);

      // Queue updates
      if (lutp_valid && !flush && queue_model.size() < 4) begin
        entry_t n;
        n.index = lutp_index;
        n.background = lutp_background;
        n.fine_gain = lutp_fine_gain;
        queue_model.push_back(n);
      end
      if (activate) begin
        active_background = queue_model[0].background;
        active_fine_gain  = queue_model[0].fine_gain;
        void'(queue_model.pop_front());
        activations++;
      end
      if (flush) queue_model.delete();

      // The datapath reads the bank of a sample five clocks after it is presented, and a
      // window read waits exactly while that bank is the window's bank
      begin
        logic window_bank;
        logic expect_ready;
        window_bank = ~cfg_new[`PVL_CFG_LUT_BANK];
        expect_ready = !(bank_use[4].read && bank_use[4].bank == window_bank);
        if (lut_ready !== expect_ready) begin
          $error("cycle %0d: lut_ready %b, expected %b", cycle, lut_ready, expect_ready);
          errors++;
        end
        for (int k = 7; k > 0; k--) bank_use[k] = bank_use[k-1];
        bank_use[0].read = s_valid && epoch_cfg[s_epoch][`PVL_CFG_LUT_EN];
        bank_use[0].bank = epoch_cfg[s_epoch][`PVL_CFG_LUT_BANK];
      end

      // Window accesses
      read_taken = 1'b0;
      if (lut_rd && lut_ready) begin
        read_t r;
        r.due = cycle + 1;
        r.word = bank_model[~cfg_new[`PVL_CFG_LUT_BANK]][lut_addr];
        read_queue.push_back(r);
        read_taken = 1'b1;
        reads_taken++;
      end else if (lut_rd) begin
        reads_held++;
      end
      write_taken = 1'b0;
      if (lut_wr && lut_ready) begin
        bank_model[~cfg_new[`PVL_CFG_LUT_BANK]][lut_addr] = lut_wdata;
        write_taken = 1'b1;
        writes_taken++;
      end else if (lut_wr) begin
        writes_held++;
      end
    end
  end

  // Output checker
  always @(posedge clk) begin
    if (rst_n) begin
      if (read_queue.size() != 0 && read_queue[0].due == cycle) begin
        read_t r;
        r = read_queue.pop_front();
        if (lut_rdata !== r.word) begin
          $error("window read in cycle %0d: got %h, expected %h", cycle, lut_rdata, r.word);
          errors++;
        end
      end
      while (expect_queue.size() != 0 && expect_queue[0].due < cycle) begin
        $error("output due in cycle %0d is missing", expect_queue[0].due);
        errors++;
        void'(expect_queue.pop_front());
      end
      if (m_valid) begin
        if (expect_queue.size() == 0 || expect_queue[0].due != cycle) begin
          $error("unexpected output in cycle %0d", cycle);
          errors++;
        end else begin
          expect_t e;
          e = expect_queue.pop_front();
          if (e.sample !== m_sample || e.index !== m_index || e.epoch !== m_epoch) begin
            if (errors < 20)
              $error(
                  "cycle %0d: got %h index %h epoch %b, expected %h index %h epoch %b",
                  cycle,
                  m_sample,
                  m_index,
                  m_epoch,
                  e.sample,
                  e.index,
                  e.epoch
              );
            errors++;
          end
          checked++;
        end
      end
    end
  end

  // Drive one clock of samples, with an optional window access
  task automatic drive_clock(input logic window_write, input logic window_read,
                             input logic [9:0] address, input logic [31:0] data);
    s_valid  = ($urandom_range(99) < valid_percent);
    s_sample = $urandom();
    if ($urandom_range(15) == 0) s_sample = $urandom_range(1) ? 16'h7FFF : 16'h8000;
    s_index = next_index;
    s_epoch = stream_epoch;
    lut_wr = window_write;
    lut_rd = window_read;
    lut_addr = address;
    lut_wdata = data;
    @(posedge clk);
    #1;
    if (s_valid) next_index = next_index + 1;
    s_valid = 1'b0;
    lut_wr = 1'b0;
    lut_rd = 1'b0;
    lutp_valid = 1'b0;
    flush = 1'b0;
  endtask

  // One window read as the register file makes it: the strobe repeats until the LUT takes it
  task automatic window_read(input logic [9:0] address, output int waits);
    waits = 0;
    forever begin
      drive_clock(1'b0, 1'b1, address, 32'd0);
      if (read_taken) break;
      waits++;
      if (waits > 5000) begin
        $error("window read of %h never taken", address);
        errors++;
        break;
      end
    end
  endtask

  task automatic run_clocks(input int count);
    repeat (count) drive_clock(1'b0, 1'b0, 10'd0, 32'd0);
  endtask

  // Make one LUT word of a random curve
  function automatic logic [31:0] curve_word(input int kind, input int i, input int a, input int b);
    longint v0, v1;
    if (kind == 0) return $urandom();
    v0 = (longint'(a) * i + longint'(b) * i * i / 1024) / 64 - 16000;
    v1 = (longint'(a) * (i + 1) + longint'(b) * (i + 1) * (i + 1) / 1024) / 64 - 16000;
    if (v0 > 32767) v0 = 32767;
    if (v1 > 32767) v1 = 32767;
    return {16'(v1 - v0), 16'(v0)};
  endfunction

  // Fill the inactive bank through the window during traffic
  task automatic load_inactive_bank(input int kind);
    int a, b;
    a = $urandom_range(2000, 200);
    b = $urandom_range(400);
    for (int i = 0; i < ENTRIES; i++) drive_clock(1'b1, 1'b0, 10'(i), curve_word(kind, i, a, b));
    for (int i = 0; i < 64; i++) begin
      int waits;
      window_read(10'($urandom_range(ENTRIES - 1)), waits);
    end
  endtask

  // Commit a new configuration, with the stream switching epoch a few clocks later
  task automatic commit(input logic enable, input logic bank, input logic [15:0] bias);
    logic [`PVL_CFG_W-1:0] cfg;
    cfg = cfg_new;
    cfg[`PVL_CFG_LUT_EN] = enable;
    cfg[`PVL_CFG_LUT_BANK] = bank;
    cfg[`PVL_CFG_LUT_BIAS] = bias;
    cfg_old = cfg_new;
    cfg_new = cfg;
    cfg_epoch = ~cfg_epoch;
    epoch_cfg[cfg_epoch] = cfg;
    run_clocks($urandom_range(20, 1));
    stream_epoch = cfg_epoch;
    run_clocks(LATENCY + 4);
  endtask

  // Push one parameter entry ahead of the stream
  task automatic push_entry(input int ahead);
    lutp_valid = 1'b1;
    lutp_index = next_index + ahead;
    lutp_background = $urandom();
    if ($urandom_range(3) != 0) lutp_background = 16'($signed(16'($urandom_range(4000))) - 2000);
    lutp_fine_gain = $urandom_range(3) == 0 ? 16'($urandom()) : 16'($urandom_range(24000, 10000));
    drive_clock(1'b0, 1'b0, 10'd0, 32'd0);
  endtask

  task automatic apply_reset(input int clocks);
    rst_n = 1'b0;
    run_clocks(clocks);
    rst_n = 1'b1;
  endtask

  initial begin
    s_valid = 1'b0;
    lutp_valid = 1'b0;
    lut_wr = 1'b0;
    lut_rd = 1'b0;
    flush = 1'b0;
    cfg_new = '0;
    cfg_old = '0;
    cfg_epoch = 1'b0;
    epoch_cfg[0] = '0;
    epoch_cfg[1] = '0;
    rst_n = 1'b0;
    reset_model();
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    $display("tb_led_lut: bypass after reset");
    run_clocks(300);

    $display("tb_led_lut: load bank 1 during traffic, then enable it");
    load_inactive_bank(1);
    commit(1'b1, 1'b1, 16'h8000);
    $display("tb_led_lut: load bank 0 with random words during traffic");
    load_inactive_bank(0);
    run_clocks(200);

    $display("tb_led_lut: parameter entries, commits, window writes, flushes");
    for (int round = 0; round < 40; round++) begin
      valid_percent = $urandom_range(1) ? 100 : $urandom_range(95, 40);
      for (int k = 0; k < 6; k++) begin
        push_entry($urandom_range(3) == 0 ? -$urandom_range(40) : $urandom_range(1500, 1));
        run_clocks($urandom_range(300, 2));
        if ($urandom_range(9) == 0) begin
          flush = 1'b1;
          drive_clock(1'b0, 1'b0, 10'd0, 32'd0);
        end
      end
      for (int k = 0; k < 100; k++)
      drive_clock($urandom_range(1), 1'b0, 10'($urandom()), $urandom());
      for (int k = 0; k < 20; k++) begin
        int waits;
        window_read(10'($urandom()), waits);
      end
      if ($urandom_range(2) == 0) begin
        commit($urandom_range(5) != 0, ~cfg_new[`PVL_CFG_LUT_BANK], 16'($urandom()));
      end else begin
        commit($urandom_range(5) != 0, cfg_new[`PVL_CFG_LUT_BANK], 16'($urandom_range(40000, 25000
               )));
      end
      if (round % 10 == 9) begin
        $display("tb_led_lut: round %0d, %0d samples checked, reset in mid-traffic", round,
                 checked);
        apply_reset($urandom_range(5, 1));
      end
    end

    $display("tb_led_lut: window reads in every clock around bank swaps");
    for (int swap = 0; swap < 12; swap++) begin
      logic [`PVL_CFG_W-1:0] cfg;
      int lead;
      int held_before;
      logic [9:0] address;
      valid_percent = (swap % 3 == 2) ? 70 : 100;
      cfg = cfg_new;
      cfg[`PVL_CFG_LUT_EN] = (swap % 4 != 3);
      cfg[`PVL_CFG_LUT_BANK] = ~cfg_new[`PVL_CFG_LUT_BANK];
      address = 10'($urandom());
      held_before = reads_held;
      // Reads before the swap
      for (int k = 0; k < 20; k++) begin
        drive_clock(1'b0, 1'b1, address, 32'd0);
        if (read_taken) address = 10'($urandom());
      end
      cfg_old = cfg_new;
      cfg_new = cfg;
      cfg_epoch = ~cfg_epoch;
      epoch_cfg[cfg_epoch] = cfg;
      // Old-epoch samples keep coming for a while, then the stream switches
      lead = $urandom_range(30, 1);
      for (int k = 0; k < lead + LATENCY + 20; k++) begin
        if (k == lead) stream_epoch = cfg_epoch;
        drive_clock(1'b0, 1'b1, address, 32'd0);
        if (read_taken) address = 10'($urandom());
      end
      if (valid_percent == 100 && epoch_cfg[~cfg_epoch][`PVL_CFG_LUT_EN] && reads_held == held_before) begin
        $error("swap %0d: no window read was held after the swap", swap);
        errors++;
      end
    end
    $display("tb_led_lut: %0d window reads taken, %0d clocks held", reads_taken, reads_held);

    $display("tb_led_lut: window writes in every clock around bank swaps");
    for (int swap = 0; swap < 12; swap++) begin
      logic [`PVL_CFG_W-1:0] cfg;
      logic [9:0] written[$];
      logic [9:0] address;
      logic [31:0] word;
      int lead;
      int held_before;
      valid_percent = (swap % 3 == 2) ? 70 : 100;
      cfg = cfg_new;
      cfg[`PVL_CFG_LUT_EN] = (swap % 4 != 3);
      cfg[`PVL_CFG_LUT_BANK] = ~cfg_new[`PVL_CFG_LUT_BANK];
      held_before = writes_held;
      cfg_old = cfg_new;
      cfg_new = cfg;
      cfg_epoch = ~cfg_epoch;
      epoch_cfg[cfg_epoch] = cfg;
      // Repeat each write strobe until the LUT takes it, as the register file does
      lead = $urandom_range(30, 1);
      address = 10'($urandom());
      word = $urandom();
      for (int k = 0; k < lead + LATENCY + 20; k++) begin
        if (k == lead) stream_epoch = cfg_epoch;
        drive_clock(1'b1, 1'b0, address, word);
        if (write_taken) begin
          written.push_back(address);
          address = 10'($urandom());
          word = $urandom();
        end
      end
      if (valid_percent == 100 && epoch_cfg[~cfg_epoch][`PVL_CFG_LUT_EN] && writes_held == held_before) begin
        $error("swap %0d: no window write was held after the swap", swap);
        errors++;
      end
      // Read every written entry back from the window's bank
      foreach (written[i]) begin
        int waits;
        window_read(written[i], waits);
      end
    end
    $display("tb_led_lut: %0d window writes taken, %0d clocks held", writes_taken, writes_held);

    $display("tb_led_lut: back-to-back entries");
    valid_percent = 100;
    for (int k = 0; k < 20; k++) begin
      push_entry(k);
      push_entry(k + 1);
      run_clocks(8);
    end
    valid_percent = 0;
    run_clocks(LATENCY + 4);

    if (expect_queue.size() != 0) begin
      $error("%0d outputs never came", expect_queue.size());
      errors++;
    end
    $display("tb_led_lut: %0d samples checked, %0d entries activated, %0d errors", checked,
             activations, errors);
    if (errors == 0 && checked > 10000 && activations > 100) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
