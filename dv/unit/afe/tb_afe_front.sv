// AFE front testbench
`include "pvl_defs.vh"

module tb_afe_front;

  localparam LAT_AFE = `PVL_LAT_AFE;
  localparam LAT_DET = `PVL_LAT_AFE + 2;
  localparam WATCHDOG_CLOCKS = 900000;
  localparam CFG_W = `PVL_CFG_W;
  localparam TIA_BUS_W = `PVL_TIA_BUS_W;
  localparam HISTORY = 1 << 20;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     flush;
  logic                     rx_enable;
  logic [   `PVL_ADC_W-1:0] s_adc_data;
  logic                     s_adc_valid;
  logic [  `PVL_GAIN_W-1:0] m_gain_code;
  logic                     m_gain_apply;
  logic [        CFG_W-1:0] cfg_new;
  logic [        CFG_W-1:0] cfg_old;
  logic                     cfg_epoch;
  logic [    TIA_BUS_W-1:0] tia_new;
  logic [    TIA_BUS_W-1:0] tia_old;
  logic                     commit_req;
  logic                     commit_take;
  logic                     gap_open;
  logic                     frame_start;
  logic [ `PVL_INDEX_W-1:0] frame_boundary;
  logic                     frame_end;
  logic [ `PVL_INDEX_W-1:0] frame_end_index;
  logic                     afe_valid;
  logic [`PVL_SAMPLE_W-1:0] afe_sample;
  logic [ `PVL_INDEX_W-1:0] afe_index;
  logic                     afe_epoch;
  logic                     det_valid;
  logic [              7:0] det_sample;
  logic [ `PVL_INDEX_W-1:0] det_index;
  logic                     det_epoch;
  logic [ `PVL_INDEX_W-1:0] gain_settled_index;
  logic                     lutp_valid;
  logic [ `PVL_INDEX_W-1:0] lutp_index;
  logic [`PVL_SAMPLE_W-1:0] lutp_background;
  logic [`PVL_SAMPLE_W-1:0] lutp_fine_gain;
  logic [ `PVL_CYCLE_W-1:0] cycle_count;
  logic [             31:0] sat_total;
  logic [             15:0] sat_frame;
  logic [             15:0] background;
  logic [             15:0] ambient;

  pvl_afe_front #(
      .ACO_BUILD(0)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .rx_enable         (rx_enable),
      .s_adc_data        (s_adc_data),
      .s_adc_valid       (s_adc_valid),
      .m_gain_code       (m_gain_code),
      .m_gain_apply      (m_gain_apply),
      .cfg_new           (cfg_new),
      .cfg_old           (cfg_old),
      .cfg_epoch         (cfg_epoch),
      .tia_new           (tia_new),
      .tia_old           (tia_old),
      .commit_req        (commit_req),
      .commit_take       (commit_take),
      .gap_open          (gap_open),
      .frame_start       (frame_start),
      .frame_boundary    (frame_boundary),
      .frame_end         (frame_end),
      .frame_end_index   (frame_end_index),
      .afe_valid         (afe_valid),
      .afe_sample        (afe_sample),
      .afe_index         (afe_index),
      .afe_epoch         (afe_epoch),
      .det_valid         (det_valid),
      .det_sample        (det_sample),
      .det_index         (det_index),
      .det_epoch         (det_epoch),
      .gain_settled_index(gain_settled_index),
      .lutp_valid        (lutp_valid),
      .lutp_index        (lutp_index),
      .lutp_background   (lutp_background),
      .lutp_fine_gain    (lutp_fine_gain),
      .cycle_count       (cycle_count),
      .sat_total         (sat_total),
      .sat_frame         (sat_frame),
      .background        (background),
      .ambient           (ambient)
  );

  always #5 clk = ~clk;

  typedef struct {
    int                  due;
    logic [15:0] sample;
    logic [31:0]         index;
    logic                epoch;
  } expect_t;

  typedef struct {
    logic [31:0] index;
    logic [15:0] background;
    logic [15:0] fine_gain;
  } entry_t;

  // Configuration the register file would hold
  logic [CFG_W-1:0] shadow_cfg;
  logic [TIA_BUS_W-1:0] shadow_tia;
  logic [CFG_W-1:0] epoch_cfg[2];
  logic [TIA_BUS_W-1:0] epoch_tia[2];

  // Reference state of the sample stream
  int cycle = 0;
  int errors = 0;
  int checked_afe = 0;
  int checked_det = 0;
  int entries_checked = 0;
  int switches = 0;
  int commits = 0;
  logic ready_model;
  logic [31:0] model_index;
  logic model_epoch;
  logic [1:0] model_gen;
  logic [5:0] applied_code;
  logic switch_pending;
  int switch_remaining;
  logic [5:0] switch_code;
  int settle_length;
  int settle_remaining;
  logic [31:0] model_sat_total;
  logic [31:0] sat_history[int];
  logic [31:0] settled_expect;
  int settled_due;
  logic [21:0] running;
  logic [12:0] running_step;
  logic previous_apply;
  logic previous_gap;
  logic previous_pending;
  logic expect_apply;
  logic [5:0] expect_code;
  logic check_strobe;

  // AGC reference
  logic [5:0] want_model;
  logic [31:0] slot_limit;
  logic slot_known;
  int agc_strobes = 0;
  int agc_drops = 0;
  logic agc_room_due = 1'b0;
  int agc_first_room = 0;
  int decisions_checked = 0;
  logic kill_at[int];
  expect_t afe_queue[$];
  expect_t det_queue[$];

  // Per-index record of the stream
  logic [15:0] x_at[int];
  logic mask_at[int];
  logic [1:0] gen_at[int];
  logic rail_at[int];
  int accept_cycle_at[int];
  logic [31:0] next_index_at_cycle[int];

  // AGC measurement reference
  typedef struct {
    logic [31:0] index;
    logic        mask;
    logic        rail;
    logic        high;
  } count_t;

  typedef struct {
    int due;
    int n;
    int h;
    int s;
  } measure_t;

  count_t count_rec[int];
  measure_t measure_queue[$];
  measure_t verdict_queue[$];
  int measures_checked = 0;
  logic window_active = 1'b0;
  int window_from;
  int window_close;
  logic [31:0] window_end;
  logic window_end_known;
  int window_n, window_h, window_s;
  int snap_n[int], snap_h[int], snap_s[int];
  int close_n, close_h, close_s;

  // Frame reference
  entry_t entry_queue[$];
  logic [15:0] model_background;
  logic [15:0] model_fine_gain;
  logic [15:0] model_ambient;
  logic frame_on;
  logic [31:0] frame_b;
  int frame_start_cycle;
  int frame_start_delay;
  int reset_cycle = -10;
  logic frame_end_known;
  logic [31:0] frame_e;
  logic header_done;
  logic [15:0] header_mean;
  int data_entries;
  int sat_frame_expect;
  logic sat_frame_pending;
  int sat_frame_check_cycle;
  real fine_error_max = 0.0;
  int reference_clamps = 0;
  longint last_reference_t = 0;
  real fine_gain_exact = 0.0;
  string mode;

  // Signal generator
  int adc_offset_true = 0;
  int ambient_level = 300;
  int ambient_step_index = -1;
  int ambient_step = 0;
  int flicker_amplitude = 0;
  int flicker_period = 40000;
  int noise_amplitude = 3;
  int rail_percent = 0;
  int modulation = 0;
  int frame_modulation = 600;
  longint model_fine_sum = -1;
  logic [31:0] mod_b = 32'hFFFF_FFFF;
  logic [31:0] mod_end = 32'h0;
  int preamble_table[512];
  real preamble_scale = 1.0;
  int valid_percent = 100;
  int force_rail_first = -1;
  int bump_first = -1;
  int gap_pulse_index = -1;
  int force_rail_last = -1;
  logic gap_after_frame = 1'b1;

  // Conversion of one code
  function automatic logic [15:0] convert(input logic [11:0] a, input logic e,
                                          input logic [5:0] code);
    longint c, g, v;
    logic [CFG_W-1:0] cfg;
    logic [TIA_BUS_W-1:0] tia;
    cfg = epoch_cfg[e];
    tia = epoch_tia[e];
    c   = longint'(a) - 2048 - longint'($signed(cfg[`PVL_CFG_ADC_OFFSET]));
    g   = longint'(tia[16*code+:16]);
    v   = (c * g + 2048) >>> 12;
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return v[15:0];
  endfunction

  function automatic int sat_range(input longint v, input longint low, input longint high);
    if (v < low) return int'(low);
    if (v > high) return int'(high);
    return int'(v);
  endfunction

  // Light level in ADC codes at raw index i
  function automatic logic [11:0] adc_code(input logic [31:0] i);
    real light;
    int  pos;
    light = 2048.0 + adc_offset_true + ambient_level;
    if (ambient_step_index >= 0 && int'(i) >= ambient_step_index) light += ambient_step;
    if (int'(i) >= bump_first && int'(i) < bump_first + 64) light += 1;
    if (flicker_amplitude != 0) begin
      // Mains flicker at the true sample rate, and a time-compressed one that moves within a frame
      light += flicker_amplitude * $sin(6.283185307 * ($signed(i) % flicker_period) / flicker_period);
      light += 4 * flicker_amplitude * $sin(6.283185307 * 100.0 * $signed(i) / 533.33e6 + 0.7);
      light += 3 * flicker_amplitude * $sin(6.283185307 * 120.0 * $signed(i) / 533.33e6 + 2.1);
    end
    light += $signed($urandom_range(2 * noise_amplitude)) - noise_amplitude;
    pos = int'(i - mod_b);
    if (modulation != 0 && pos >= -1152 && i != mod_end && pos < int'(mod_end - mod_b)) begin
      if (pos < -64) light += preamble_scale * preamble_table[(pos+1152)%512];
      else light += $signed($urandom_range(2 * modulation)) - modulation;
    end
    if (rail_percent != 0 && $urandom_range(99) < rail_percent)
      return $urandom_range(1) ? 12'd0 : 12'hFFF;
    if (int'(i) >= force_rail_first && int'(i) <= force_rail_last) return 12'hFFF;
    return 12'(sat_range(longint'(light), 0, 4095));
  endfunction

  // Rebuild the 64-sample block record
  function automatic logic block_good(input int b, input logic [1:0] gen);
    for (int i = 64 * b; i < 64 * b + 64; i++) begin
      if (!x_at.exists(i)) return 1'b0;
      if (mask_at[i] || gen_at[i] != gen) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic longint block_x(input int b);
    longint sum = 0;
    for (int i = 64 * b; i < 64 * b + 64; i++) sum += longint'($signed(x_at[i]));
    return sum >>> 4;
  endfunction

  function automatic longint block_q(input int b);
    longint sum = 0;
    longint x;
    for (int i = 64 * b; i < 64 * b + 64; i++) begin
      x = longint'($signed(x_at[i]));
      sum += (x * x) >> 13;
    end
    return sum >> 4;
  endfunction

  // Seed of the inverse square root
  function automatic longint seed(input int j);
    return longint'($floor(16384.0 / $sqrt((j + 0.5) / 64.0) + 0.5));
  endfunction

  // Inverse square root of a nonzero fine sum and its even shift, as the
  // specification states
  function automatic longint inverse_root(input longint f, output int s);
    longint fn, v, y, p, q, w;
    fn = f;
    s  = 0;
    while (fn < (64'd1 << 24)) begin
      fn = fn << 2;
      s += 2;
    end
    v = fn >> 10;
    y = seed(int'(fn >> 20));
    for (int step = 0; step < 2; step++) begin
      p = (v * y) >> 16;
      q = (p * y) >> 14;
      w = (q >= 49152) ? 0 : 49152 - q;
      y = (y * w) >> 15;
      if (y > 65535) y = 65535;
    end
    return y;
  endfunction

  // Fine gain as the specification states
  function automatic logic [15:0] fine_gain_of(input longint f, input logic [15:0] reference);
    longint y, t;
    int s;
    if (f == 0) return 16'hFFFF;
    y = inverse_root(f, s);
    t = (longint'(reference) * y) >> (15 - s / 2);
    last_reference_t = t;
    if (t >= (64'd1 << 17)) begin
      reference_clamps++;
      return 16'hFFFF;
    end
    t = (t + 1) >> 1;
    if (t > 65535) t = 65535;
    return t[15:0];
  endfunction

  // Guard and fine gain at frame_start
  task automatic model_frame_start(input logic [31:0] b, input int now);
    int guard_last, guard_first, fine_first, current_block;
    logic guard_ok, fine_ok;
    logic [1:0] gen;
    longint sum_x, sum_q, prod;
    logic [CFG_W-1:0] cfg;
    real ms;
    int count;
    entry_t entry;
    cfg = epoch_cfg[model_epoch];
    gen = model_gen;
    guard_last = int'(b - 1216) / 64 - 1;
    guard_first = guard_last - 7;
    fine_first = int'(b - 1088) / 64;
    current_block = int'(next_index_at_cycle[now-9]) / 64;
    guard_ok = (current_block - guard_first >= 8) && (current_block - guard_first <= 62);
    fine_ok = (current_block - fine_first >= 16) && (current_block - fine_first <= 62);
    sum_x = 0;
    sum_q = 0;
    for (int k = guard_first; k <= guard_last; k++) begin
      if (guard_ok && !block_good(k, gen)) guard_ok = 1'b0;
      if (guard_ok) sum_x += block_x(k);
    end
    for (int k = fine_first; k < fine_first + 16; k++) begin
      if (fine_ok && !block_good(k, gen)) fine_ok = 1'b0;
      if (fine_ok) sum_q += block_q(k);
    end
    if (guard_ok) model_background = 16'((sum_x + 16) >>> 5);
    model_fine_sum = fine_ok ? sum_q : -1;
    if (fine_ok) begin
      model_fine_gain = fine_gain_of(2 * sum_q, cfg[`PVL_CFG_FINE_REF]);
      // Compare with the double-precision gain over the same window
      ms = 0.0;
      count = 0;
      for (int i = 64 * fine_first; i < 64 * fine_first + 1024; i++) begin
        ms += real'($signed(x_at[i])) * real'($signed(x_at[i]));
        count++;
      end
      ms = ms / count;
      fine_gain_exact = (ms > 0.0) ? real'(cfg[`PVL_CFG_FINE_REF]) / $sqrt(ms) : 0.0;
      if (ms > 1.0e4 && model_fine_gain != 16'hFFFF) begin
        real exact, got, err;
        exact = real'(cfg[`PVL_CFG_FINE_REF]) / $sqrt(ms);
        got   = real'(model_fine_gain) / 16384.0;
        err   = (got - exact) / exact;
        if (err < 0) err = -err;
        if (err > fine_error_max) fine_error_max = err;
        // The floors of x * x >> 13 and of the block sums >> 4 can lower F by
        // 158, or 10112 / ms of the preamble's power, so a dim preamble's
        // gain can lie up to 5056 / ms above the exact one.
        if (err > 0.004 + 5056.0 / ms) begin
          $error("fine gain %f differs from the double reference %f by more than %f", got, exact,
                 0.004 + 5056.0 / ms);
          errors++;
        end
      end
    end
    prod = longint'($signed(model_background)) * longint'(model_fine_gain);
    model_ambient =
        16'(sat_range(((prod + 8192) >>> 14) - longint'(cfg[`PVL_CFG_LUT_BIAS]), -32768, 32767));
    entry.index = b - 64;
    entry.background = model_background;
    entry.fine_gain = model_fine_gain;
    entry_queue.push_back(entry);
    $display("tb_afe_front: frame at %0d, guard %0s %0d, fine gain %0s %h", b,
             guard_ok ? "ok" : "kept", $signed(model_background), fine_ok ? "ok" : "kept",
             model_fine_gain);
  endtask

  // Mean of one body
  function automatic longint body_mean(input logic [31:0] start);
    longint total = 32;
    longint run;
    for (int k = 0; k < 16; k++) begin
      run = 0;
      for (int i = 0; i < 64; i++) run += longint'($signed(x_at[int'(start)+64*k+i]));
      total += run >>> 4;
    end
    return total >>> 6;
  endfunction

  // Per-symbol entries once a body is complete
  task automatic model_body_done(input int pos);
    longint mean, bg;
    entry_t entry;
    int n;
    if (pos == 3264 + 1023) begin
      header_mean = 16'(body_mean(frame_b + 3264));
      header_done = 1'b1;
    end else if (pos >= 4352 + 1023 && (pos - 4352 - 1023) % 1088 == 0 && header_done) begin
      n = (pos - 4352 - 1023) / 1088;
      if (n >= 2000) return;
      if (frame_end_known && $signed(4288 + 1088 * n - int'(frame_e - frame_b)) >= 0) return;
      mean = body_mean(frame_b + 4352 + 1088 * n);
      bg = longint'($signed(model_background)) + mean - longint'($signed(header_mean));
      entry.index = frame_b + 4288 + 1088 * n;
      entry.background = 16'(sat_range(bg, -32768, 32767));
      entry.fine_gain = model_fine_gain;
      entry_queue.push_back(entry);
      data_entries++;
    end
  endtask

  // Reset the reference
  task automatic reset_model();
    model_index = 0;
    model_epoch = 1'b0;
    model_gen = 2'd0;
    applied_code = 6'd0;
    switch_pending = 1'b0;
    settle_remaining = 0;
    model_sat_total = 0;
    settled_expect = 0;
    settled_due = -1;
    running = 0;
    running_step = 0;
    afe_queue.delete();
    det_queue.delete();
    entry_queue.delete();
    model_background = 0;
    model_fine_gain = 16'h4000;
    model_ambient = 0;
    frame_on = 1'b0;
    sat_frame_pending = 1'b0;
    previous_apply = 1'b0;
    previous_pending = 1'b0;
    check_strobe = 1'b0;
    want_model = 6'd0;
    slot_known = 1'b0;
    verdict_queue.delete();
    kill_at.delete();
    x_at.delete();
    mask_at.delete();
    gen_at.delete();
    rail_at.delete();
  endtask

  // Register-file behaviour at a commit
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_epoch <= 1'b0;
      cfg_new <= epoch_cfg[0];
      cfg_old <= epoch_cfg[0];
      tia_new <= epoch_tia[0];
      tia_old <= epoch_tia[0];
      commit_req <= 1'b0;
    end else if (commit_take || (flush && commit_req)) begin
      // A flush applies a pending commit as the register file does
      cfg_old <= cfg_new;
      tia_old <= tia_new;
      cfg_new <= shadow_cfg;
      tia_new <= shadow_tia;
      cfg_epoch <= ~cfg_epoch;
      commit_req <= 1'b0;
    end
  end

  // Check the strobe in reset and in the first clock after it
  // The register takes its reset value in the first reset clock, so the
  // check starts one clock after rst_n is seen low and ends one clock after
  // it is seen high.
  logic reset_seen = 1'b0;
  always @(posedge clk) begin
    if (reset_seen && m_gain_apply !== 1'b0) begin
      $error("cycle %0d: m_gain_apply %b in reset or in the first clock after it", cycle,
             m_gain_apply);
      errors++;
    end
    reset_seen <= !rst_n;
  end

  // Reference model, clocked on the inputs of each clock
  always @(posedge clk) begin
    logic accept;
    logic take;
    logic switch_now;
    logic mask;
    logic rail;
    logic [5:0] code;
    logic [15:0] x;
    logic [16:0] d;
    longint dr;
    longint new_step;
    logic pending_before;
    expect_t e;
    next_index_at_cycle[cycle] = model_index;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: no finish after %0d clocks", cycle);
    if (!rst_n) begin
      reset_model();
      ready_model = 1'b0;
      reset_cycle = cycle;
    end else begin
      accept = s_adc_valid && ready_model;
      take   = accept && commit_req && gap_open;
      if (commit_take !== take) begin
        $error("cycle %0d: commit_take %b, expected %b", cycle, commit_take, take);
        errors++;
      end

      // Strobe rules
      if (m_gain_apply) begin
        if (!previous_gap || previous_pending || previous_apply) begin
          $error("cycle %0d: strobe outside a gap or while a switch waits", cycle);
          errors++;
        end
        switches++;
      end
      if (check_strobe && (m_gain_apply !== expect_apply || (expect_apply && m_gain_code !== expect_code))) begin
        $error("cycle %0d: strobe %b code %0d, expected strobe %b code %0d", cycle, m_gain_apply,
               m_gain_code, expect_apply, expect_code);
        errors++;
      end

      // Gain switch and settling mask
      pending_before = switch_pending;
      if (m_gain_apply) begin
        switch_pending = 1'b1;
        switch_remaining = cfg_new[`PVL_CFG_GAIN_DELAY];
        switch_code = m_gain_code;
        settle_length = cfg_new[`PVL_CFG_SETTLE];
      end
      switch_now = 1'b0;
      mask = 1'b0;
      if (accept) begin
        if (switch_pending && switch_remaining == 0) begin
          switch_now = 1'b1;
          switch_pending = 1'b0;
          applied_code = switch_code;
          settle_remaining = settle_length;
          settled_expect = model_index + settle_length;
          settled_due = cycle + 2;
        end else if (switch_pending) begin
          switch_remaining--;
        end
        mask = (settle_remaining != 0);
        if (settle_remaining != 0) settle_remaining--;
      end

      // AGC slot of the last frame end, from at least the shortest legal frame
      if (frame_end) begin
        logic [31:0] slot_e;
        slot_e = frame_end_index;
        if (((frame_end_index - frame_boundary) & 32'h00FF_FFFF) < 32'd5376)
          slot_e = frame_boundary + 32'd5376;
        slot_limit = slot_e + 32'd4352 - (((slot_e - frame_boundary) & 32'h00FF_FFFF) >> 13) - 32'd16;
        slot_known = 1'b1;
      end

      // Wanted AGC code, kept or dropped, and its strobe
      if (dut.u_gain.agc_want_reg !== want_model) begin
        $error("cycle %0d: AGC wanted code %0d, expected %0d", cycle, dut.u_gain.agc_want_reg,
               want_model);
        errors++;
        want_model = dut.u_gain.agc_want_reg;
      end
      if (flush || frame_start) kill_at[cycle] = 1'b1;
      begin
        logic agc, wanted, slot_ok, verdict;
        logic [31:0] slack;
        measure_t v;
        agc = cfg_new[`PVL_CFG_AGC_EN];
        wanted = want_model != m_gain_code;
        slack = slot_limit - (model_index + 32'(accept)) - 32'(cfg_new[`PVL_CFG_GAIN_DELAY]) -
            32'(cfg_new[`PVL_CFG_SETTLE]);
        slot_ok = slot_known && !slack[31];
        if (agc_room_due && wanted) agc_first_room = int'(slot_limit - (model_index + 32'(accept)));
        agc_room_due = 1'b0;
        verdict = 1'b0;
        if (verdict_queue.size() != 0 && verdict_queue[0].due == cycle) begin
          v = verdict_queue.pop_front();
          verdict = !kill_at.exists(cycle - 2) && !kill_at.exists(cycle - 1) && !kill_at.exists(cycle);
        end
        if (agc) begin
          expect_apply = gap_open && !pending_before && !m_gain_apply && wanted && slot_ok &&
              rx_enable && !flush && !frame_start && !take;
          expect_code = want_model;
          if (expect_apply) agc_strobes++;
        end else begin
          expect_apply = gap_open && !pending_before && !m_gain_apply &&
              (cfg_new[`PVL_CFG_MANUAL_CODE] != m_gain_code);
          expect_code = cfg_new[`PVL_CFG_MANUAL_CODE];
        end
        check_strobe = 1'b1;
        if (!agc || flush || frame_start || (wanted && !slot_ok)) begin
          if (agc && wanted && !flush && !frame_start) begin
            agc_drops++;
            $display("tb_afe_front: cycle %0d, AGC code %0d dropped, slot end %0d, next index %0d",
                     cycle, want_model, slot_limit, model_index + 32'(accept));
          end
          want_model = m_gain_code;
        end else if (verdict && !pending_before && !m_gain_apply && !wanted && rx_enable) begin
          logic down, up;
          int k, low, high;
          down = (v.s > cfg_new[`PVL_CFG_SAT_LIMIT]) || (2 * v.h > v.n);
          up = !down && (16 * v.h < v.n);
          k = m_gain_code;
          low = cfg_new[`PVL_CFG_AGC_MIN_CODE];
          high = cfg_new[`PVL_CFG_AGC_MAX_CODE];
          k = down ? k - 1 : up ? k + 1 : k;
          if (k < low) k = low;
          if (k > high) k = high;
          want_model = 6'(k);
          agc_room_due = 1'b1;
          decisions_checked++;
        end
      end
      previous_apply = m_gain_apply;
      previous_gap = gap_open;
      previous_pending = pending_before;

      if (take || (flush && commit_req)) begin
        epoch_cfg[~cfg_epoch] = shadow_cfg;
        epoch_tia[~cfg_epoch] = shadow_tia;
        commits++;
      end
      if (accept) begin
        if ((cfg_epoch ^ take) != model_epoch) begin
          model_epoch = ~model_epoch;
          model_gen   = model_gen + 1'b1;
        end
        code = applied_code;
        rail = (s_adc_data == 12'd0) || (s_adc_data == 12'hFFF);
        x = convert(s_adc_data, model_epoch, code);
        e.due = cycle + LAT_AFE;
        e.sample = x;
        e.index = model_index;
        e.epoch = model_epoch;
        afe_queue.push_back(e);

        // Detection recursion
        d = {x[15], x} - {running[21], running[21:6]};
        dr = (longint'($signed(d)) + 32) >>> 6;
        e.due = cycle + LAT_DET;
        e.sample = 16'(sat_range(dr, -128, 127));
        det_queue.push_back(e);
        new_step = ((longint'($signed(x)) * 64) - longint'($signed(running))) >>> 10;
        running = running + {{9{running_step[12]}}, running_step};
        running_step = 13'(new_step);

        begin
          longint level;
          level = 4 * (longint'(s_adc_data) - 2048 -
                       longint'($signed(epoch_cfg[cfg_epoch^take][`PVL_CFG_ADC_OFFSET])));
          if (level < 0) level = -level;
          count_rec[cycle+6] = '{
              model_index,
              mask,
              rail,
              level > longint'(epoch_cfg[cfg_epoch^take][`PVL_CFG_AGC_TARGET])
          };
        end
        if (rail && !mask) model_sat_total++;
        x_at[model_index] = x;
        mask_at[model_index] = mask;
        gen_at[model_index] = model_gen;
        rail_at[model_index] = rail;
        accept_cycle_at[model_index] = cycle;

        // Body sums of the frame
        if (frame_on && accept_cycle_at.exists(
                frame_b + 3264
            ) && accept_cycle_at[frame_b+3264] >= frame_start_cycle - 4) begin
          model_body_done(int'(model_index - frame_b));
        end
        model_index++;
      end
      sat_history[cycle] = model_sat_total;
      ready_model = 1'b1;
    end
    if (!rst_n) ready_model = 1'b0;
    cycle <= cycle + 1;
  end

  // Measurement windows of the AGC, counted one clock after each sample leaves the AFE
  always @(posedge clk) begin
    logic have;
    logic open;
    count_t r;
    measure_t m;
    if (!rst_n) begin
      window_active = 1'b0;
      measure_queue.delete();
      count_rec.delete();
    end else begin
      have = count_rec.exists(cycle);
      if (have) begin
        r = count_rec[cycle];
        count_rec.delete(cycle);
      end
      open = window_active && cycle >= window_from && (window_close < 0 || cycle <= window_close);

      // Frame window
      if (open && have && cycle >= window_from + 1) begin
        snap_n[r.index] = window_n;
        snap_h[r.index] = window_h;
        snap_s[r.index] = window_s;
        if (window_end_known && window_close < 0 && r.index == window_end) begin
          window_close = cycle;
          m.due = cycle + 1;
          m.n = window_n;
          m.h = window_h;
          m.s = window_s;
          if (!flush && !frame_start) measure_queue.push_back(m);
        end
        if (!r.mask) begin
          window_n++;
          window_h += r.high;
          window_s += r.rail;
        end
      end
      if (window_active && window_end_known && window_close == -2) begin
        window_close = cycle;
        m.due = cycle + 1;
        m.n = close_n;
        m.h = close_h;
        m.s = close_s;
        if (!flush && !frame_start) measure_queue.push_back(m);
      end

      // Close at an end that has left the AFE: at the counts recorded there when
      // it is the CP start of one of the last four data symbols, and at the
      // samples that left before this clock otherwise
      if (frame_end && window_active && !window_end_known) begin
        int end_pos;
        window_end_known = 1'b1;
        window_end = frame_end_index;
        end_pos = int'(frame_end_index - frame_b);
        if (snap_n.exists(frame_end_index)) begin
          window_close = -2;
          if (end_pos >= 4288 && (end_pos - 4288) % 1088 == 0 &&
              !snap_n.exists(frame_end_index + 4 * 1088)) begin
            close_n = snap_n[frame_end_index];
            close_h = snap_h[frame_end_index];
            close_s = snap_s[frame_end_index];
          end else begin
            close_n = window_n;
            close_h = window_h;
            close_s = window_s;
          end
        end
      end

      // Window start and flush
      if (flush) window_active = 1'b0;
      else if (frame_start) begin
        window_active = 1'b1;
        window_from = cycle + 1;
        window_close = -1;
        window_end_known = 1'b0;
        window_n = 0;
        window_h = 0;
        window_s = 0;
        snap_n.delete();
        snap_h.delete();
        snap_s.delete();
      end

      // Compare with the measurement handed to the gain schedule
      if (dut.measure_valid) begin
        if (measure_queue.size() == 0 || measure_queue[0].due != cycle) begin
          $error("cycle %0d: unexpected AGC measurement", cycle);
          errors++;
        end else begin
          m = measure_queue.pop_front();
          if (dut.measure_count != m.n || dut.measure_high != m.h || dut.measure_sat != m.s) begin
            $error("cycle %0d: AGC measurement n %0d h %0d s %0d, expected %0d %0d %0d", cycle,
                   dut.measure_count, dut.measure_high, dut.measure_sat, m.n, m.h, m.s);
            errors++;
          end
          measures_checked++;
          verdict_queue.push_back('{cycle + 2, m.n, m.h, m.s});
        end
      end else if (measure_queue.size() != 0 && measure_queue[0].due <= cycle) begin
        $error("cycle %0d: AGC measurement missing", cycle);
        errors++;
        void'(measure_queue.pop_front());
      end
    end
  end

  // Output checkers
  always @(posedge clk) begin
    if (rst_n) begin
      expect_t e;
      if (afe_valid) begin
        if (afe_queue.size() == 0 || afe_queue[0].due != cycle) begin
          $error("cycle %0d: unexpected afe output", cycle);
          errors++;
        end else begin
          e = afe_queue.pop_front();
          if (e.sample !== afe_sample || e.index !== afe_index || e.epoch !== afe_epoch) begin
            if (errors < 30)
              $error(
                  "cycle %0d: afe %h index %0d epoch %b, expected %h index %0d epoch %b",
                  cycle,
                  afe_sample,
                  afe_index,
                  afe_epoch,
                  e.sample,
                  e.index,
                  e.epoch
              );
            errors++;
          end
          checked_afe++;
        end
      end else if (afe_queue.size() != 0 && afe_queue[0].due <= cycle) begin
        $error("cycle %0d: afe output missing", cycle);
        errors++;
        void'(afe_queue.pop_front());
      end
      if (det_valid) begin
        if (det_queue.size() == 0 || det_queue[0].due != cycle) begin
          $error("cycle %0d: unexpected detection output", cycle);
          errors++;
        end else begin
          e = det_queue.pop_front();
          if (e.sample[7:0] !== det_sample || e.index !== det_index || e.epoch !== det_epoch) begin
            if (errors < 30)
              $error(
                  "cycle %0d: det %h index %0d, expected %h index %0d",
                  cycle,
                  det_sample,
                  det_index,
                  e.sample[7:0],
                  e.index
              );
            errors++;
          end
          checked_det++;
        end
      end
      if (cycle > reset_cycle + 3 && sat_history.exists(
              cycle - 3
          ) && sat_total !== sat_history[cycle-3]) begin
        $error("cycle %0d: sat_total %0d, expected %0d", cycle, sat_total, sat_history[cycle-3]);
        errors++;
      end
      if (cycle == settled_due && gain_settled_index !== settled_expect) begin
        $error("cycle %0d: gain_settled_index %0d, expected %0d", cycle, gain_settled_index,
               settled_expect);
        errors++;
      end
      if (lutp_valid) begin
        entry_t n;
        if (entry_queue.size() == 0) begin
          $error("cycle %0d: unexpected entry at index %0d", cycle, lutp_index);
          errors++;
        end else begin
          n = entry_queue.pop_front();
          if (n.index !== lutp_index || n.background !== lutp_background || n.fine_gain !== lutp_fine_gain) begin
            $error("cycle %0d: entry %0d %0d %h, expected %0d %0d %h", cycle, lutp_index,
                   $signed(lutp_background), lutp_fine_gain, n.index, $signed(n.background),
                   n.fine_gain);
            errors++;
          end
          if (n.index == frame_b - 64 && cycle - frame_start_cycle > 100) begin
            $error("cycle %0d: first entry %0d clocks after frame_start", cycle,
                   cycle - frame_start_cycle);
            errors++;
          end
          if (frame_start_delay < 1500 && $signed(lutp_index + 2048 - model_index) < 16) begin
            $error("cycle %0d: entry for index %0d comes too late", cycle, lutp_index);
            errors++;
          end
          entries_checked++;
        end
      end
      if (sat_frame_pending && cycle == sat_frame_check_cycle) begin
        if (sat_frame !== 16'(sat_frame_expect)) begin
          $error("cycle %0d: sat_frame %0d, expected %0d", cycle, sat_frame, sat_frame_expect);
          errors++;
        end
        sat_frame_pending = 1'b0;
      end
    end
  end

  // Stimulus
  task automatic clock_once();
    logic gap_pulse;
    s_adc_valid = ($urandom_range(99) < valid_percent);
    s_adc_data  = adc_code(model_index);
    gap_pulse   = (int'(model_index) == gap_pulse_index) && !gap_open;
    if (gap_pulse) gap_open = 1'b1;
    @(posedge clk);
    #1;
    if (gap_pulse) begin
      gap_open = 1'b0;
      gap_pulse_index = -1;
    end
    frame_start = 1'b0;
    frame_end = 1'b0;
    flush = 1'b0;
  endtask

  task automatic run_clocks(input int count);
    repeat (count) clock_once();
  endtask

  // Run until the next accepted index reaches a value
  task automatic run_to_index(input logic [31:0] target);
    while ($signed(model_index - target) < 0) clock_once();
  endtask

  task automatic commit(input logic [CFG_W-1:0] cfg, input logic [TIA_BUS_W-1:0] tia);
    shadow_cfg = cfg;
    shadow_tia = tia;
    commit_req = 1'b1;
    while (commit_req) clock_once();
  endtask

  function automatic logic [TIA_BUS_W-1:0] random_tia();
    logic [TIA_BUS_W-1:0] t;
    for (int g = 0; g < 64; g++) t[16*g+:16] = 16'($urandom_range(20000, 9000));
    t[16*63+:16] = 16'hFFFF;
    return t;
  endfunction

  // Check the background status after a frame start
  task automatic check_status();
    if (background !== model_background || ambient !== model_ambient) begin
      $error("status background %0d ambient %0d, expected %0d %0d", $signed(background),
             $signed(ambient), $signed(model_background), $signed(model_ambient));
      errors++;
    end
  endtask

  // One frame with a boundary B, N data symbols and chosen pulse times
  task automatic run_frame(input logic [31:0] b, input int n, input int start_delay,
                           input int end_delay);
    logic [31:0] e;
    e = b + 4288 + 1088 * n;
    mod_b = b;
    mod_end = e;
    modulation = frame_modulation;
    run_to_index(b - 1152);
    gap_open = 1'b0;
    run_to_index(b + start_delay);
    frame_start = 1'b1;
    frame_boundary = b;
    frame_on = 1'b1;
    frame_b = b;
    frame_start_cycle = cycle;
    frame_start_delay = start_delay;
    frame_end_known = 1'b0;
    header_done = 1'b0;
    model_frame_start(b, cycle);
    clock_once();
    run_clocks(120);
    check_status();
    if (end_delay < 0) begin
      run_to_index(b + 4288 + 100);
      frame_end = 1'b1;
      frame_end_index = e;
      frame_end_known = 1'b1;
      frame_e = e;
      clock_once();
      run_to_index(e);
    end else begin
      run_to_index(e + end_delay);
      frame_end = 1'b1;
      frame_end_index = e;
      frame_end_known = 1'b1;
      frame_e = e;
      clock_once();
    end
    // Saturated samples of the window
    sat_frame_expect = 0;
    for (int i = int'(b) - 1152; i < int'(e); i++)
      if (accept_cycle_at.exists(
              i
          ) && accept_cycle_at[i] >= frame_start_cycle - 4 && rail_at[i] && !mask_at[i])
        sat_frame_expect++;
    run_clocks(20);
    sat_frame_pending = 1'b1;
    sat_frame_check_cycle = cycle + 2;
    run_clocks(4);
    run_to_index(e + 1200);
    frame_on   = 1'b0;
    modulation = 0;
    gap_open   = gap_after_frame;
  endtask

  // Fine sum of the preamble group at boundary b, from the generator with
  // noise, flicker and rails off and a TIA gain of 0x4000 (x = 4 c)
  function automatic longint preamble_fine_sum(input logic [31:0] b);
    longint sum_q, block, x;
    int first;
    sum_q = 0;
    first = 64 * (int'(b - 1088) / 64);
    for (int k = 0; k < 16; k++) begin
      block = 0;
      for (int i = 0; i < 64; i++) begin
        x = 4 * (longint'(adc_code(32'(first + 64 * k + i))) - 2048);
        block += (x * x) >> 13;
      end
      sum_q += block >> 4;
    end
    return 2 * sum_q;
  endfunction

  // Fine gains of 4 and above, which the Q2.14 field cannot hold: a dim
  // preamble at the reset FINE_REF and a large FINE_REF on a full preamble,
  // then a dim preamble whose gain stays below 4, and a FINE_REF for which
  // t = 2^17 - 1 rounds up to 2^16
  task automatic gain_clamp_frames(input logic [CFG_W-1:0] base_cfg,
                                   input logic [TIA_BUS_W-1:0] tia);
    automatic real scales[3] = '{0.35, 1.0, 0.5};
    automatic logic [15:0] references[3] = '{16'h0800, 16'h9000, 16'h0800};
    logic [CFG_W-1:0] cfg;
    int clamps_before;
    int clamped_frames;
    clamped_frames = 0;
    cfg = base_cfg;
    cfg[`PVL_CFG_MANUAL_CODE] = 6'd0;
    cfg[`PVL_CFG_GAIN_DELAY] = 8'd4;
    cfg[`PVL_CFG_SETTLE] = 8'd8;
    ambient_level = 0;
    for (int k = 0; k < 3; k++) begin
      cfg[`PVL_CFG_FINE_REF] = references[k];
      commit(cfg, tia);
      run_clocks(2000);
      preamble_scale = scales[k];
      clamps_before = reference_clamps;
      run_frame(model_index + 6000, 1, 600, -1);
      $display("tb_afe_front: FINE_REF %h, preamble scale %0.2f, gain %0.3f in double precision, fine gain %h",
               references[k], scales[k], fine_gain_exact, model_fine_gain);
      if (model_fine_sum <= 0) begin
        $error("frame %0d: the preamble group was not usable", k);
        errors++;
      end
      // Compare the saturation with the double-precision gain
      if (fine_gain_exact >= 4.01 && (model_fine_gain != 16'hFFFF || reference_clamps == clamps_before)) begin
        $error("frame %0d: gain %0.3f gave %h without the reference clamp", k, fine_gain_exact,
               model_fine_gain);
        errors++;
      end
      if (fine_gain_exact < 3.99 && model_fine_gain == 16'hFFFF) begin
        $error("frame %0d: gain %0.3f saturated", k, fine_gain_exact);
        errors++;
      end
      if (reference_clamps != clamps_before) clamped_frames++;
    end
    preamble_scale = 1.0;

    // Choose the level and FINE_REF of the rounding carry
    begin
      logic [31:0] b;
      longint f, y, reference;
      int shift;
      bit found;
      noise_amplitude = 0;
      flicker_amplitude = 0;
      b = model_index + 9000;
      mod_b = b;
      mod_end = b + 4288 + 1088;
      modulation = frame_modulation;
      found = 1'b0;
      for (int level = 1400; level < 1700 && !found; level++) begin
        ambient_level = level;
        f = preamble_fine_sum(b);
        y = inverse_root(f, shift);
        reference = ((longint'(131071) << (15 - shift / 2)) + y - 1) / y;
        found = (reference <= 65535) && (((reference * y) >> (15 - shift / 2)) == 131071);
      end
      if (!found) begin
        $error("no level from 1400 to 1699 gives t = 131071 with a 16-bit FINE_REF");
        errors++;
      end
      cfg[`PVL_CFG_FINE_REF] = 16'(reference);
      commit(cfg, tia);
      run_frame(b, 1, 600, -1);
      $display("tb_afe_front: FINE_REF %h, level %0d, F %0d, t %0d, gain %0.5f in double precision, fine gain %h",
               cfg[`PVL_CFG_FINE_REF], ambient_level, f, last_reference_t, fine_gain_exact,
               model_fine_gain);
      if (2 * model_fine_sum != f || last_reference_t != 131071 || model_fine_gain != 16'hFFFF) begin
        $error("rounding carry: F %0d (expected %0d), t %0d, fine gain %h, expected t = 131071 and 0xFFFF",
               2 * model_fine_sum, f, last_reference_t, model_fine_gain);
        errors++;
      end
      // The clamped gain stays within the double-precision bound
      if (fine_gain_exact > 0.0) begin
        real ms, error_value;
        ms = (real'(reference) / fine_gain_exact) ** 2;
        error_value = (65535.0 / 16384.0 - fine_gain_exact) / fine_gain_exact;
        if (error_value < 0.0) error_value = -error_value;
        if (error_value > 0.004 + 5056.0 / ms) begin
          $error("rounding carry: 0xFFFF lies %f from the double-precision gain %f", error_value,
                 fine_gain_exact);
          errors++;
        end
      end
      noise_amplitude = 3;
      ambient_level = 0;
    end

    s_adc_valid   = 1'b0;
    valid_percent = 0;
    run_clocks(20);
    if (entry_queue.size() != 0) begin
      $error("%0d entries never came", entry_queue.size());
      errors++;
    end
    $display("tb_afe_front: %0d afe samples, %0d entries, %0d frames with the reference clamp, %0d errors",
             checked_afe, entries_checked, clamped_frames, errors);
    if (errors == 0 && entries_checked >= 6 && clamped_frames == 2) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  endtask

  // A loud frame that ends at B + 4288 with frame_end on sample B + end_at,
  // and the one AGC step down that must follow it inside its slot
  task automatic agc_header_step(input logic [31:0] b, input int end_at, input string name);
    int strobes_before;
    int drops_before;
    logic [5:0] code_before;
    strobes_before = agc_strobes;
    drops_before = agc_drops;
    code_before = m_gain_code;
    run_frame(b, 0, 300, end_at - 4288);
    run_clocks(2000);
    $display("tb_afe_front: %s, slot end B + %0d, room of %0d samples at the first slot test, %0d strobes",
             name, slot_limit - b, agc_first_room, agc_strobes - strobes_before);
    if (agc_strobes - strobes_before != 1 || agc_drops != drops_before ||
        m_gain_code != code_before - 1) begin
      $error("AGC step after a %s gave %0d strobes, %0d drops and code %0d, expected 1, 0 and %0d",
             name, agc_strobes - strobes_before, agc_drops - drops_before, m_gain_code,
             code_before - 1);
      errors++;
    end
  endtask

  initial begin
    logic [CFG_W-1:0] cfg;
    logic [TIA_BUS_W-1:0] tia;
    for (int i = 0; i < 512; i++) preamble_table[i] = $signed($urandom_range(1000)) - 500;
    cfg = '0;
    cfg[`PVL_CFG_GAIN_DELAY] = 8'h10;
    cfg[`PVL_CFG_SETTLE] = 8'h20;
    cfg[`PVL_CFG_AGC_TARGET] = 16'h0800;
    cfg[`PVL_CFG_AGC_MAX_CODE] = 6'h3F;
    cfg[`PVL_CFG_SAT_LIMIT] = 16'h0010;
    cfg[`PVL_CFG_LUT_BIAS] = 16'h8000;
    cfg[`PVL_CFG_FINE_REF] = 16'h0800;
    epoch_cfg[0] = cfg;
    epoch_cfg[1] = cfg;
    tia = '0;
    for (int g = 0; g < 64; g++) tia[16*g+:16] = 16'h4000;
    epoch_tia[0] = tia;
    epoch_tia[1] = tia;
    shadow_cfg = cfg;
    shadow_tia = tia;
    s_adc_valid = 1'b0;
    s_adc_data = 12'd0;
    flush = 1'b0;
    rx_enable = 1'b1;
    gap_open = 1'b1;
    frame_start = 1'b0;
    frame_end = 1'b0;
    frame_boundary = 0;
    frame_end_index = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    s_adc_valid = 1'b1;
    rst_n = 1'b1;

    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    $display("tb_afe_front: mode %s", mode);
    if (mode == "gain_clamp") gain_clamp_frames(cfg, tia);

    $display("tb_afe_front: offset and rails at unity gain");
    rail_percent = 10;
    run_clocks(3000);
    valid_percent = 60;
    run_clocks(3000);
    cfg[`PVL_CFG_ADC_OFFSET] = 12'hF38;
    tia = random_tia();
    commit(cfg, tia);
    run_clocks(2000);

    $display("tb_afe_front: gain switches, %0d afe samples checked", checked_afe);
    for (int k = 0; k < 12; k++) begin
      automatic int delays [6] = '{0, 1, 2, 5, 37, 255};
      automatic int settles[5] = '{0, 1, 3, 64, 255};
      cfg[`PVL_CFG_GAIN_DELAY] = 8'(delays[k%6]);
      cfg[`PVL_CFG_SETTLE] = 8'(settles[k%5]);
      cfg[`PVL_CFG_MANUAL_CODE] = 6'($urandom_range(62));
      valid_percent = (k % 2 == 0) ? 100 : 70;
      commit(cfg, tia);
      for (int j = 0; j < 40; j++) begin
        gap_open = $urandom_range(3) != 0;
        run_clocks($urandom_range(20, 1));
      end
      gap_open = 1'b1;
      run_clocks(600);
      if (k == 6) begin
        $display("tb_afe_front: reset in mid-traffic");
        rst_n = 1'b0;
        run_clocks(2);
        rst_n = 1'b1;
        run_clocks(50);
      end
    end

    $display("tb_afe_front: commits at random clocks");
    for (int k = 0; k < 10; k++) begin
      cfg[`PVL_CFG_ADC_OFFSET] = 12'($urandom_range(400)) - 12'd200;
      cfg[`PVL_CFG_MANUAL_CODE] = 6'($urandom_range(62));
      tia = random_tia();
      shadow_cfg = cfg;
      shadow_tia = tia;
      commit_req = 1'b1;
      for (int j = 0; j < 30 && commit_req; j++) begin
        gap_open = $urandom_range(1);
        run_clocks($urandom_range(4, 1));
      end
      gap_open = 1'b1;
      while (commit_req) clock_once();
      run_clocks(300);
    end

    $display("tb_afe_front: flush applies a pending commit");
    for (int k = 0; k < 4; k++) begin
      cfg[`PVL_CFG_ADC_OFFSET] = 12'($urandom_range(400)) - 12'd200;
      tia = random_tia();
      shadow_cfg = cfg;
      shadow_tia = tia;
      gap_open = 1'b0;
      commit_req = 1'b1;
      run_clocks($urandom_range(30, 1));
      flush = 1'b1;
      clock_once();
      gap_open = 1'b1;
      run_clocks(500);
    end

    $display("tb_afe_front: frames with flicker and an ambient step");
    rail_percent = 0;
    valid_percent = 100;
    cfg[`PVL_CFG_ADC_OFFSET] = 12'd0;
    cfg[`PVL_CFG_MANUAL_CODE] = 6'd0;
    cfg[`PVL_CFG_GAIN_DELAY] = 8'd4;
    cfg[`PVL_CFG_SETTLE] = 8'd8;
    tia = '0;
    for (int g = 0; g < 64; g++) tia[16*g+:16] = 16'h4000;
    commit(cfg, tia);
    run_clocks(6000);
    flicker_amplitude = 60;
    flicker_period = 30011;
    run_frame(model_index + 6000, 3, 300, -1);
    ambient_step_index = int'(model_index) + 6000 + 4352 + 1088 * 2 + 500;
    ambient_step = 150;
    run_frame(model_index + 6000, 5, 1200, 300);
    valid_percent = 80;
    run_frame(model_index + 5000, 2, 700, 2500);
    run_frame(model_index + 4352, 1, 160, 2900);
    $display("tb_afe_front: late frame start keeps the guard values");
    run_frame(model_index + 6000, 1, 3700, -1);
    $display("tb_afe_front: saturation in a frame and a different fine reference");
    rail_percent = 2;
    cfg[`PVL_CFG_FINE_REF] = 16'h1234;
    cfg[`PVL_CFG_LUT_BIAS] = 16'h2000;
    commit(cfg, tia);
    run_clocks(6000);
    force_rail_first = int'(model_index) + 6000 + 4288 + 1088 * 2 - 1;
    force_rail_last  = force_rail_first + 1;
    run_frame(model_index + 6000, 2, 500, 1000);
    force_rail_first = int'(model_index) + 6000 + 4288 + 1088 - 2;
    force_rail_last  = force_rail_first + 3;
    run_frame(model_index + 6000, 1, 500, -1);
    rail_percent = 0;

    $display("tb_afe_front: commit inside the guard window");
    begin
      logic [31:0] b;
      b = model_index + 6000;
      run_to_index(b - 1400);
      cfg[`PVL_CFG_ADC_OFFSET] = 12'd3;
      commit(cfg, tia);
      run_frame(b, 1, 600, -1);

      $display("tb_afe_front: gain switch inside the short preamble");
      b = model_index + 6000;
      run_to_index(b - 3000);
      cfg[`PVL_CFG_MANUAL_CODE] = 6'd9;
      cfg[`PVL_CFG_GAIN_DELAY] = 8'd150;
      tia[16*9+:16] = 16'h3800;
      commit(cfg, tia);
      gap_open = 1'b0;
      run_to_index(b - 1200);
      gap_open = 1'b1;
      clock_once();
      gap_open = 1'b0;
      run_frame(b, 1, 600, -1);
    end

    $display("tb_afe_front: gain switch inside a frame window");
    begin
      logic [31:0] b;
      b = model_index + 6000;
      cfg[`PVL_CFG_MANUAL_CODE] = 6'd5;
      cfg[`PVL_CFG_GAIN_DELAY] = 8'd255;
      cfg[`PVL_CFG_SETTLE] = 8'd40;
      rail_percent = 20;
      commit(cfg, tia);
      gap_open = 1'b0;
      gap_pulse_index = int'(b) - 100;
      run_frame(b, 1, 150, -1);
      rail_percent = 0;
      cfg[`PVL_CFG_GAIN_DELAY] = 8'd4;
      cfg[`PVL_CFG_SETTLE] = 8'd8;
    end

    $display("tb_afe_front: guard sum on a rounding tie");
    begin
      logic [31:0] b;
      noise_amplitude = 0;
      flicker_amplitude = 0;
      cfg[`PVL_CFG_MANUAL_CODE] = 6'd0;
      commit(cfg, tia);
      b = model_index + 6000;
      bump_first = 64 * ((int'(b) - 1216) / 64 - 4);
      run_frame(b, 1, 600, -1);
      bump_first = -1;
      noise_amplitude = 3;
    end

    // A dark link gives a fine sum of zero, for which the fine gain is 0xFFFF
    $display("tb_afe_front: dark preamble with a fine sum of zero");
    begin
      int step_index_kept;
      int ambient_kept;
      step_index_kept = ambient_step_index;
      ambient_kept = ambient_level;
      noise_amplitude = 0;
      flicker_amplitude = 0;
      ambient_step_index = -1;
      ambient_level = 0;
      frame_modulation = 0;
      run_frame(model_index + 6000, 1, 600, -1);
      if (model_fine_sum != 0) begin
        $error("the dark preamble gave a fine sum of %0d, not zero", model_fine_sum);
        errors++;
      end
      frame_modulation = 600;
      ambient_level = ambient_kept;
      ambient_step_index = step_index_kept;
      noise_amplitude = 3;
    end

    $display("tb_afe_front: random frames");
    for (int k = 0; k < 12; k++) begin
      automatic int ends[4] = '{-1, 150, 1400, 2900};
      valid_percent = $urandom_range(1) ? 100 : $urandom_range(95, 60);
      flicker_amplitude = $urandom_range(80);
      run_frame(model_index + $urandom_range(8000, 4352), $urandom_range(3, 1), $urandom_range(
                1250, 150), ends[k%4]);
    end
    valid_percent = 100;

    $display("tb_afe_front: flush in mid-frame");
    mod_b = model_index + 6000;
    mod_end = mod_b + 4288 + 1088 * 4;
    modulation = 600;
    run_to_index(mod_b + 400);
    frame_start = 1'b1;
    frame_boundary = mod_b;
    frame_on = 1'b1;
    frame_b = mod_b;
    frame_start_cycle = cycle;
    frame_start_delay = 400;
    frame_end_known = 1'b0;
    header_done = 1'b0;
    model_frame_start(mod_b, cycle);
    clock_once();
    run_to_index(mod_b + 4352 + 1088 + 500);
    flush = 1'b1;
    frame_on = 1'b0;
    clock_once();
    run_to_index(mod_end + 2000);
    modulation = 0;

    $display("tb_afe_front: AGC holds the code over long guards");
    cfg[`PVL_CFG_MANUAL_CODE] = 6'd20;
    commit(cfg, tia);
    run_clocks(200);
    cfg[`PVL_CFG_AGC_EN] = 1'b1;
    cfg[`PVL_CFG_AGC_MIN_CODE] = 6'd0;
    cfg[`PVL_CFG_AGC_MAX_CODE] = 6'd40;
    cfg[`PVL_CFG_AGC_TARGET] = 16'd800;
    cfg[`PVL_CFG_GAIN_DELAY] = 8'd16;
    cfg[`PVL_CFG_SETTLE] = 8'd32;
    commit(cfg, tia);
    ambient_step_index = -1;
    flicker_amplitude = 0;
    begin
      int strobes_before;
      int drops_before;
      logic [5:0] code_before;
      // Quiet and loud guards give no measurement
      strobes_before = switches;
      code_before = m_gain_code;
      noise_amplitude = 20;
      run_clocks(20000);
      noise_amplitude = 1500;
      run_clocks(20000);
      noise_amplitude = 3;
      if (switches != strobes_before || m_gain_code != code_before) begin
        $error("AGC changed the code over guards (%0d to %0d, %0d strobes)", code_before,
               m_gain_code, switches - strobes_before);
        errors++;
      end

      $display("tb_afe_front: AGC step issued inside the slot of each frame");
      strobes_before = agc_strobes;
      run_frame(model_index + 6000, 3, 300, -1);
      run_clocks(200);
      run_frame(model_index + 4352, 2, 300, 2900);
      run_clocks(200);
      run_frame(model_index + 4352, 5, 300, 150);
      run_clocks(200);
      $display("tb_afe_front: AGC code %0d after three loud frames, %0d strobes", m_gain_code,
               agc_strobes - strobes_before);
      if (agc_strobes - strobes_before != 3 || m_gain_code != code_before - 3) begin
        $error("AGC gave %0d strobes and code %0d after three loud frames, expected 3 and %0d",
               agc_strobes - strobes_before, m_gain_code, code_before - 3);
        errors++;
      end

      $display("tb_afe_front: AGC step dropped when its slot has passed");
      cfg[`PVL_CFG_GAIN_DELAY] = 8'd255;
      cfg[`PVL_CFG_SETTLE] = 8'd255;
      commit(cfg, tia);
      strobes_before = agc_strobes;
      drops_before = agc_drops;
      code_before = m_gain_code;
      // A late frame_end leaves less than the switch and settling
      run_frame(model_index + 6000, 1, 300, 3900);
      run_clocks(200);
      // The gap stays shut until the slot has passed
      gap_after_frame = 1'b0;
      run_frame(model_index + 6000, 2, 300, 150);
      run_to_index(frame_e + 4352);
      gap_after_frame = 1'b1;
      gap_open = 1'b1;
      run_clocks(2000);
      if (agc_strobes != strobes_before || agc_drops - drops_before != 2 || m_gain_code != code_before) begin
        $error("late AGC steps gave %0d strobes, %0d drops and code %0d, expected 0, 2 and %0d",
               agc_strobes - strobes_before, agc_drops - drops_before, m_gain_code, code_before);
        errors++;
      end
      // The same frame with its end in time still steps
      run_frame(model_index + 6000, 1, 300, 150);
      run_clocks(2000);
      if (agc_strobes - strobes_before != 1 || m_gain_code != code_before - 1) begin
        $error("AGC step after a timely end gave %0d strobes and code %0d, expected 1 and %0d",
               agc_strobes - strobes_before, m_gain_code, code_before - 1);
        errors++;
      end

      // A failed header ends the frame at B + 4288. Its frame_end comes three
      // clocks after the DCO decision at B + 8218.
      $display("tb_afe_front: AGC step after a failed header at GAIN_DELAY 200 and SETTLE 200");
      cfg[`PVL_CFG_GAIN_DELAY] = 8'd200;
      cfg[`PVL_CFG_SETTLE] = 8'd200;
      commit(cfg, tia);
      agc_header_step(model_index + 6000, 8221, "failed header");

      // A header timeout is found when sample B + 9216 leaves the AFE, and its
      // frame_end comes five clocks after that.
      $display("tb_afe_front: AGC step after a header timeout at the reset GAIN_TIMING");
      cfg[`PVL_CFG_GAIN_DELAY] = 8'd16;
      cfg[`PVL_CFG_SETTLE] = 8'd32;
      commit(cfg, tia);
      agc_header_step(model_index + 6000, `PVL_LAT_AFE + 9216 + 5, "header timeout");
    end

    s_adc_valid   = 1'b0;
    valid_percent = 0;
    run_clocks(20);
    if (entry_queue.size() != 0) begin
      $error("%0d entries never came", entry_queue.size());
      errors++;
    end
    $display(
        "tb_afe_front: %0d afe and %0d detection samples, %0d entries, %0d measurements, %0d strobes, %0d commits, fine gain error %f, %0d errors",
        checked_afe, checked_det, entries_checked, measures_checked, switches, commits,
        fine_error_max, errors);
    $display("tb_afe_front: %0d AGC decisions checked, %0d AGC strobes, %0d AGC codes dropped",
             decisions_checked, agc_strobes, agc_drops);
    if (errors == 0 && checked_afe > 100000 && entries_checked > 10 && switches > 10 &&
        measures_checked > 20 && agc_strobes >= 4 && agc_drops >= 2)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
