// Register file unit test
`include "pvl_defs.vh"

module tb_regs #(
    parameter int ACO_BUILD = 1
);

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int CFG_W = `PVL_CFG_W;
  localparam int TIA_BUS_W = `PVL_TIA_BUS_W;
  localparam int CAL_BUS_W = `PVL_CAL_BUS_W;
  localparam int COUNTER_COUNT = 10;
  localparam logic [15:0] XCORR_RESET = (ACO_BUILD != 0) ? 16'h1800 : 16'h4000;
  localparam int SHADOW_COUNT = 18;
  localparam int IRQ_COMMIT_DONE = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // Configuration and control
  logic [CFG_W-1:0] cfg_new;
  logic [CFG_W-1:0] cfg_old;
  logic cfg_epoch;
  logic [TIA_BUS_W-1:0] tia_new;
  logic [TIA_BUS_W-1:0] tia_old;
  logic [CAL_BUS_W-1:0] cal_new;
  logic [CAL_BUS_W-1:0] cal_old;
  logic rx_enable;
  logic flush;
  logic commit_req;
  logic commit_take = 1'b0;
  logic commit_drained = 1'b0;

  // Windows
  logic lut_wr;
  logic lut_rd;
  logic lut_ready = 1'b1;
  int lut_busy_percent = 0;
  logic [`PVL_LUT_ADDR_W-1:0] lut_addr;
  logic [31:0] lut_wdata;
  logic [31:0] lut_rdata = '0;
  logic tbl_wr;
  logic tbl_rd;
  logic [`PVL_TABLE_ADDR_W-1:0] tbl_addr;
  logic [31:0] tbl_wdata;
  logic [31:0] tbl_rdata = '0;

  // Status inputs
  logic seq_busy = 1'b0;
  logic [9:0] events = '0;
  logic [31:0] sat_total = '0;
  logic [15:0] sat_frame = '0;
  logic [5:0] gain_code = '0;
  logic [15:0] background = '0;
  logic [15:0] ambient = '0;
  logic [23:0] sco_rate = '0;
  logic fr_valid = 1'b0;
  logic [15:0] fr_fine = '0;
  logic [63:0] fr_timestamp = '0;
  logic irq;

  always #1 clk = ~clk;

  pvl_regs #(
      .ACO_BUILD(ACO_BUILD)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (psel),
      .s_apb_penable (penable),
      .s_apb_pwrite  (pwrite),
      .s_apb_paddr   (paddr),
      .s_apb_pwdata  (pwdata),
      .s_apb_pstrb   (pstrb),
      .s_apb_pprot   (pprot),
      .s_apb_prdata  (prdata),
      .s_apb_pready  (pready),
      .s_apb_pslverr (pslverr),
      .cfg_new       (cfg_new),
      .cfg_old       (cfg_old),
      .cfg_epoch     (cfg_epoch),
      .tia_new       (tia_new),
      .tia_old       (tia_old),
      .cal_new       (cal_new),
      .cal_old       (cal_old),
      .rx_enable     (rx_enable),
      .flush         (flush),
      .commit_req    (commit_req),
      .commit_take   (commit_take),
      .commit_drained(commit_drained),
      .lut_wr        (lut_wr),
      .lut_rd        (lut_rd),
      .lut_ready     (lut_ready),
      .lut_addr      (lut_addr),
      .lut_wdata     (lut_wdata),
      .lut_rdata     (lut_rdata),
      .tbl_wr        (tbl_wr),
      .tbl_rd        (tbl_rd),
      .tbl_addr      (tbl_addr),
      .tbl_wdata     (tbl_wdata),
      .tbl_rdata     (tbl_rdata),
      .seq_busy      (seq_busy),
      .ev_frame_ok   (events[0]),
      .ev_hdr_err    (events[1]),
      .ev_llr_drop   (events[2]),
      .ev_rpt_discard(events[3]),
      .ev_false_alarm(events[4]),
      .ev_reject     (events[5]),
      .ev_no_stats   (events[6]),
      .ev_cand_drop  (events[9]),
      .ev_slip       (events[7]),
      .ev_insert     (events[8]),
      .sat_total     (sat_total),
      .sat_frame     (sat_frame),
      .gain_code     (gain_code),
      .background    (background),
      .ambient       (ambient),
      .sco_rate      (sco_rate),
      .fr_valid      (fr_valid),
      .fr_fine       (fr_fine),
      .fr_timestamp  (fr_timestamp),
      .irq           (irq)
  );

  int errors = 0;
  int checks = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      $error("%s", message);
      errors++;
    end
  endtask

  // Shadowed registers: address, reset value and implemented bits
  logic [15:0] shadow_address[SHADOW_COUNT] = '{
      16'h100,
      16'h104,
      16'h108,
      16'h10C,
      16'h110,
      16'h114,
      16'h118,
      16'h11C,
      16'h120,
      16'h124,
      16'h128,
      16'h12C,
      16'h130,
      16'h134,
      16'h138,
      16'h13C,
      16'h140,
      16'h144
  };
  logic [31:0] shadow_reset[SHADOW_COUNT] = '{
      32'h0,
      32'h2010,
      32'h0,
      32'h800,
      32'h00103F00,
      32'h40008000,
      {16'h0, XCORR_RESET},
      32'h0,
      32'h8000,
      32'h800,
      32'h8,
      32'h00400400,
      32'h2,
      32'h7FFF8000,
      32'h0,
      32'h100,
      32'h0,
      32'h2002
  };
  logic [31:0] shadow_mask[SHADOW_COUNT] = '{
      32'h00000FFF,
      32'h0000FFFF,
      32'h00003F01,
      32'h0000FFFF,
      32'hFFFF3F3F,
      32'hFFFFFFFF,
      32'h0000FFFF,
      32'h00000003,
      32'h0000FFFF,
      32'h0000FFFF,
      32'h0000003F,
      32'hFFFFFFFF,
      32'h00000107,
      32'hFFFFFFFF,
      32'h0000FFFF,
      32'h0000FFFF,
      32'h00000001,
      32'h00003F03
  };

  // Reference state kept by the testbench
  logic [31:0] shadow_model[SHADOW_COUNT];
  logic [15:0] tia_model[64];
  logic [15:0] cal_model[64];
  logic [CAL_BUS_W-1:0] expected_cal_new;
  logic [CAL_BUS_W-1:0] expected_cal_old;
  logic [CFG_W-1:0] expected_new;
  logic [CFG_W-1:0] expected_old;
  logic [TIA_BUS_W-1:0] expected_tia_new;
  logic [TIA_BUS_W-1:0] expected_tia_old;
  logic expected_epoch;
  logic [31:0] lut_model[1024];
  logic [31:0] table_model[256];

  // Configuration bus from register values, field by field
  function automatic logic [CFG_W-1:0] build_cfg(input logic [31:0] values[SHADOW_COUNT]);
    logic [CFG_W-1:0] cfg;
    cfg = '0;
    cfg[`PVL_CFG_ADC_OFFSET] = values[0][11:0];
    cfg[`PVL_CFG_GAIN_DELAY] = values[1][7:0];
    cfg[`PVL_CFG_SETTLE] = values[1][15:8];
    cfg[`PVL_CFG_AGC_EN] = values[2][0];
    cfg[`PVL_CFG_MANUAL_CODE] = values[2][13:8];
    cfg[`PVL_CFG_AGC_TARGET] = values[3][15:0];
    cfg[`PVL_CFG_AGC_MIN_CODE] = values[4][5:0];
    cfg[`PVL_CFG_AGC_MAX_CODE] = values[4][13:8];
    cfg[`PVL_CFG_SAT_LIMIT] = values[4][31:16];
    cfg[`PVL_CFG_DET_THRESH] = values[5][15:0];
    cfg[`PVL_CFG_DET_RELEASE] = values[5][31:16];
    cfg[`PVL_CFG_XCORR_THRESH] = values[6][15:0];
    cfg[`PVL_CFG_LUT_EN] = values[7][0];
    cfg[`PVL_CFG_LUT_BANK] = values[7][1];
    cfg[`PVL_CFG_LUT_BIAS] = values[8][15:0];
    cfg[`PVL_CFG_FINE_REF] = values[9][15:0];
    cfg[`PVL_CFG_BACKOFF] = values[10][5:0];
    cfg[`PVL_CFG_SCO_KP] = values[11][15:0];
    cfg[`PVL_CFG_SCO_KI] = values[11][31:16];
    cfg[`PVL_CFG_SMOOTH] = values[12][2:0];
    cfg[`PVL_CFG_CAL_EN] = values[12][8];
    cfg[`PVL_CFG_CLIP_LOW] = values[13][15:0];
    cfg[`PVL_CFG_CLIP_HIGH] = values[13][31:16];
    cfg[`PVL_CFG_BIAS] = values[14][15:0];
    cfg[`PVL_CFG_LLR_SCALE] = values[15][15:0];
    cfg[`PVL_CFG_TABLE_BANK] = values[16][0];
    cfg[`PVL_CFG_MMSE_EN] = values[17][0];
    cfg[`PVL_CFG_SCO_EN] = values[17][1];
    cfg[`PVL_CFG_TRACK_DEPTH] = values[17][13:8];
    return cfg;
  endfunction

  function automatic logic [TIA_BUS_W-1:0] build_tia();
    logic [TIA_BUS_W-1:0] bus;
    for (int entry = 0; entry < 64; entry++) bus[16*entry+:16] = tia_model[entry];
    return bus;
  endfunction

  function automatic logic [CAL_BUS_W-1:0] build_cal();
    logic [CAL_BUS_W-1:0] bus;
    for (int entry = 0; entry < 64; entry++) bus[16*entry+:16] = cal_model[entry];
    return bus;
  endfunction

  function automatic logic [31:0] lane_merge(input logic [31:0] old_value, input logic [31:0] value,
                                             input logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  // Window strobe monitor and RAM models
  int window_strobes = 0;
  int strobe_clock_error = 0;
  bit access_waiting = 1'b0;
  bit held_access_waiting = 1'b0;

  function automatic bit in_lut_access();
    return paddr[15:12] == 4'h4 && paddr[1:0] == 2'b00;
  endfunction

  // A held LUT read or write repeats its strobe until the LUT takes it
  int held_accesses = 0;
  int lut_access_errors = 0;
  bit lut_access_taken = 1'b0;
  always @(posedge clk) begin
    if (((lut_wr || lut_rd) && lut_ready) || tbl_wr || tbl_rd) begin
      window_strobes++;
      // A strobe belongs to the first clock of the access phase or follows a held access
      if (!(psel && penable) || (access_waiting && !held_access_waiting)) strobe_clock_error++;
    end
    if ((lut_rd || lut_wr) && !lut_ready) held_accesses++;
    // The access completes in the clock after the LUT took the read, and not before
    if (psel && penable && pready && !pslverr && in_lut_access() && !lut_access_taken) lut_access_errors++;
    if (psel && penable && !pready && lut_access_taken && rst_n) lut_access_errors++;
    lut_access_taken <= (lut_rd || lut_wr) && lut_ready;
    held_access_waiting <= (lut_rd || lut_wr) && !lut_ready;
    access_waiting <= psel && penable && !pready && rst_n;
    lut_ready <= ($urandom_range(99) >= lut_busy_percent);
    if (lut_wr && lut_ready) lut_model[lut_addr] <= lut_wdata;
    if (tbl_wr) table_model[tbl_addr] <= tbl_wdata;
    if (lut_rd && lut_ready) lut_rdata <= lut_model[lut_addr];
    else lut_rdata <= $urandom();
    if (tbl_rd) tbl_rdata <= table_model[tbl_addr];
    else tbl_rdata <= $urandom();
  end

  // Flush pulse monitor
  int flush_pulses = 0;
  longint flush_clock = -1;
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (flush) begin
      flush_pulses++;
      flush_clock = cycle;
    end
  end

  // APB transfer with wait-state count. Every APB input is assigned at most once a
  // clock, because Verilator keeps the first of two nonblocking assignments made in
  // one time step by a suspended process. A finished transfer therefore leaves the
  // bus as it is, and the next transfer or the next clocks() call returns it to idle
  // in the clock the transfer completed in.
  longint last_completion = 0;
  bit apb_idle_due = 1'b0;
  realtime apb_done_time;

  task automatic apb_idle();
    if (apb_idle_due) begin
      psel <= 1'b0;
      penable <= 1'b0;
      apb_idle_due = 1'b0;
    end
  endtask

  // One-clock pulses of the event and commit inputs follow the same rule: a pulse
  // stays up after its clock, and the next pulse, transfer or clocks() call returns
  // it to zero in that same clock.
  bit pulse_idle_due = 1'b0;
  realtime pulse_done_time;

  task automatic pulse_idle();
    if (pulse_idle_due) begin
      events <= '0;
      commit_take <= 1'b0;
      commit_drained <= 1'b0;
      fr_valid <= 1'b0;
      pulse_idle_due = 1'b0;
    end
  endtask

  task automatic clocks(input int count);
    repeat (count) begin
      apb_idle();
      pulse_idle();
      @(posedge clk);
    end
  endtask

  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output bit error,
                     output int waits);
    apb_idle_due = 1'b0;
    pulse_idle();
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    pstrb <= write ? strobe : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 20 + (lut_busy_percent != 0 ? 2000 : 0)) begin
        $error("APB access to %h never completed", address);
        errors++;
        break;
      end
    end
    read_data = prdata;
    error = pslverr;
    last_completion = cycle;
    apb_idle_due = 1'b1;
    apb_done_time = $realtime;
  endtask

  function automatic bit is_window(input logic [15:0] address);
    return address[15:12] == 4'h4 || address[15:10] == 6'b100000;
  endfunction

  task automatic write_expect(input logic [15:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, input bit expect_error);
    logic [31:0] unused;
    bit error;
    int waits;
    int strobes_before;
    strobes_before = window_strobes;
    apb(1'b1, address, data, strobe, unused, error, waits);
    check(error == expect_error, $sformatf(
          "write %h to %h: pslverr %0d, expected %0d", data, address, error, expect_error));
    if (lut_busy_percent == 0 || address[15:12] != 4'h4 || expect_error) begin
      check(waits == (is_window(address) ? 1 : 0), $sformatf(
            "write to %h: %0d wait states", address, waits));
    end
    if (is_window(address)) begin
      check(window_strobes - strobes_before == (expect_error ? 0 : 1), $sformatf(
            "write to %h: %0d window strobes", address, window_strobes - strobes_before));
    end
  endtask

  task automatic read_expect(input logic [15:0] address, input logic [31:0] expected,
                             input bit expect_error);
    logic [31:0] value;
    bit error;
    int waits;
    apb(1'b0, address, 32'h0, 4'h0, value, error, waits);
    check(error == expect_error, $sformatf(
          "read of %h: pslverr %0d, expected %0d", address, error, expect_error));
    check(value === expected, $sformatf("read of %h: %h, expected %h", address, value, expected));
    if (lut_busy_percent == 0 || address[15:12] != 4'h4) begin
      check(waits == (is_window(address) ? 1 : 0), $sformatf(
            "read of %h: %0d wait states", address, waits));
    end
  endtask

  task automatic read_value(input logic [15:0] address, output logic [31:0] value);
    bit error;
    int waits;
    apb(1'b0, address, 32'h0, 4'h0, value, error, waits);
  endtask

  // Reset the design and the reference
  task automatic reset_all();
    rst_n <= 1'b0;
    apb_idle_due = 1'b0;
    pulse_idle_due = 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    events <= '0;
    fr_valid <= 1'b0;
    commit_take <= 1'b0;
    commit_drained <= 1'b0;
    repeat (3) @(posedge clk);
    for (int index = 0; index < SHADOW_COUNT; index++) shadow_model[index] = shadow_reset[index];
    for (int entry = 0; entry < 64; entry++) tia_model[entry] = 16'h4000;
    for (int entry = 0; entry < 64; entry++) cal_model[entry] = 16'h0000;
    expected_new = build_cfg(shadow_reset);
    expected_old = expected_new;
    expected_tia_new = build_tia();
    expected_tia_old = expected_tia_new;
    expected_cal_new = build_cal();
    expected_cal_old = expected_cal_new;
    expected_epoch = 1'b0;
    rst_n <= 1'b1;
  endtask

  task automatic check_committed(input string when);
    check(cfg_new === expected_new, {when, ": cfg_new differs"});
    check(cfg_old === expected_old, {when, ": cfg_old differs"});
    check(tia_new === expected_tia_new, {when, ": tia_new differs"});
    check(tia_old === expected_tia_old, {when, ": tia_old differs"});
    check(cal_new === expected_cal_new, {when, ": cal_new differs"});
    check(cal_old === expected_cal_old, {when, ": cal_old differs"});
    check(cfg_epoch === expected_epoch, {when, ": cfg_epoch differs"});
  endtask

  // Take the commit in the reference
  task automatic model_take();
    expected_old = expected_new;
    expected_new = build_cfg(shadow_model);
    expected_tia_old = expected_tia_new;
    expected_tia_new = build_tia();
    expected_cal_old = expected_cal_new;
    expected_cal_new = build_cal();
    expected_epoch = !expected_epoch;
  endtask

  // Drive every pulse input for one clock and leave it to be returned to zero
  task automatic drive_pulses(input logic [9:0] pattern, input logic take, input logic drained,
                              input logic frame);
    events <= pattern;
    commit_take <= take;
    commit_drained <= drained;
    fr_valid <= frame;
    pulse_idle_due = 1'b0;
    apb_idle();
    @(posedge clk);
    pulse_idle_due  = 1'b1;
    pulse_done_time = $realtime;
  endtask

  task automatic pulse_events(input logic [9:0] pattern);
    drive_pulses(pattern, 1'b0, 1'b0, 1'b0);
  endtask

  typedef enum {
    PULSE_TAKE,
    PULSE_DRAINED,
    PULSE_FRAME
  } pulse_kind_t;

  task automatic pulse(input pulse_kind_t kind);
    drive_pulses('0, kind == PULSE_TAKE, kind == PULSE_DRAINED, kind == PULSE_FRAME);
  endtask

  // Write random values to every shadowed register and TIA entry
  task automatic write_random_shadows();
    for (int index = 0; index < SHADOW_COUNT; index++) begin
      logic [31:0] value;
      logic [ 3:0] strobe;
      value  = $urandom();
      strobe = 4'($urandom_range(15));
      write_expect(shadow_address[index], value, strobe, 1'b0);
      shadow_model[index] = lane_merge(shadow_model[index], value, strobe) & shadow_mask[index];
    end
    for (int entry = 0; entry < 64; entry += 7) begin
      logic [31:0] value;
      logic [ 3:0] strobe;
      value  = $urandom();
      strobe = 4'($urandom_range(15));
      write_expect(16'h200 + 16'(4 * entry), value, strobe, 1'b0);
      tia_model[entry] = 16'(lane_merge({16'h0, tia_model[entry]}, value, strobe));
    end
    for (int entry = $urandom_range(4); entry < 64; entry += 5) begin
      logic [31:0] value;
      logic [ 3:0] strobe;
      value  = $urandom();
      strobe = 4'($urandom_range(15));
      write_expect(16'h300 + 16'(4 * entry), value, strobe, 1'b0);
      cal_model[entry] = 16'(lane_merge({16'h0, cal_model[entry]}, value, strobe));
    end
  endtask

  task automatic check_shadows();
    for (int index = 0; index < SHADOW_COUNT; index++) begin
      read_expect(shadow_address[index], shadow_model[index], 1'b0);
    end
    for (int entry = 0; entry < 64; entry++)
      read_expect(16'h200 + 16'(4 * entry), {16'h0, tia_model[entry]}, 1'b0);
    for (int entry = 0; entry < 64; entry++)
      read_expect(16'h300 + 16'(4 * entry), {16'h0, cal_model[entry]}, 1'b0);
  endtask

  // Window accesses around the clear of COMMIT_PENDING
  //
  // The refusal rules are judged by COMMIT_PENDING in the access's first access
  // clock, the clock of its window strobe, and a RAM window's verdict holds to
  // the completion a clock later. The interface specification reads or writes
  // the window's word in that clock (Requests that meet) and lets a refused
  // access change nothing, so the verdict cannot wait for the completion.
  // COMMIT_PENDING is set through the clock of the commit_drained pulse or of
  // the flush and clear from the clock after, as cfg_new switches in the clock
  // after a take (datapath specification, Register file).
  typedef enum {
    WINDOW_LUT,
    WINDOW_TABLE,
    WINDOW_TIA,
    WINDOW_CAL
  } window_kind_t;

  function automatic string window_name(input window_kind_t kind);
    case (kind)
      WINDOW_LUT: return "LUT";
      WINDOW_TABLE: return "table";
      WINDOW_TIA: return "TIA";
      default: return "calibration";
    endcase
  endfunction

  // Record the first access clock of each transfer and the clear of COMMIT_PENDING
  longint first_access_cycle = -1;
  longint clear_cycle = -1;
  bit setup_clock = 1'b0;
  always @(posedge clk) begin
    if (psel && penable && setup_clock) first_access_cycle = cycle;
    if (commit_drained || flush) clear_cycle = cycle;
    setup_clock <= psel && !penable;
  end

  // RAM-window writes refused in the last pending clock and accepted in the first clear one
  int edge_refused_writes = 0;
  int edge_accepted_writes = 0;

  function automatic logic [15:0] window_address(input window_kind_t kind);
    case (kind)
      WINDOW_LUT: return 16'h4000 + 16'(4 * $urandom_range(1023));
      WINDOW_TABLE: return 16'h8000 + 16'(4 * $urandom_range(255));
      WINDOW_TIA: return 16'h200 + 16'(4 * $urandom_range(63));
      default: return 16'h300 + 16'(4 * $urandom_range(63));
    endcase
  endfunction

  function automatic logic [31:0] window_data(input window_kind_t kind);
    logic [31:0] data;
    data = $urandom();
    if (kind == WINDOW_TABLE) begin
      for (int entry = 0; entry < 8; entry++) data[4*entry+:4] = 4'($urandom_range(10));
    end
    return data;
  endfunction

  function automatic bit entry_too_large(input logic [31:0] data);
    for (int entry = 0; entry < 8; entry++) if (data[4*entry+:4] > 4'd10) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] shadow_word(input window_kind_t kind, input logic [15:0] address);
    if (kind == WINDOW_TIA) return {16'h0, tia_model[address[7:2]]};
    return {16'h0, cal_model[address[7:2]]};
  endfunction

  // Place one window access around the clear of a pending commit. The offset is
  // the access's first access clock minus the last clock with COMMIT_PENDING set.
  // A commit_drained pulse clears it at any offset, a soft reset at offset 1 only,
  // because the CTRL write holds the bus until the flush clock.
  task automatic clear_edge_access(input window_kind_t kind, input bit write, input int offset,
                                   input logic [3:0] strobe, input bit by_flush,
                                   input int busy_percent, input logic [31:0] data_in);
    logic [15:0] address;
    logic [31:0] stored;
    logic [31:0] data;
    logic [31:0] final_word;
    logic [31:0] value;
    bit ram_window;
    bit error;
    bit expect_error;
    bit pending_at_access;
    int waits;
    int strobes_before;
    int access_delay;
    int pulse_delay;
    longint seen_offset;
    string name;

    address = window_address(kind);
    ram_window = kind == WINDOW_LUT || kind == WINDOW_TABLE;
    data = data_in;
    name = $sformatf("%s %s at %h, offset %0d%s", window_name(kind), write ? "write" : "read",
                     address, offset, by_flush ? " after a soft reset" : "");

    // Store a known word while no commit is pending
    stored = window_data(kind);
    while (stored == data || stored[15:0] == data[15:0]) stored = window_data(kind);
    write_expect(address, stored, 4'hF, 1'b0);
    if (kind == WINDOW_TIA) tia_model[address[7:2]] = stored[15:0];
    if (kind == WINDOW_CAL) cal_model[address[7:2]] = stored[15:0];
    if (!ram_window) stored = shadow_word(kind, address);

    // Request a commit and let the AFE take it
    write_expect(16'h008, 32'h5, 4'h1, 1'b0);
    pulse(PULSE_TAKE);
    model_take();
    clocks(1);
    check(commit_req === 1'b0, {name, ": commit_req high after the take"});

    // Run the access against the drained pulse or the soft reset's flush
    lut_busy_percent = busy_percent;
    if (by_flush) begin
      write_expect(16'h008, 32'h3, 4'h1, 1'b0);
      strobes_before = window_strobes;
      apb(write, address, data, strobe, value, error, waits);
    end else begin
      access_delay = offset >= 1 ? offset - 1 : 0;
      pulse_delay = offset >= 1 ? 0 : 1 - offset;
      strobes_before = window_strobes;
      fork
        begin
          repeat (access_delay) @(posedge clk);
          apb(write, address, data, strobe, value, error, waits);
          apb_idle();
        end
        begin
          repeat (pulse_delay) @(posedge clk);
          commit_drained <= 1'b1;
          @(posedge clk);
          commit_drained <= 1'b0;
        end
      join
    end
    lut_busy_percent = 0;
    clocks(1);

    // Judge the access by COMMIT_PENDING in its first access clock
    seen_offset = first_access_cycle - clear_cycle;
    check(seen_offset == offset, $sformatf(
          "%s: first access clock %0d clocks after the last pending clock", name, seen_offset));
    pending_at_access = first_access_cycle <= clear_cycle;
    expect_error = write && (pending_at_access || (ram_window && strobe != 4'hF)
        || (kind == WINDOW_TABLE && entry_too_large(data)));
    check(error == expect_error, $sformatf(
          "%s: pslverr %0d, expected %0d", name, error, expect_error));
    if (!ram_window) begin
      check(waits == 0, $sformatf("%s: %0d wait states", name, waits));
    end else if (busy_percent == 0 || expect_error) begin
      check(waits == 1, $sformatf("%s: %0d wait states", name, waits));
    end
    if (ram_window) begin
      check(window_strobes - strobes_before == (expect_error ? 0 : 1), $sformatf(
            "%s: %0d window strobes", name, window_strobes - strobes_before));
    end
    if (!write) begin
      check(value === stored, $sformatf("%s: read %h, expected %h", name, value, stored));
    end
    // Count the legal RAM-window writes next to the clear
    if (write && ram_window && strobe == 4'hF) begin
      if (kind == WINDOW_LUT || !entry_too_large(data)) begin
        if (offset == 0) edge_refused_writes++;
        if (offset == 1) edge_accepted_writes++;
      end
    end

    // Read the word back
    final_word = stored;
    if (write && !expect_error) begin
      if (ram_window) begin
        final_word = data;
      end else begin
        final_word = {16'h0, 16'(lane_merge(stored, data, strobe))};
        if (kind == WINDOW_TIA) tia_model[address[7:2]] = final_word[15:0];
        else cal_model[address[7:2]] = final_word[15:0];
      end
    end
    read_expect(address, final_word, 1'b0);

    // Check the commit completed and nothing else moved
    read_expect(16'h00C, {29'd0, 1'b0, expected_epoch, 1'b0}, 1'b0);
    read_expect(16'h010, 32'h1 << IRQ_COMMIT_DONE, 1'b0);
    write_expect(16'h010, 32'h1 << IRQ_COMMIT_DONE, 4'hF, 1'b0);
    check_committed(name);
  endtask

  // Read-only registers and their expected values
  task automatic check_read_only(input logic [31:0] counters[COUNTER_COUNT]);
    read_expect(16'h000, 32'h50564C01, 1'b0);
    read_expect(16'h004, {16'(`PVL_L_FIX), 15'd0, 1'(ACO_BUILD)}, 1'b0);
    read_expect(16'h018, {16'd0, 8'd1, 8'd0}, 1'b0);
    read_expect(16'h020, counters[0], 1'b0);
    read_expect(16'h024, counters[1], 1'b0);
    read_expect(16'h028, counters[2], 1'b0);
    read_expect(16'h02C, counters[3], 1'b0);
    read_expect(16'h030, counters[4], 1'b0);
    read_expect(16'h034, counters[5], 1'b0);
    read_expect(16'h038, counters[6], 1'b0);
    read_expect(16'h044, counters[7], 1'b0);
    read_expect(16'h048, counters[8], 1'b0);
    read_expect(16'h068, counters[9], 1'b0);
  endtask

  logic [15:0] read_only_address[23] = '{
      16'h000,
      16'h004,
      16'h018,
      16'h00C,
      16'h020,
      16'h024,
      16'h028,
      16'h02C,
      16'h030,
      16'h034,
      16'h038,
      16'h03C,
      16'h040,
      16'h044,
      16'h048,
      16'h04C,
      16'h050,
      16'h054,
      16'h058,
      16'h05C,
      16'h060,
      16'h064,
      16'h068
  };
  logic [15:0] unmapped_address[12] = '{
      16'h01C,
      16'h070,
      16'h06C,
      16'h0FC,
      16'h148,
      16'h1FC,
      16'h400,
      16'h1000,
      16'h3FFC,
      16'h5000,
      16'h8400,
      16'hFFFC
  };

  logic [31:0] zero_counters[COUNTER_COUNT] = '{default: 32'd0};

  initial begin
    logic [31:0] value;
    bit error;
    int waits;
    int pulses_before;
    logic [31:0] counters[COUNTER_COUNT];

    foreach (lut_model[index]) lut_model[index] = $urandom();
    foreach (table_model[index]) table_model[index] = $urandom();

    // Access whose access phase is the first clock after reset
    $display("regs: access in the first clock after reset");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int index = 0; index < SHADOW_COUNT; index++) shadow_model[index] = shadow_reset[index];
    for (int entry = 0; entry < 64; entry++) tia_model[entry] = 16'h4000;
    for (int entry = 0; entry < 64; entry++) cal_model[entry] = 16'h0000;
    expected_new = build_cfg(shadow_reset);
    expected_old = expected_new;
    expected_tia_new = build_tia();
    expected_tia_old = expected_tia_new;
    expected_cal_new = build_cal();
    expected_cal_old = expected_cal_new;
    expected_epoch = 1'b0;
    check(!pready && !irq && !flush && !commit_req && !rx_enable, "outputs not idle in reset");
    psel   <= 1'b1;
    pwrite <= 1'b0;
    paddr  <= 16'h000;
    @(posedge clk);
    rst_n   <= 1'b1;
    penable <= 1'b1;
    @(posedge clk);
    check(!pready, "pready in the first clock after reset");
    @(posedge clk);
    check(pready && !pslverr && prdata == 32'h50564C01, "first access after reset failed");
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);

    $display("regs: reset values");
    check_committed("after reset");
    check_read_only(zero_counters);
    foreach (read_only_address[index]) begin
      if (read_only_address[index] > 16'h004 && read_only_address[index] < 16'h018) begin
        read_expect(read_only_address[index], 32'h0, 1'b0);
      end else if (read_only_address[index] >= 16'h03C) begin
        read_expect(read_only_address[index], 32'h0, 1'b0);
      end
    end
    read_expect(16'h008, 32'h0, 1'b0);
    read_expect(16'h010, 32'h0, 1'b0);
    read_expect(16'h014, 32'h0, 1'b0);
    check_shadows();

    $display("regs: read-only and unmapped addresses");
    foreach (read_only_address[index]) begin
      write_expect(read_only_address[index], 32'hFFFFFFFF, 4'hF, 1'b1);
    end
    check_read_only(zero_counters);
    read_expect(16'h00C, 32'h0, 1'b0);
    foreach (unmapped_address[index]) begin
      write_expect(unmapped_address[index], 32'hFFFFFFFF, 4'hF, 1'b1);
      read_expect(unmapped_address[index], 32'h0, 1'b1);
    end
    read_expect(16'h101, 32'h0, 1'b1);
    write_expect(16'h102, 32'hFFFFFFFF, 4'hF, 1'b1);
    check_shadows();

    $display("regs: status inputs");
    sat_total <= 32'hDEADBEEF;
    sat_frame <= 16'h1234;
    gain_code <= 6'h2A;
    background <= 16'h8001;
    ambient <= 16'h0123;
    sco_rate <= 24'h800002;
    seq_busy <= 1'b1;
    clocks(1);
    read_expect(16'h03C, 32'hDEADBEEF, 1'b0);
    read_expect(16'h040, 32'h00001234, 1'b0);
    read_expect(16'h04C, 32'h0000002A, 1'b0);
    read_expect(16'h050, 32'hFFFF8001, 1'b0);
    read_expect(16'h054, 32'h00000123, 1'b0);
    read_expect(16'h058, 32'hFF800002, 1'b0);
    read_expect(16'h00C, 32'h00000004, 1'b0);
    seq_busy <= 1'b0;

    $display("regs: frame results");
    fr_fine <= 16'hFFC3;
    fr_timestamp <= 64'h0123456789ABCDEF;
    pulse(PULSE_FRAME);
    fr_fine <= 16'h0001;
    fr_timestamp <= 64'h0;
    read_expect(16'h05C, 32'hFFFFFFC3, 1'b0);
    read_expect(16'h060, 32'h89ABCDEF, 1'b0);
    read_expect(16'h064, 32'h01234567, 1'b0);

    $display("regs: shadow writes with byte strobes");
    write_random_shadows();
    check_shadows();
    check_committed("shadow writes alone");

    $display("regs: commit while disabled");
    write_expect(16'h008, 32'h4, 4'h1, 1'b0);
    model_take();
    clocks(1);
    check_committed("commit while disabled");
    read_expect(16'h00C, {29'd0, 1'b0, expected_epoch, 1'b0}, 1'b0);
    read_expect(16'h010, 32'h1 << IRQ_COMMIT_DONE | 32'h1, 1'b0);
    write_expect(16'h010, 32'hFFFFFFFF, 4'hF, 1'b0);
    read_expect(16'h010, 32'h0, 1'b0);

    $display("regs: commit while enabled, refused writes while pending");
    write_expect(16'h008, 32'h1, 4'h1, 1'b0);
    clocks(1);
    check(rx_enable, "rx_enable not set");
    write_random_shadows();
    write_expect(16'h008, 32'h5, 4'h1, 1'b0);
    clocks(1);
    check(commit_req, "commit_req not raised");
    read_expect(16'h00C, {29'd0, 1'b0, expected_epoch, 1'b1}, 1'b0);
    write_expect(16'h100, 32'h123, 4'hF, 1'b1);
    write_expect(16'h144, 32'h0, 4'hF, 1'b1);
    write_expect(16'h204, 32'h1, 4'hF, 1'b1);
    write_expect(16'h304, 32'h1, 4'hF, 1'b1);
    write_expect(16'h3FC, 32'h1, 4'h1, 1'b1);
    write_expect(16'h4010, 32'h1, 4'hF, 1'b1);
    write_expect(16'h8010, 32'h1, 4'hF, 1'b1);
    write_expect(16'h008, 32'h5, 4'h1, 1'b1);
    check(rx_enable, "refused COMMIT changed ENABLE");
    write_expect(16'h014, 32'hFF, 4'h1, 1'b0);
    read_expect(16'h4010, lut_model[4], 1'b0);
    check_shadows();
    check_committed("while pending, before the take");

    // The AFE takes the commit, then the sequencer reports it drained
    pulse(PULSE_TAKE);
    model_take();
    clocks(1);
    check_committed("after commit_take");
    check(!commit_req, "commit_req still high after the take");
    read_expect(16'h00C, {29'd0, 1'b0, expected_epoch, 1'b1}, 1'b0);
    pulse(PULSE_TAKE);
    clocks(1);
    check_committed("second commit_take ignored");
    pulse(PULSE_DRAINED);
    clocks(2);
    check(irq, "irq not raised for COMMIT_DONE");
    read_expect(16'h00C, {29'd0, 1'b0, expected_epoch, 1'b0}, 1'b0);
    read_expect(16'h010, 32'h1 << IRQ_COMMIT_DONE, 1'b0);
    write_expect(16'h010, 32'h1 << IRQ_COMMIT_DONE, 4'hF, 1'b0);
    clocks(2);
    check(!irq, "irq still raised after W1C");

    $display("regs: soft reset while a commit is pending and not taken");
    write_random_shadows();
    write_expect(16'h008, 32'h5, 4'h1, 1'b0);
    pulses_before = flush_pulses;
    write_expect(16'h008, 32'h3, 4'h1, 1'b0);
    // Access in the flush clock itself
    read_expect(16'h000, 32'h50564C01, 1'b0);
    check(flush_pulses == pulses_before + 1, "soft reset gave no single flush pulse");
    model_take();
    check_committed("flush takes the commit");
    read_expect(16'h00C, {29'd0, 1'b0, expected_epoch, 1'b0}, 1'b0);
    check(rx_enable, "soft reset cleared ENABLE");

    $display("regs: soft reset after the commit was taken");
    write_random_shadows();
    write_expect(16'h008, 32'h5, 4'h1, 1'b0);
    pulse(PULSE_TAKE);
    model_take();
    write_expect(16'h008, 32'h3, 4'h1, 1'b0);
    clocks(1);
    check_committed("flush after take");
    read_expect(16'h00C, {29'd0, 1'b0, expected_epoch, 1'b0}, 1'b0);

    $display("regs: disable while pending");
    write_random_shadows();
    write_expect(16'h008, 32'h5, 4'h1, 1'b0);
    pulses_before = flush_pulses;
    write_expect(16'h008, 32'h0, 4'h1, 1'b0);
    clocks(2);
    check(flush_pulses == pulses_before + 1, "disable gave no flush pulse");
    check(flush_clock == last_completion + 1, "flush not in the clock after the write");
    model_take();
    check_committed("disable takes the commit");
    read_expect(16'h00C, {29'd0, 1'b0, expected_epoch, 1'b0}, 1'b0);
    pulses_before = flush_pulses;
    write_expect(16'h008, 32'h0, 4'h1, 1'b0);
    clocks(2);
    check(flush_pulses == pulses_before, "clearing a clear ENABLE flushed");

    $display("regs: soft reset and commit in one write");
    write_random_shadows();
    write_expect(16'h008, 32'h6, 4'h1, 1'b0);
    clocks(1);
    check_committed("soft reset first");
    check(flush, "no flush in the clock after the write");
    clocks(1);
    model_take();
    check_committed("commit after the soft reset, disabled");
    write_expect(16'h008, 32'h1, 4'h1, 1'b0);
    write_random_shadows();
    write_expect(16'h008, 32'h7, 4'h1, 1'b0);
    clocks(2);
    model_take();
    check_committed("commit after the soft reset, enabled");
    read_expect(16'h00C, {29'd0, 1'b0, expected_epoch, 1'b0}, 1'b0);

    $display("regs: CTRL byte strobes");
    write_expect(16'h008, 32'h6, 4'hE, 1'b0);
    clocks(1);
    check_committed("CTRL write without lane 0");
    read_expect(16'h008, 32'h1, 1'b0);
    write_expect(16'h008, 32'h0, 4'h1, 1'b0);

    $display("regs: LUT and table windows");
    for (int index = 0; index < 200; index++) begin
      logic [15:0] address;
      logic [31:0] data;
      data = $urandom();
      if ($urandom_range(1) != 0) begin
        address = 16'h4000 + 16'(4 * $urandom_range(1023));
        write_expect(address, data, 4'hF, 1'b0);
        read_expect(address, data, 1'b0);
      end else begin
        for (int entry = 0; entry < 8; entry++) data[4*entry+:4] = 4'($urandom_range(10));
        address = 16'h8000 + 16'(4 * $urandom_range(255));
        write_expect(address, data, 4'hF, 1'b0);
        read_expect(address, data, 1'b0);
      end
    end
    write_expect(16'h4000, 32'h0, 4'h7, 1'b1);
    write_expect(16'h8000, 32'h0, 4'hE, 1'b1);
    write_expect(16'h8004, 32'h0000_00B0, 4'hF, 1'b1);
    write_expect(16'h8008, 32'hF000_0000, 4'hF, 1'b1);
    write_expect(16'h800C, 32'hAAAA_AAAA, 4'hF, 1'b0);
    read_expect(16'h800C, 32'hAAAA_AAAA, 1'b0);
    check(strobe_clock_error == 0, "window strobe outside the first access clock");

    $display("regs: LUT window reads and writes held while the datapath reads the bank");
    held_accesses = 0;
    lut_busy_percent = 70;
    for (int index = 0; index < 100; index++) begin
      logic [15:0] address;
      logic [31:0] word;
      address = 16'h4000 + 16'(4 * $urandom_range(1023));
      if (index % 2 == 0) begin
        word = $urandom();
        write_expect(address, word, 4'hF, 1'b0);
        read_expect(address, word, 1'b0);
      end else begin
        read_expect(address, lut_model[address[11:2]], 1'b0);
      end
      if (index % 10 == 0) begin
        read_expect(16'h000, 32'h50564C01, 1'b0);
        address = 16'h8000 + 16'(4 * $urandom_range(255));
        read_expect(address, table_model[address[9:2]], 1'b0);
      end
    end
    lut_busy_percent = 0;
    clocks(1);
    check(held_accesses > 50, $sformatf("only %0d LUT window access clocks held", held_accesses));
    check(lut_access_errors == 0, $sformatf(
          "%0d LUT window accesses completed out of step with the LUT", lut_access_errors));
    check(strobe_clock_error == 0, "window strobe outside its access clock");

    $display("regs: window accesses around the clear of COMMIT_PENDING");
    write_expect(16'h008, 32'h1, 4'h1, 1'b0);
    write_expect(16'h010, 32'h1FF, 4'hF, 1'b0);
    for (int kind = 0; kind < 4; kind++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        clear_edge_access(window_kind_t'(kind), 1'b1, offset, 4'hF, 1'b0, 0,
                          window_data(window_kind_t'(kind)));
        clear_edge_access(window_kind_t'(kind), 1'b0, offset, 4'hF, 1'b0, 0, 32'h0);
      end
      clear_edge_access(window_kind_t'(kind), 1'b1, 1, 4'hF, 1'b1, 0,
                        window_data(window_kind_t'(kind)));
      clear_edge_access(window_kind_t'(kind), 1'b0, 1, 4'hF, 1'b1, 0, 32'h0);
    end
    check(edge_refused_writes == 2 && edge_accepted_writes == 4, $sformatf(
          "directed clear cases: %0d refused and %0d accepted RAM-window writes at the edge",
          edge_refused_writes, edge_accepted_writes));

    $display("regs: random window traffic around the clear of COMMIT_PENDING");
    edge_refused_writes = 0;
    edge_accepted_writes = 0;
    for (int index = 0; index < 400; index++) begin
      window_kind_t kind;
      logic [31:0] data;
      logic [3:0] strobe;
      bit write;
      int offset;
      int busy;
      kind = window_kind_t'($urandom_range(3));
      write = $urandom_range(3) != 0;
      data = window_data(kind);
      strobe = $urandom_range(4) != 0 ? 4'hF : 4'($urandom_range(15));
      if (kind == WINDOW_TABLE && $urandom_range(4) == 0) begin
        data[4*$urandom_range(7)+:4] = 4'($urandom_range(15, 11));
      end
      busy = (kind == WINDOW_LUT && $urandom_range(1) != 0) ? 60 : 0;

      // Most offsets lie next to the clear, some further out
      offset = $urandom_range(1) != 0 ? int'($urandom_range(2)) - 1 : int'($urandom_range(6)) - 3;
      if ($urandom_range(4) == 0) begin
        clear_edge_access(kind, write, 1, strobe, 1'b1, busy, data);
      end else begin
        clear_edge_access(kind, write, offset, strobe, 1'b0, busy, data);
      end
    end
    $display("regs: %0d RAM-window writes refused in the last pending clock, %0d accepted after it",
             edge_refused_writes, edge_accepted_writes);
    check(edge_refused_writes >= 5 && edge_accepted_writes >= 5, $sformatf(
          "random clear cases: only %0d refused and %0d accepted RAM-window writes at the edge",
          edge_refused_writes, edge_accepted_writes));
    check(lut_access_errors == 0, $sformatf(
          "%0d LUT window accesses completed out of step with the LUT", lut_access_errors));
    check(strobe_clock_error == 0, "window strobe outside its access clock");
    write_expect(16'h008, 32'h0, 4'h1, 1'b0);
    clocks(2);

    $display("regs: counters and interrupts");
    counters = zero_counters;
    write_expect(16'h014, 32'h1FF, 4'hF, 1'b0);
    write_expect(16'h010, 32'h1FF, 4'hF, 1'b0);
    for (int step = 0; step < 300; step++) begin
      logic [9:0] pattern;
      pattern = 10'($urandom());
      events <= pattern;
      clocks(1);
      for (int counter = 0; counter < COUNTER_COUNT; counter++) counters[counter] += pattern[counter];
    end
    events <= '0;
    clocks(1);
    check_read_only(counters);
    read_expect(16'h010, 32'h000001DE, 1'b0);
    check(irq, "irq not raised by events");

    // Clear and set of one bit in the same clock: the set wins
    fork
      write_expect(16'h010, 32'h2, 4'hF, 1'b0);
      begin
        @(posedge clk);
        events <= 10'h002;
        @(posedge clk);
        events <= '0;
      end
    join
    read_expect(16'h010, 32'h000001DE, 1'b0);
    write_expect(16'h014, 32'h0, 4'hF, 1'b0);
    clocks(2);
    check(!irq, "irq raised with every source disabled");
    write_expect(16'h010, 32'h1FF, 4'hF, 1'b0);
    write_expect(16'h014, 32'h1, 4'hF, 1'b0);
    pulse(PULSE_FRAME);
    check(!irq, "irq not registered");
    clocks(2);
    check(irq, "irq missing for FRAME_DONE");

    $display("regs: candidate drops");
    write_expect(16'h010, 32'h1FF, 4'hF, 1'b0);
    read_value(16'h068, value);
    pulse_events(10'h200);
    read_expect(16'h068, value + 1, 1'b0);
    read_expect(16'h010, 32'h100, 1'b0);
    write_expect(16'h014, 32'h100, 4'hF, 1'b0);
    clocks(2);
    check(irq, "irq missing for CAND_DROP");
    write_expect(16'h010, 32'h100, 4'h2, 1'b0);
    read_expect(16'h010, 32'h0, 1'b0);
    write_expect(16'h014, 32'h0, 4'hF, 1'b0);

    $display("regs: counter carry and saturation");
    dut.u_counters.count_low_reg[0] = 16'hFFFE;
    dut.u_counters.low_max_reg[0] = 1'b0;
    dut.u_counters.count_high_reg[0] = 16'h0000;
    dut.u_counters.high_max_reg[0] = 1'b0;
    dut.u_counters.count_low_reg[7] = 16'hFFFC;
    dut.u_counters.low_max_reg[7] = 1'b0;
    dut.u_counters.count_high_reg[7] = 16'hFFFF;
    dut.u_counters.high_max_reg[7] = 1'b1;
    clocks(1);
    pulse_events(10'h081);
    read_expect(16'h020, 32'h0000FFFF, 1'b0);
    pulse_events(10'h081);
    pulse_events(10'h081);
    read_expect(16'h020, 32'h00010001, 1'b0);
    repeat (6) pulse_events(10'h080);
    read_expect(16'h044, 32'hFFFFFFFF, 1'b0);

    $display("regs: reset in mid-traffic");
    write_random_shadows();
    write_expect(16'h008, 32'h1, 4'h1, 1'b0);
    write_expect(16'h008, 32'h5, 4'h1, 1'b0);
    fork
      begin
        apb_idle_due = 1'b0;
        psel    <= 1'b1;
        penable <= 1'b0;
        pwrite  <= 1'b1;
        paddr   <= 16'h4020;
        pwdata  <= 32'h1;
        pstrb   <= 4'hF;
        @(posedge clk);
        penable <= 1'b1;
        @(posedge clk);
      end
      begin
        @(posedge clk);
        events <= 10'h3FF;
      end
    join
    reset_all();
    penable <= 1'b0;
    psel <= 1'b0;
    events <= '0;
    clocks(1);
    check_committed("after reset in mid-traffic");
    check(!commit_req && !irq && !rx_enable, "state survived reset");
    // Access right after the reset again
    read_expect(16'h00C, 32'h0, 1'b0);
    check_read_only(zero_counters);
    check_shadows();
    read_expect(16'h010, 32'h0, 1'b0);

    $display("regs: %0d checks", checks);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish");
  end

  // Stop on a bus left in its access phase after the completion clock
  always @(posedge clk) begin
    if (apb_idle_due && apb_done_time < $realtime)
      $fatal(1, "APB bus not returned to idle after a transfer");
  end

  // Stop on a pulse input left high past its clock
  always @(posedge clk) begin
    if (pulse_idle_due && pulse_done_time < $realtime)
      $fatal(1, "event or commit input not returned to zero after its pulse");
  end

endmodule
