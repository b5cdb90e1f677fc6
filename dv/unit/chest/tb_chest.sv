// Channel estimation unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_chest;

`ifdef PVL_ACO
  localparam ACO_BUILD = 1;
`else
  localparam ACO_BUILD = 0;
`endif
  localparam WATCHDOG_CYCLES = 1500000;
  localparam SYMBOL_CLOCKS = 1088;
  localparam BACKOFF = 8;
  localparam real PI = 3.14159265358979323846;
  localparam real AMPLITUDE = 9000.0;
  localparam SPREAD_FRAMES = 24;
  // Two training symbols at 15 dB give about 0.31/64 before the rounding to
  // 1/64 and 0.42/64 after it. The ACO build has half the subcarriers.
  localparam real SPREAD_LIMIT = (ACO_BUILD != 0) ? 0.65 : 0.5;

`include "../shared/tb_random.svh"
  tb_random random;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   flush = 1'b0;
  logic [ `PVL_CFG_W-1:0] cfg = '0;
  logic [`PVL_CAL_BUS_W-1:0] cal_table = '0;
  bit                     link_phase = 1'b0;
  logic                   hdr_done = 1'b0;
  logic                   hdr_ok = 1'b0;
  logic [           63:0] hdr_bits = '0;
  logic [           23:0] sco_rate = '0;
  logic                   clip_valid = 1'b0;
  logic [           15:0] clip_ratio = '0;
  logic [`PVL_STAG_W-1:0] clip_tag = '0;
  logic                   s_valid = 1'b0;
  logic [   `PVL_K_W-1:0] s_k = '0;
  logic [           15:0] s_re = '0;
  logic [           15:0] s_im = '0;
  logic                   s_pilot = 1'b0;
  logic                   s_first = 1'b0;
  logic                   s_last = 1'b0;
  logic [`PVL_STAG_W-1:0] s_tag = '0;
  wire                    m_valid;
  wire  [   `PVL_K_W-1:0] m_k;
  wire  [           15:0] m_y_re;
  wire  [           15:0] m_y_im;
  wire  [           15:0] m_h_re;
  wire  [           15:0] m_h_im;
  wire  [           15:0] m_noise;
  wire                    m_first;
  wire                    m_last;
  wire  [`PVL_STAG_W-1:0] m_tag;
  wire                    pg_valid;
  wire  [           15:0] pg_gain_re;
  wire  [           15:0] pg_gain_im;
  wire  [           15:0] pg_slope;
  wire                    sco_err_valid;
  wire  [           15:0] sco_err;
  wire                    sco_init_valid;
  wire  [           23:0] sco_init_rate;
  wire                    fine_valid;
  wire  [           15:0] fine_offset;
  wire  [            1:0] fine_frame;
  logic [            1:0] frame_tag = 2'd0;

  always #0.9375 clk = ~clk;

  pvl_chest #(
      .ACO_BUILD(ACO_BUILD)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .cfg_new       (cfg),
      .cfg_old       (cfg),
      .cal_new       (cal_table),
      .cal_old       (cal_table),
      .cfg_epoch     (1'b0),
      .hdr_done      (hdr_done),
      .hdr_ok        (hdr_ok),
      .hdr_bits      (hdr_bits),
      .sco_rate      (sco_rate),
      .clip_valid    (clip_valid),
      .clip_ratio    (clip_ratio),
      .clip_tag      (clip_tag),
      .s_valid       (s_valid),
      .s_k           (s_k),
      .s_re          (s_re),
      .s_im          (s_im),
      .s_pilot       (s_pilot),
      .s_first       (s_first),
      .s_last        (s_last),
      .s_tag         (s_tag),
      .m_valid       (m_valid),
      .m_k           (m_k),
      .m_y_re        (m_y_re),
      .m_y_im        (m_y_im),
      .m_h_re        (m_h_re),
      .m_h_im        (m_h_im),
      .m_noise       (m_noise),
      .m_first       (m_first),
      .m_last        (m_last),
      .m_tag         (m_tag),
      .pg_valid      (pg_valid),
      .pg_gain_re    (pg_gain_re),
      .pg_gain_im    (pg_gain_im),
      .pg_slope      (pg_slope),
      .sco_err_valid (sco_err_valid),
      .sco_err       (sco_err),
      .sco_init_valid(sco_init_valid),
      .sco_init_rate (sco_init_rate),
      .fine_valid    (fine_valid),
      .fine_offset   (fine_offset),
      .fine_frame    (fine_frame)
  );

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // Check the forward path's control state after a reset clock edge
  // The house rule resets control state to zero, so the bin flags, tags and
  // predict pipeline of the forward path and the leak correction's mirror
  // count hold zero from the first reset edge on.
  bit forward_reset_edge = 1'b0;

  always @(posedge clk) forward_reset_edge <= !rst_n;

  always @(negedge clk) begin
    if (forward_reset_edge) begin
      if ({dut.u_forward.first_pipe_reg[0], dut.u_forward.first_pipe_reg[1], dut.u_forward.last_pipe_reg[0],
           dut.u_forward.last_pipe_reg[1], m_first, m_last} !== 6'b000000 ||
          dut.u_forward.tag_pipe_reg[0] !== '0 || dut.u_forward.tag_pipe_reg[1] !== '0 || m_tag !== '0 ||
          dut.u_forward.clip_tag_reg !== '0 || dut.u_forward.predict_pipe_reg !== '0 ||
          dut.u_forward.predict_valid_reg !== 1'b0) begin
        $error("forward path control state not zero after a reset edge: first %b%b%b, last %b%b%b, predict %b",
               dut.u_forward.first_pipe_reg[0], dut.u_forward.first_pipe_reg[1], m_first,
               dut.u_forward.last_pipe_reg[0], dut.u_forward.last_pipe_reg[1], m_last,
               dut.u_forward.predict_pipe_reg);
        errors++;
      end
      if ({dut.u_pass.u_leak.mirror_take_reg, dut.u_pass.u_leak.mirror_use_reg} !== 2'b00 ||
          dut.u_pass.u_leak.mirror_count_reg !== '0) begin
        $error("leak correction mirror count not zero after a reset edge: take %b, use %b, count %0d",
               dut.u_pass.u_leak.mirror_take_reg, dut.u_pass.u_leak.mirror_use_reg,
               dut.u_pass.u_leak.mirror_count_reg);
        errors++;
      end
    end
  end

  // Reference sequences from the interface specification
  function automatic logic [8:0] lfsr_step(input logic [8:0] state);
    return {state[7:0], state[8] ^ state[4]};
  endfunction

  function automatic bit active(input int k);
    return (ACO_BUILD != 0) ? (k % 2 == 1) : (k >= 1);
  endfunction

  function automatic bit is_pilot(input int k);
    return (k % 32 == 17);
  endfunction

  real train_x[512];
  real train_even_re[512];
  real train_even_im[512];
  real kernel[1:96];
  initial begin
    logic [8:0] state;
    real wave[1024];
    state = 9'h0B5;
    for (int k = 0; k < 512; k++) begin
      train_x[k] = 0.0;
      train_even_re[k] = 0.0;
      train_even_im[k] = 0.0;
      if (k >= 1 && active(k)) begin
        train_x[k] = state[8] ? -1.0 : 1.0;
        state = lfsr_step(state);
      end
    end
    // Clipping the ACO training at zero halves the odd bins and puts the
    // spectrum of |x| / 2 on the even bins, relative to odd bins of +/-1
    if (ACO_BUILD != 0) begin
      for (int n = 0; n < 1024; n++) begin
        wave[n] = 0.0;
        for (int k = 1; k < 512; k += 2) wave[n] += 2.0 * train_x[k] * $cos(2.0 * PI * ((k * n) % 1024) / 1024.0);
      end
      for (int k = 2; k < 512; k += 2) begin
        for (int n = 0; n < 1024; n++) begin
          train_even_re[k] += $sqrt(wave[n] ** 2) * $cos(2.0 * PI * ((k * n) % 1024) / 1024.0) / 1024.0;
          train_even_im[k] -= $sqrt(wave[n] ** 2) * $sin(2.0 * PI * ((k * n) % 1024) / 1024.0) / 1024.0;
        end
      end
    end
    for (int t = 1; t <= 96; t++) kernel[t] = PI / 1024.0 / $tan(PI * t / 1024.0);
  end

  function automatic real pilot_value(input int s, input int m);
    logic [8:0] state;
    int steps;
    state = 9'h155;
    steps = (16 * s + m) % 511;
    for (int i = 0; i < steps; i++) state = lfsr_step(state);
    return state[8] ? -1.0 : 1.0;
  endfunction

  // Gaussian noise
  function automatic real gauss();
    real u1, u2;
    u1 = (random.range(1000000) + 1.0) / 1000002.0;
    u2 = random.range(1000000) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic logic [15:0] quantize(input real value);
    real limited;
    limited = (value > 32767.0) ? 32767.0 : (value < -32768.0) ? -32768.0 : value;
    return 16'($rtoi(limited + ((limited >= 0.0) ? 0.5 : -0.5)));
  endfunction

  // Channel of the frame
  real chan_re[512];
  real chan_im[512];
  real sigma2;

  // Link phase pi (k/512)^2, a group delay of -k/256 samples, and its
  // calibration table at k = 8(p + 1)
  function automatic real link_angle(input int k);
    return link_phase ? PI * (k / 512.0) ** 2 : 0.0;
  endfunction

  task automatic set_link_phase(input bit enable);
    link_phase = enable;
    for (int p = 0; p < `PVL_CAL_ENTRIES; p++) begin
      cal_table[16*p+:16] = 16'($rtoi($floor(PI * ((8.0 * (p + 1)) / 512.0) ** 2 * 65536.0 / (2.0 * PI
                                                                                        ) + 0.5)));
    end
  endtask

  task automatic make_channel(input bit flat);
    real taps_re[4], taps_im[4], power;
    if (flat) begin
      for (int k = 0; k < 512; k++) begin
        chan_re[k] = AMPLITUDE * $cos(0.7 + link_angle(k));
        chan_im[k] = AMPLITUDE * $sin(0.7 + link_angle(k));
      end
      return;
    end
    taps_re = '{1.0, 0.45 * $cos(1.0), 0.25 * $cos(-0.5), 0.1};
    taps_im = '{0.0, 0.45 * $sin(1.0), 0.25 * $sin(-0.5), 0.0};
    power   = 0.0;
    for (int t = 0; t < 4; t++) power += taps_re[t] * taps_re[t] + taps_im[t] * taps_im[t];
    for (int k = 0; k < 512; k++) begin
      chan_re[k] = 0.0;
      chan_im[k] = 0.0;
      for (int t = 0; t < 4; t++) begin
        real angle;
        angle = -2.0 * PI * k * t / 1024.0;
        chan_re[k] += (taps_re[t] * $cos(
            angle
        ) - taps_im[t] * $sin(
            angle
        )) * AMPLITUDE / $sqrt(
            power
        );
        chan_im[k] += (taps_re[t] * $sin(
            angle
        ) + taps_im[t] * $cos(
            angle
        )) * AMPLITUDE / $sqrt(
            power
        );
      end
    end
  endtask

  // One received symbol: gain g, delay tau in samples at the body centre,
  // values x, and a delay that grows by eps per sample inside the body. The
  // drift-free bins with the same noise are kept beside.
  logic [15:0] sym_re[512];
  logic [15:0] sym_im[512];
  logic [15:0] free_re[512];
  logic [15:0] free_im[512];
  real y1_re[512], y1_im[512], y2_re[512], y2_im[512];
  real f1_re[512], f1_im[512], f2_re[512], f2_im[512];

  task automatic make_symbol(input real x_re[512], input real x_im[512], input real g_re,
                             input real g_im, input real tau, input real eps = 0.0);
    real w_re[512], w_im[512], v_re[512], v_im[512];
    for (int k = 0; k < 512; k++) begin
      real angle, h_re, h_im, a_re, a_im;
      angle = -2.0 * PI * k * tau / 1024.0;
      h_re  = chan_re[k] * $cos(angle) - chan_im[k] * $sin(angle);
      h_im  = chan_re[k] * $sin(angle) + chan_im[k] * $cos(angle);
      a_re  = g_re * h_re - g_im * h_im;
      a_im  = g_re * h_im + g_im * h_re;
      w_re[k] = (k == 0) ? 0.0 : a_re * x_re[k] - a_im * x_im[k];
      w_im[k] = (k == 0) ? 0.0 : a_re * x_im[k] + a_im * x_re[k];
      v_re[k] = w_re[k];
      v_im[k] = w_im[k];
    end
    if (eps != 0.0) drift(w_re, w_im, eps, v_re, v_im);
    for (int k = 0; k < 512; k++) begin
      real n_re, n_im;
      n_re = gauss() * $sqrt(sigma2 / 2.0);
      n_im = gauss() * $sqrt(sigma2 / 2.0);
      if (k == 0) begin
        n_re = 0.0;
        n_im = 0.0;
      end
      sym_re[k]  = quantize(v_re[k] + n_re);
      sym_im[k]  = quantize(v_im[k] + n_im);
      free_re[k] = quantize(w_re[k] + n_re);
      free_im[k] = quantize(w_im[k] + n_im);
    end
  endtask

  // Bins of a body whose delay grows by eps per sample around its centre,
  // from the positive and the mirrored negative frequencies of the real signal
  task automatic drift(input real w_re[512], input real w_im[512], input real eps,
                       output real v_re[512], output real v_im[512]);
    real step_cos[512], step_sin[512];
    for (int k = 0; k < 512; k++) begin
      step_cos[k] = $cos(2.0 * PI * k / 1024.0);
      step_sin[k] = $sin(2.0 * PI * k / 1024.0);
      v_re[k] = 0.0;
      v_im[k] = 0.0;
    end
    for (int m = 1; m < 512; m++) begin
      for (int side = 0; side < 2; side++) begin
        real f, s_re, s_im, turn, top_re, top_im, p_re, p_im, f_cos, f_sin;
        // Source at frequency +/- m (1 - eps) with the centred phase
        f = (side == 0) ? m * (1.0 - eps) : -m * (1.0 - eps);
        s_re = w_re[m];
        s_im = (side == 0) ? w_im[m] : -w_im[m];
        turn = PI * ((side == 0) ? m : -m) * eps * 1023.0 / 1024.0;
        p_re = s_re * $cos(turn) - s_im * $sin(turn);
        p_im = s_re * $sin(turn) + s_im * $cos(turn);
        // (1 - exp(j 2 pi f)) / N, the numerator of the Dirichlet sum
        top_re = (1.0 - $cos(2.0 * PI * f)) / 1024.0;
        top_im = -$sin(2.0 * PI * f) / 1024.0;
        f_cos = $cos(2.0 * PI * f / 1024.0);
        f_sin = $sin(2.0 * PI * f / 1024.0);
        for (int k = 0; k < 512; k++) begin
          real r_re, r_im, d_re, d_im, q_re, q_im, mag;
          // 1 - exp(j 2 pi (f - k) / N)
          r_re = f_cos * step_cos[k] + f_sin * step_sin[k];
          r_im = f_sin * step_cos[k] - f_cos * step_sin[k];
          d_re = 1.0 - r_re;
          d_im = -r_im;
          mag  = d_re * d_re + d_im * d_im;
          q_re = (top_re * d_re + top_im * d_im) / mag;
          q_im = (top_im * d_re - top_re * d_im) / mag;
          v_re[k] += p_re * q_re - p_im * q_im;
          v_im[k] += p_re * q_im + p_im * q_re;
        end
      end
    end
    v_re[0] = 0.0;
    v_im[0] = 0.0;
  endtask

  // Drive one symbol: pilot pass, gap, data pass at four bins in five clocks
  task automatic drive_symbol(input logic [2:0] kind, input int number, input logic [15:0] bulk);
    longint start;
    logic [`PVL_STAG_W-1:0] tag;
    start = cycle;
    tag = '0;
    tag[`PVL_STAG_TYPE] = kind;
    tag[`PVL_STAG_SYMBOL] = number[10:0];
    tag[`PVL_STAG_BULK] = bulk;
    tag[`PVL_STAG_FRAME] = frame_tag;
    for (int m = 0; m < 16; m++) begin
      // Odd symbols get their pilots at four in five clocks
      if (number % 2 == 1 && m % 4 == 1) begin
        s_valid = 1'b0;
        @(negedge clk);
      end
      s_valid = 1'b1;
      s_pilot = 1'b1;
      s_k     = 9'(17 + 32 * m);
      s_re    = sym_re[17+32*m];
      s_im    = sym_im[17+32*m];
      s_first = (m == 0);
      s_last  = 1'b0;
      s_tag   = tag;
      @(negedge clk);
    end
    s_valid = 1'b0;
    s_pilot = 1'b0;
    s_first = 1'b0;
    repeat (64) @(negedge clk);
    for (int k = 1; k < 512; k++) begin
      if (k % 4 == 1) @(negedge clk);
      s_valid = 1'b1;
      s_k     = 9'(k);
      s_re    = sym_re[k];
      s_im    = sym_im[k];
      s_last  = (k == 511);
      s_tag   = tag;
      @(negedge clk);
      s_valid = 1'b0;
      s_last  = 1'b0;
    end
    while (cycle < start + SYMBOL_CLOCKS) @(negedge clk);
  endtask

  // Pilot pass alone, for the symbols that only lengthen a frame
  task automatic drive_pilots(input int number, input logic [15:0] bulk);
    logic [`PVL_STAG_W-1:0] tag;
    tag = '0;
    tag[`PVL_STAG_TYPE] = `PVL_TYPE_DATA;
    tag[`PVL_STAG_SYMBOL] = number[10:0];
    tag[`PVL_STAG_BULK] = bulk;
    tag[`PVL_STAG_FRAME] = frame_tag;
    for (int m = 0; m < 16; m++) begin
      s_valid = 1'b1;
      s_pilot = 1'b1;
      s_k     = 9'(17 + 32 * m);
      s_re    = sym_re[17+32*m];
      s_im    = sym_im[17+32*m];
      s_first = (m == 0);
      s_last  = 1'b0;
      s_tag   = tag;
      @(negedge clk);
    end
    s_valid = 1'b0;
    s_pilot = 1'b0;
    s_first = 1'b0;
    repeat (200) @(negedge clk);
  endtask

  // Outputs of the frame
  real out_h_re[512], out_h_im[512], out_noise[512];
  int forwarded = 0;
  bit pilot_seen = 1'b0;
  real pg_gain_log_re[$], pg_gain_log_im[$], pg_slope_log[$];
  int init_rate = 0;
  bit init_seen = 1'b0;
  int fine = 0;
  bit fine_seen = 1'b0;
  int fine_pulses = 0;
  int expect_k = 1;
  bit stale_header = 1'b0;
  bit stale_clip = 1'b0;
  longint last_pilot_cycle = 0;
  longint last_train2_cycle = 0;
  longint header_done_cycle = 0;
  longint pass_start_cycle = 0;
  longint latency_pilot = 0;
  longint latency_header = 0;
  longint header_pilot_cycle = 0;
  longint latency_init = 0;
  longint latency_fine = 0;
  longint latency_pass = 0;
  longint header_pg_delay = -1;

  // Measure the latencies that the datapath specification states
  always @(posedge clk) begin
    // Skip outputs while reset is asserted
    if (rst_n) begin
      if (s_valid && s_pilot && s_k == 9'd497 && s_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA)
        last_pilot_cycle = cycle;
      if (s_valid && s_pilot && s_first && s_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER)
        header_pilot_cycle = cycle;
      if (pg_valid && last_pilot_cycle < header_pilot_cycle && cycle - header_pilot_cycle > latency_header)
        latency_header = cycle - header_pilot_cycle;
      if (pg_valid && last_pilot_cycle < header_pilot_cycle && header_pg_delay < 0)
        header_pg_delay = cycle - header_pilot_cycle;
      if (s_valid && !s_pilot && s_last && s_tag[`PVL_STAG_TYPE] == `PVL_TYPE_TRAIN2)
        last_train2_cycle = cycle;
      if (hdr_done) header_done_cycle = cycle;
      if (pg_valid && last_pilot_cycle > header_pilot_cycle && cycle - last_pilot_cycle > latency_pilot)
        latency_pilot = cycle - last_pilot_cycle;
      if (sco_init_valid && cycle - last_train2_cycle > latency_init)
        latency_init = cycle - last_train2_cycle;
      if (fine_valid && cycle - header_done_cycle > latency_fine)
        latency_fine = cycle - header_done_cycle;
      if (dut.u_pass.m_done && cycle - last_train2_cycle > latency_pass)
        latency_pass = cycle - last_train2_cycle;
    end
  end

  always @(posedge clk) begin
    // Skip outputs while reset is asserted
    if (rst_n) begin
      if (pg_valid) begin
        pilot_seen = 1'b1;
        pg_gain_log_re.push_back($itor($signed(pg_gain_re)) / 16384.0);
        pg_gain_log_im.push_back($itor($signed(pg_gain_im)) / 16384.0);
        pg_slope_log.push_back($itor($signed(pg_slope)) / 16384.0);
        if (!sco_err_valid || sco_err != pg_slope) begin
          $error("sco_err does not follow pg_slope");
          errors++;
        end
      end
      if (sco_init_valid) begin
        init_rate = $signed(sco_init_rate);
        init_seen = 1'b1;
      end
      if (fine_valid) begin
        fine = $signed(fine_offset);
        fine_seen = 1'b1;
        fine_pulses++;
        if (fine_frame !== frame_tag) begin
          $error("fine offset for frame %0d, expected frame %0d", fine_frame, frame_tag);
          errors++;
        end
      end
      if (m_valid) begin
        if (m_k != expect_k) begin
          $error("forwarded k=%0d, expected %0d", m_k, expect_k);
          errors++;
        end
        if (m_first != (m_k == 1) || m_last != (m_k == 511)) begin
          $error("first or last wrong at k=%0d", m_k);
          errors++;
        end
        if (m_k == 1 && !pilot_seen) begin
          $error("first data bin forwarded before the pilot estimate");
          errors++;
        end
        if (m_k == 511) pilot_seen = 1'b0;
        expect_k = (m_k == 511) ? 1 : m_k + 1;
        if (m_tag[`PVL_STAG_TYPE] == `PVL_TYPE_HEADER) begin
          out_h_re[m_k]  = $itor($signed(m_h_re));
          out_h_im[m_k]  = $itor($signed(m_h_im));
          out_noise[m_k] = $itor(m_noise);
        end
        forwarded++;
      end
    end
  end

  // Double-precision estimate from the two training symbols
  real ref_h_re[512], ref_h_im[512], ref_noise[512];

  function automatic real slope_angle(input real y_re[512], input real y_im[512], input int lag);
    real p_re, p_im;
    p_re = 0.0;
    p_im = 0.0;
    for (int k = lag + 1; k < 512; k++) begin
      if (active(k) && active(k - lag)) begin
        real sign;
        sign = train_x[k] * train_x[k-lag];
        p_re += sign * (y_re[k] * y_re[k-lag] + y_im[k] * y_im[k-lag]);
        p_im += sign * (y_im[k] * y_re[k-lag] - y_re[k] * y_im[k-lag]);
      end
    end
    return $atan2(p_im, p_re);
  endfunction

  // Calibration phase in radians, interpolated the shorter way between the
  // table entries. The last entry, pi at k = 512, reads as -pi.
  function automatic real calibration_angle(input int k);
    real low, high, step;
    if (!link_phase) return 0.0;
    low  = (k / 8 == 0) ? 0.0 : $signed(cal_table[16*(k/8-1)+:16]);
    high = $signed(cal_table[16*(k/8)+:16]);
    step = high - low;
    if (step >= 32768.0) step -= 65536.0;
    if (step < -32768.0) step += 65536.0;
    return (low + step * (k % 8) / 8.0) * 2.0 * PI / 65536.0;
  endfunction

  // With free set, the estimate is made from the drift-free bins without the
  // leakage correction
  task automatic reference_estimate(input int width, input bit free = 1'b0,
                                    input bit correct = 1'b1);
    real theta1, difference, rate, d_re[512], d_im[512], n_d[512];
    real u1_re[512], u1_im[512], u2_re[512], u2_im[512];
    real c1_re[512], c1_im[512], c2_re[512], c2_im[512];
    real a_re[512], a_im[512], p_re[512], p_im[512], e_re[512], e_im[512];
    int index [512];
    int count;
    for (int k = 0; k < 512; k++) begin
      u1_re[k] = free ? f1_re[k] : y1_re[k];
      u1_im[k] = free ? f1_im[k] : y1_im[k];
      u2_re[k] = free ? f2_re[k] : y2_re[k];
      u2_im[k] = free ? f2_im[k] : y2_im[k];
    end
    // The slopes are measured on the calibrated bins
    for (int k = 0; k < 512; k++) begin
      real phase;
      phase = -calibration_angle(k);
      c1_re[k] = u1_re[k] * $cos(phase) - u1_im[k] * $sin(phase);
      c1_im[k] = u1_re[k] * $sin(phase) + u1_im[k] * $cos(phase);
      c2_re[k] = u2_re[k] * $cos(phase) - u2_im[k] * $sin(phase);
      c2_im[k] = u2_re[k] * $sin(phase) + u2_im[k] * $cos(phase);
    end
    theta1 = slope_angle(c1_re, c1_im, 32);
    // Training 2 follows training 1 by the lag-256 slope difference
    difference = slope_angle(c2_re, c2_im, 256) - slope_angle(c1_re, c1_im, 256);
    if (difference > PI) difference -= 2.0 * PI;
    if (difference < -PI) difference += 2.0 * PI;
    // The lag-256 angle is -pi/2 times the delay, over 1088 samples
    rate = (free || !correct) ? 0.0 : -2.0 * difference / PI / 1088.0;

    // Sum on the timing of training 1, and the leakage sources
    for (int k = 0; k < 512; k++) begin
      real a2;
      a2 = -k * difference / 256.0;
      a_re[k] = u1_re[k] + u2_re[k] * $cos(a2) - u2_im[k] * $sin(a2);
      a_im[k] = u1_im[k] + u2_re[k] * $sin(a2) + u2_im[k] * $cos(a2);
      e_re[k] = u1_re[k] - u2_re[k] * $cos(a2) + u2_im[k] * $sin(a2);
      e_im[k] = u1_im[k] - u2_re[k] * $sin(a2) - u2_im[k] * $cos(a2);
      p_re[k] = (k == 0) ? 0.0 : k * rate * a_re[k];
      p_im[k] = (k == 0) ? 0.0 : k * rate * a_im[k];
    end

    count = 0;
    for (int k = 1; k < 512; k++) begin
      real a1, c_re, c_im, r_re, r_im;
      if (!active(k)) continue;
      c_re = a_re[k];
      c_im = a_im[k];
      // Sources above k = 511 are the negated conjugates of their mirror images
      for (int t = 1; t <= 96; t++) begin
        real up_re, up_im;
        up_re = (k + t < 512) ? p_re[k+t] : (k + t > 512) ? -p_re[1024-k-t] : 0.0;
        up_im = (k + t < 512) ? p_im[k+t] : (k + t > 512) ? p_im[1024-k-t] : 0.0;
        c_re += kernel[t] * (up_re - ((k - t > 0) ? p_re[k-t] : 0.0));
        c_im += kernel[t] * (up_im - ((k - t > 0) ? p_im[k-t] : 0.0));
      end
      a1   = -k * theta1 / 32.0;
      r_re = c_re * $cos(a1) - c_im * $sin(a1);
      r_im = c_re * $sin(a1) + c_im * $cos(a1);
      n_d[count]   = (e_re[k] ** 2 + e_im[k] ** 2) / 32.0;
      d_re[count]  = train_x[k] * r_re / 2.0;
      d_im[count]  = train_x[k] * r_im / 2.0;
      if (n_d[count] > 65535.0) n_d[count] = 65535.0;
      index[count] = k;
      count++;
    end
    for (int i = 0; i < count; i++) begin
      real s_re, s_im, s_n, a1;
      int c;
      s_re = 0.0;
      s_im = 0.0;
      s_n  = 0.0;
      c    = 0;
      for (int j = i - width; j <= i + width; j++) begin
        if (j < 0 || j >= count) continue;
        s_re += d_re[j];
        s_im += d_im[j];
        s_n += n_d[j];
        c++;
      end
      s_re /= c;
      s_im /= c;
      s_n /= c;
      a1 = index[i] * theta1 / 32.0;
      ref_h_re[index[i]] = s_re * $cos(a1) - s_im * $sin(a1);
      ref_h_im[index[i]] = s_re * $sin(a1) + s_im * $cos(a1);
      ref_noise[index[i]] = (s_n > 65535.0) ? 65535.0 : s_n;
    end
  endtask

  // Frame stimulus
  real train_re[512], train_im[512];
  real header_x[512], header_im[512], data_x_re[512], data_x_im[512];
  logic [63:0] header_word;
  int filler_symbols = 0;
  int missing_symbols = 0;

  task automatic build_header(input int symbols);
    int j;
    int copies;
    logic [8:0] scramble;
    copies = (ACO_BUILD != 0) ? 3 : 7;
    header_word = {random.next(), random.next()};
    header_word[53:43] = 11'(symbols);
    scramble = 9'h1A3;
    j = 0;
    for (int k = 0; k < 512; k++) begin
      header_x[k]  = 0.0;
      header_im[k] = 0.0;
      if (k == 0 || !active(k)) continue;
      if (is_pilot(k)) header_x[k] = pilot_value(0, k / 32);
      else begin
        if (j < 64 * copies) header_x[k] = (header_word[63-(j%64)] ^ scramble[8]) ? -1.0 : 1.0;
        scramble = lfsr_step(scramble);
        j++;
      end
    end
  endtask

  task automatic build_data(input int n);
    for (int k = 0; k < 512; k++) begin
      data_x_re[k] = 0.0;
      data_x_im[k] = 0.0;
      if (k == 0 || !active(k)) continue;
      if (is_pilot(k)) data_x_re[k] = pilot_value(n + 1, k / 32);
      else begin
        data_x_re[k] = (random.range(1) ? 1.0 : -1.0) / $sqrt(2.0);
        data_x_im[k] = (random.range(1) ? 1.0 : -1.0) / $sqrt(2.0);
      end
    end
  endtask

  typedef struct {
    string name;
    bit    flat;
    real   snr_db;
    real   ppm;
    real   delay;
    int    width;
    bit    header_good;
    int    data_symbols;
    bit    check_estimate;
    bit    check_noise;
    bit    check_fine;
    int    cut_in_train2;
    int    header_slots;
    bit    check_leak;
    int    clip_symbol;
  } frame_t;

  localparam real CLIP_RATIO = 13107.0;

  // Pilot errors of the 15 dB frames, judged by their RMS against each
  // symbol's own limit, because single symbols there pass it (weakness
  // chest-statistical-checks of the known issues)
  bit pilot_statistics = 1'b0;
  real pilot_gain_square = 0.0;
  real pilot_slope_square = 0.0;
  real pilot_gain_worst = 0.0;
  int pilot_symbols = 0;
  int pilot_beyond = 0;
  real pilot_margin = 1.0e9;

  // Fine offsets of the directed frames against the applied delay, judged
  // by their RMS for the same reason
  real fine_square = 0.0;
  real fine_worst = 0.0;
  int fine_frames = 0;

  // Mean noise of k = 256 to 511 against the true noise, each frame and over
  // the bins of every checked frame
  real noise_ratio_sum = 0.0;
  real noise_worst_db = 0.0;
  int noise_bins = 0;
  real gains_re[3] = '{1.0, 0.72, 1.15};
  real gains_im[3] = '{0.0, 0.31, -0.25};
  real residual[3] = '{0.0, 0.05, -0.03};

  // Delay of the frame's first sample, 1152 samples before the boundary
  function automatic real start_delay(input frame_t f);
    return f.delay - 1152.0 * f.ppm * 1.0e-6;
  endfunction

  task automatic run_frame(input frame_t f);
    real tau1, rate;
    real signal_power;
    logic [15:0] bulk;
    int worst_k;
    real worst;
    $display("frame: %s", f.name);
    frame_tag = frame_tag + 2'd1;
    cfg = '0;
    cfg[`PVL_CFG_SMOOTH] = 3'(f.width);
    cfg[`PVL_CFG_BACKOFF] = 6'(BACKOFF);
    // Frames with a sampling-clock offset run the loop, as the receiver must
    cfg[`PVL_CFG_SCO_EN] = (filler_symbols > 0) || (f.ppm != 0.0);
    cfg[`PVL_CFG_CAL_EN] = link_phase;
    make_channel(f.flat);
    signal_power = AMPLITUDE * AMPLITUDE;
    sigma2 = signal_power / (10.0 ** (f.snr_db / 10.0));
    rate = f.ppm * 1.0e-6;
    sco_rate = 24'($rtoi(rate * 1073741824.0));
    // The frame delay is given at the boundary, and the TRAIN1 body centre
    // lies 511.5 - BACKOFF samples after it
    tau1 = BACKOFF + f.delay + rate * (511.5 - BACKOFF);
    init_seen = 1'b0;
    fine_seen = 1'b0;
    fine_pulses = 0;
    pg_gain_log_re.delete();
    pg_gain_log_im.delete();
    pg_slope_log.delete();
    header_pg_delay = -1;
    for (int k = 0; k < 512; k++) begin
      train_re[k] = train_x[k] + train_even_re[k];
      train_im[k] = train_even_im[k];
    end

    // A ratio left over from the previous frame must not reach this one
    if (stale_clip) begin
      clip_tag = '0;
      clip_tag[`PVL_STAG_TYPE] = `PVL_TYPE_DATA;
      clip_tag[`PVL_STAG_SYMBOL] = 11'd1;
      clip_ratio = CLIP_RATIO;
      clip_valid = 1'b1;
      @(negedge clk);
      clip_valid = 1'b0;
    end

    // Training symbols, the second later by the sampling offset, both
    // drifting inside their bodies
    make_symbol(train_re, train_im, 1.0, 0.0, tau1, rate);
    for (int k = 0; k < 512; k++) begin
      y1_re[k] = $itor($signed(sym_re[k]));
      y1_im[k] = $itor($signed(sym_im[k]));
      f1_re[k] = $itor($signed(free_re[k]));
      f1_im[k] = $itor($signed(free_im[k]));
    end
    if (stale_header) begin
      fork
        drive_symbol(`PVL_TYPE_TRAIN1, 0, 16'd0);
        stale_header_decision();
      join
    end else begin
      drive_symbol(`PVL_TYPE_TRAIN1, 0, 16'd0);
    end

    // The header's cyclic extension delays the training 2 pass by one slot
    repeat (SYMBOL_CLOCKS) @(negedge clk);
    make_symbol(train_re, train_im, 1.0, 0.0, tau1 + 1088.0 * rate, rate);
    for (int k = 0; k < 512; k++) begin
      y2_re[k] = $itor($signed(sym_re[k]));
      y2_im[k] = $itor($signed(sym_im[k]));
      f2_re[k] = $itor($signed(free_re[k]));
      f2_im[k] = $itor($signed(free_im[k]));
    end
    if (f.cut_in_train2 != 0) begin
      fork
        drive_symbol(`PVL_TYPE_TRAIN2, 0, 16'd0);
        begin
          repeat (400) @(posedge clk);
          #0.1;
          if (f.cut_in_train2 == 1) flush = 1'b1;
          else rst_n = 1'b0;
          @(posedge clk);
          #0.1 flush = 1'b0;
          rst_n = 1'b1;
        end
      join
      repeat (2000) @(negedge clk);
      if (init_seen || pilot_seen) begin
        $error("estimator produced results after a flush");
        errors++;
      end
      return;
    end
    drive_symbol(`PVL_TYPE_TRAIN2, 0, 16'd0);

    // Header pass two symbol periods after training 2, as the receiver
    // places it, or one period after it while the second pass still runs
    build_header(f.data_symbols + filler_symbols + missing_symbols);
    // The header is resampled at rate zero and carries no bulk fraction
    make_symbol(header_x, header_im, 1.0, 0.0, tau1 + 3264.0 * rate, rate);
    if (f.header_slots > 1) repeat (SYMBOL_CLOCKS) @(negedge clk);
    drive_symbol(`PVL_TYPE_HEADER, 0, 16'd0);

    // Data symbols with a common-gain step and a residual timing error
    for (int n = 0; n < f.data_symbols; n++) begin
      build_data(n);
      bulk = quantize(16384.0 * (random.range(16000) / 16000.0 - 0.5));
      make_symbol(data_x_re, data_x_im, gains_re[n%3], gains_im[n%3], tau1 + $itor($signed(bulk)
                  ) / 16384.0 + residual[n%3]);
      // Give the symbol its clip ratio ahead of its pilots
      if (n == f.clip_symbol) begin
        clip_tag = '0;
        clip_tag[`PVL_STAG_TYPE] = `PVL_TYPE_DATA;
        clip_tag[`PVL_STAG_SYMBOL] = n[10:0];
        clip_ratio = CLIP_RATIO;
        clip_valid = 1'b1;
        @(negedge clk);
        clip_valid = 1'b0;
      end
      if (n == 0) begin
        fork
          drive_symbol(`PVL_TYPE_DATA, n, bulk);
          begin
            repeat (400) @(negedge clk);
            hdr_bits = header_word;
            hdr_ok   = f.header_good;
            hdr_done = 1'b1;
            @(negedge clk);
            hdr_done = 1'b0;
            // A failed header must give the training fit within the
            // sequencer's 32-clock window.
            repeat (2) @(negedge clk);
            if (!f.header_good && !fine_seen) begin
              $error("no fine offset two clocks after a failed header");
              errors++;
            end
          end
        join
      end else begin
        drive_symbol(`PVL_TYPE_DATA, n, bulk);
      end
    end
    for (int n = f.data_symbols; n < f.data_symbols + filler_symbols; n++) begin
      build_data(n);
      bulk = quantize(16384.0 * (random.range(16000) / 16000.0 - 0.5));
      make_symbol(data_x_re, data_x_im, gains_re[n%3], gains_im[n%3], tau1 + $itor($signed(bulk)
                  ) / 16384.0 + residual[n%3]);
      drive_pilots(n, bulk);
    end
    repeat (3000) @(negedge clk);

    // A frame cut short gets its fine offset at the next frame's first bin
    if (missing_symbols > 0) begin
      if (fine_pulses != 1) begin
        $error("%0d fine offsets before the frame's last DATA symbol, expected the one with the header",
               fine_pulses);
        errors++;
      end
      make_symbol(train_x, train_im, 1.0, 0.0, tau1);
      fork
        drive_symbol(`PVL_TYPE_TRAIN1, 0, 16'd0);
        begin
          repeat (100) @(negedge clk);
          if (fine_pulses != 2) begin
            $error("no final fine offset at the next frame's first TRAIN1 bin");
            errors++;
          end
        end
      join
    end

    // Initial rate
    if (!init_seen) begin
      $error("no initial SCO rate");
      errors++;
    end else begin
      real want;
      real limit;
      want = rate * 1073741824.0;
      $display("  initial rate %0d, expected %0.0f", init_rate, want);
      // 8 ppm covers the noise of two lag-32 slope estimates at 30 dB.
      // Below 30 dB the limit grows with the noise amplitude.
      limit = 8590.0;
      if (f.snr_db < 30.0) limit = 8590.0 * 10.0 ** ((30.0 - f.snr_db) / 20.0);
      if ((init_rate - want) > limit || (want - init_rate) > limit) begin
        $error("initial rate %0d too far from %0.0f", init_rate, want);
        errors++;
      end
    end

    // Channel and noise against the double-precision estimate
    reference_estimate(f.width);
    worst   = 0.0;
    worst_k = 0;
    if (f.check_estimate) begin
      for (int k = 1; k < 512; k++) begin
        real bound, err, mag;
        if (!active(k)) begin
          if (out_h_re[k] != 0.0 || out_h_im[k] != 0.0 || out_noise[k] != 0.0) begin
            $error("inactive k=%0d forwarded a channel", k);
            errors++;
          end
          continue;
        end
        mag   = $sqrt(ref_h_re[k] ** 2 + ref_h_im[k] ** 2);
        bound = 4.0 + mag * (1.5e-3 + k * 6.0e-6);
        err   = $sqrt((out_h_re[k] - ref_h_re[k]) ** 2 + (out_h_im[k] - ref_h_im[k]) ** 2);
        if (err / bound > worst) begin
          worst   = err / bound;
          worst_k = k;
        end
        if (err > bound) begin
          $error("k=%0d H %0.0f %0.0f, reference %0.1f %0.1f, bound %0.1f", k, out_h_re[k],
                 out_h_im[k], ref_h_re[k], ref_h_im[k], bound);
          errors++;
        end
        bound = 3.0 + 0.06 * ref_noise[k] + mag * mag * k * k * 1.0e-11;
        if ((out_noise[k] - ref_noise[k]) > bound || (ref_noise[k] - out_noise[k]) > bound) begin
          $error("k=%0d noise %0.0f, reference %0.1f, bound %0.1f", k, out_noise[k], ref_noise[k],
                 bound);
          errors++;
        end
      end
      $display("  channel: worst error against bound %0.2f at k=%0d", worst, worst_k);
    end

    // Noise against the true noise, upper half of the band
    if (f.check_noise) begin
      real mean, truth;
      int count;
      mean  = 0.0;
      count = 0;
      for (int k = 256; k < 512; k++) begin
        if (!active(k)) continue;
        mean += out_noise[k];
        count++;
      end
      mean /= count;
      truth = sigma2 / 16.0;
      $display("  noise in k=256..511: %0.1f, true %0.1f (%0.2f dB)", mean, truth, 10.0 * $log10
               (mean / truth));
      if (mean > truth * 1.26 || mean < truth / 1.26) begin
        $error("noise estimate %0.2f dB from the true noise", 10.0 * $log10(mean / truth));
        errors++;
      end
      noise_bins += count;
      noise_ratio_sum += count * mean / truth;
      if (10.0 * $log10(mean / truth) > noise_worst_db || -10.0 * $log10(mean / truth) > noise_worst_db)
        noise_worst_db = (mean > truth) ? 10.0 * $log10(mean / truth) : -10.0 * $log10(mean / truth);
    end

    // Pilot gain and slope of the header and data symbols
    if (pg_gain_log_re.size() != f.data_symbols + filler_symbols + 1) begin
      $error("%0d pilot estimates for %0d symbols", pg_gain_log_re.size(),
             f.data_symbols + filler_symbols + 1);
      errors++;
    end else begin
      for (int s = 0; s < pg_gain_log_re.size(); s++) begin
        real g_re, g_im, slope_want, gain_err, gain_limit, slope_limit;
        g_re       = (s == 0) ? 1.0 : gains_re[(s-1)%3];
        g_im       = (s == 0) ? 0.0 : gains_im[(s-1)%3];
        // The gain is measured against rho H
        if (f.clip_symbol >= 0 && s - 1 == f.clip_symbol) begin
          g_re = g_re * 16384.0 / CLIP_RATIO;
          g_im = g_im * 16384.0 / CLIP_RATIO;
        end
        slope_want = (s == 0) ? 3264.0 * rate : residual[(s-1)%3];
        gain_err   = $sqrt((pg_gain_log_re[s] - g_re) ** 2 + (pg_gain_log_im[s] - g_im) ** 2);
        $display("  symbol %0d: gain %0.4f %0.4f (want %0.3f %0.3f), slope %0.4f (want %0.3f)", s,
                 pg_gain_log_re[s], pg_gain_log_im[s], g_re, g_im, pg_slope_log[s], slope_want);
        // The header drifts in its body, and its pilots keep their leakage
        gain_limit  = 0.01 + 1.5 / $sqrt(10.0 ** (f.snr_db / 10.0));
        slope_limit = gain_limit;
        if (s == 0) begin
          gain_limit  += 3.0 * 126.0 * $sqrt(rate ** 2);
          slope_limit += 3.0 * 125.0 * $sqrt(rate ** 2);
        end
        if (pilot_statistics) begin
          pilot_gain_square += (gain_err / gain_limit) ** 2;
          pilot_slope_square += ((pg_slope_log[s] - slope_want) / slope_limit) ** 2;
          pilot_symbols++;
          if (gain_err / gain_limit > pilot_gain_worst) pilot_gain_worst = gain_err / gain_limit;
          if (gain_err > gain_limit || (pg_slope_log[s] - slope_want) > slope_limit ||
              (slope_want - pg_slope_log[s]) > slope_limit) begin
            $display("  symbol %0d beyond its limit (gain off by %0.4f, limit %0.4f), counted in the RMS",
                     s, gain_err, gain_limit);
            pilot_beyond++;
          end
        end else begin
          if (gain_limit / gain_err < pilot_margin) pilot_margin = gain_limit / gain_err;
          if (gain_err > gain_limit) begin
            $error("pilot gain of symbol %0d off by %0.4f, limit %0.4f", s, gain_err, gain_limit);
            errors++;
          end
          if ((pg_slope_log[s] - slope_want) > slope_limit || (slope_want - pg_slope_log[s]) > slope_limit)
          begin
            $error("pilot slope of symbol %0d off, limit %0.4f", s, slope_limit);
            errors++;
          end
        end
      end
    end

    // The header pilots are measured once the second pass has ended, and
    // predicted 6 clocks after the first pilot otherwise
    if (f.header_slots > 1 && header_pg_delay < 60) begin
      $error("header pilot values after %0d clocks, not measured", header_pg_delay);
      errors++;
    end
    if (f.header_slots == 1 && header_pg_delay != 6) begin
      $error("header pilot values after %0d clocks, not predicted", header_pg_delay);
      errors++;
    end

    // Leakage left in H against the drift-free LS estimate, in blocks of 64
    if (f.check_leak) begin
      real plain_re[512], plain_im[512];
      reference_estimate(0, 1'b0, 1'b0);
      plain_re = ref_h_re;
      plain_im = ref_h_im;
      reference_estimate(0, 1'b1);
      // The last block is the band edge, from k = 401 to 511
      for (int block = 0; block < 8; block++) begin
        real error_power, power, ratio_db, plain_power, limit_db;
        int first, last;
        first = (block < 6) ? 1 + 64 * block : (block == 6) ? 337 : 401;
        last = (block < 7) ? first + 63 : 511;
        limit_db = (block < 7) ? -40.0 : -36.0;
        error_power = 0.0;
        plain_power = 0.0;
        power = 0.0;
        for (int k = first; k <= last; k++) begin
          if (!active(k)) continue;
          error_power += (out_h_re[k] - ref_h_re[k]) ** 2 + (out_h_im[k] - ref_h_im[k]) ** 2;
          plain_power += (plain_re[k] - ref_h_re[k]) ** 2 + (plain_im[k] - ref_h_im[k]) ** 2;
          power += ref_h_re[k] ** 2 + ref_h_im[k] ** 2;
        end
        ratio_db = 10.0 * $log10(error_power / power);
        $display("  leakage k=%0d..%0d: %0.1f dB, %0.1f dB without the correction, power %0.1f dB",
                 first, last, ratio_db, 10.0 * $log10(plain_power / power),
                 10.0 * $log10(power / (last - first + 1) / AMPLITUDE ** 2));
        if (ratio_db > limit_db) begin
          $error("leakage of %0.1f dB in k=%0d..%0d, limit %0.0f dB", ratio_db, first, last, limit_db);
          errors++;
        end
      end
    end

    // Fine offset against the known delay
    if (!fine_seen) begin
      $error("no fine offset");
      errors++;
    end else if (fine_pulses != (f.header_good ? 2 : 1)) begin
      $error("%0d fine offsets for the frame", fine_pulses);
      errors++;
    end else begin
      $display("  fine offset %0d/64, delay at the first sample %0.3f (%0.1f/64)", fine,
               start_delay(f), 64.0 * start_delay(f));
      if (f.check_fine) begin
        real fine_error;
        fine_error = fine - 64.0 * start_delay(f);
        fine_square += fine_error ** 2;
        fine_frames++;
        if (fine_error > fine_worst || -fine_error > fine_worst)
          fine_worst = (fine_error < 0.0) ? -fine_error : fine_error;
        if (fine_error > 1.0 || fine_error < -1.0)
          $display("  fine offset beyond 1/64 of the delay, counted in the RMS");
      end
    end
  endtask

  // Train a frame whose header decision never comes
  task automatic train_without_header();
    $display("frame: training without a header decision");
    make_channel(1'b0);
    sigma2 = 1000.0;
    init_seen = 1'b0;
    for (int k = 0; k < 512; k++) train_im[k] = 0.0;
    make_symbol(train_x, train_im, 1.0, 0.0, BACKOFF + 0.2);
    drive_symbol(`PVL_TYPE_TRAIN1, 0, 16'd0);
    repeat (SYMBOL_CLOCKS) @(negedge clk);
    make_symbol(train_x, train_im, 1.0, 0.0, BACKOFF + 0.2);
    drive_symbol(`PVL_TYPE_TRAIN2, 0, 16'd0);
    repeat (1000) @(negedge clk);
    if (!init_seen) begin
      $error("no initial SCO rate from the training without a header");
      errors++;
    end
  endtask

  // Give a failed header decision in the clock of the second TRAIN1 bin.
  // The new frame has begun with the first bin, so the decision comes
  // before its sco_init_valid and must not give a fine offset.
  task automatic stale_header_decision();
    @(posedge clk iff (s_valid && !s_pilot && s_k == 9'd1 &&
                       s_tag[`PVL_STAG_TYPE] == `PVL_TYPE_TRAIN1));
    hdr_ok   <= 1'b0;
    hdr_done <= 1'b1;
    @(posedge clk);
    hdr_done <= 1'b0;
    if (!(s_valid && s_k == 9'd2)) begin
      $error("no TRAIN1 bin k=2 presented with the stale header decision");
      errors++;
    end
    repeat (10) @(posedge clk);
    if (fine_seen) begin
      $error("fine offset from a header decision before sco_init_valid of the frame");
      errors++;
    end
  endtask

  // Flush in the clock that presents a forwarded bin
  // Pulse flush with nonblocking assignments, as the register file does. It
  // then falls before the assertions of that clock are evaluated, so they do
  // not disable an attempt that starts with the bin.
  task automatic flush_with_bin(input logic [2:0] kind, input logic [`PVL_K_W-1:0] cut_k);
    int taken;
    $display("frame: flush with %s bin k=%0d presented",
             (kind == `PVL_TYPE_HEADER) ? "a header" : "a data", cut_k);
    make_channel(1'b0);
    sigma2 = 1000.0;
    if (kind == `PVL_TYPE_HEADER) begin
      build_header(1);
      make_symbol(header_x, header_im, 1.0, 0.0, 8.0);
    end else begin
      build_data(0);
      make_symbol(data_x_re, data_x_im, 1.0, 0.0, 8.0);
    end
    taken = 0;
    fork
      drive_symbol(kind, 0, 16'd0);
      begin
        @(posedge clk iff (s_valid && !s_pilot && s_k == cut_k - 9'd1));
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        if (!(s_valid && s_k == cut_k)) begin
          $error("no bin k=%0d presented with the flush", cut_k);
          errors++;
        end
        @(negedge clk);
        taken = forwarded;
      end
    join
    repeat (20) @(negedge clk);

    // Check that the cut bin and the rest of its symbol stayed inside
    if (forwarded != taken) begin
      $error("%0d bins forwarded after the flush", forwarded - taken);
      errors++;
    end
    expect_k   = 1;
    pilot_seen = 1'b0;
  endtask

  initial begin
    frame_t f;
    random = new(tb_seed());
    $display("tb_chest: ACO_BUILD=%0d, seed %0d", ACO_BUILD, tb_seed());
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // A header with no training since reset forwards a zero channel
    $display("frame: header without training");
    make_channel(1'b0);
    sigma2 = 1000.0;
    build_header(1);
    make_symbol(header_x, header_im, 1.0, 0.0, 8.0);
    drive_symbol(`PVL_TYPE_HEADER, 0, 16'd0);
    repeat (100) @(negedge clk);
    for (int k = 1; k < 512; k++) begin
      if (out_h_re[k] != 0.0 || out_h_im[k] != 0.0 || out_noise[k] != 0.0) begin
        $error("k=%0d forwarded a channel before any training", k);
        errors++;
        break;
      end
    end
    // The header always gets the predicted unity gain
    if (pg_gain_log_re.size() != 1 || pg_gain_log_re[0] != 1.0 || pg_gain_log_im[0] != 0.0 ||
        pg_slope_log[0] != 0.0) begin
      $error("header pilot values before any training are not unity and zero");
      errors++;
    end

    f = '{
        "random channel, 30 dB, no smoothing, header one period after training 2",
        1'b0,
        30.0,
        0.0,
        0.25,
        0,
        1'b1,
        3,
        1'b1,
        1'b1,
        1'b0,
        1'b0,
        1,
        1'b0,
        -1
    };
    run_frame(f);
    f = '{"smoothing 2, +100 ppm", 1'b0, 30.0, 100.0, -0.2, 2, 1'b1, 2, 1'b1, 1'b1, 1'b0, 0, 2, 1'b0, -1};
    run_frame(f);
    f = '{
        "smoothing 7, -100 ppm, gain steps",
        1'b0,
        35.0,
        -100.0,
        0.1,
        7,
        1'b1,
        4,
        1'b1,
        1'b1,
        1'b0,
        1'b0,
        2,
        1'b0,
        -1
    };
    run_frame(f);
    // Drift leakage at the largest rates, against the drift-free estimate
    f = '{
        "leakage at +100 ppm, clip ratio on data symbol 1",
        1'b0,
        35.0,
        100.0,
        0.3,
        0,
        1'b1,
        3,
        1'b1,
        1'b1,
        1'b0,
        0,
        2,
        1'b1,
        1
    };
    run_frame(f);
    f = '{
        "leakage at -100 ppm, clip ratio left from the previous frame",
        1'b0,
        35.0,
        -100.0,
        -0.25,
        0,
        1'b1,
        2,
        1'b1,
        1'b1,
        1'b0,
        0,
        2,
        1'b1,
        -1
    };
    stale_clip = 1'b1;
    run_frame(f);
    stale_clip = 1'b0;
    f = '{
        "flat channel, fine offset with the header",
        1'b1,
        30.0,
        60.0,
        0.33,
        2,
        1'b1,
        2,
        1'b0,
        1'b0,
        1'b1,
        1'b0,
        2,
        1'b0,
        -1
    };
    run_frame(f);
    // A calibrated link phase leaves the fine offset of a pure delay
    set_link_phase(1'b1);
    f = '{
        "flat channel, calibrated link phase",
        1'b1,
        30.0,
        70.0,
        0.21,
        0,
        1'b1,
        2,
        1'b1,
        1'b1,
        1'b1,
        1'b0,
        2,
        1'b0,
        -1
    };
    run_frame(f);
    set_link_phase(1'b0);
    f = '{
        "flat channel, failed header",
        1'b1,
        30.0,
        -80.0,
        -0.41,
        2,
        1'b0,
        1,
        1'b0,
        1'b0,
        1'b1,
        1'b0,
        2,
        1'b0,
        -1
    };
    run_frame(f);
    f = '{
        "flush in the second training symbol",
        1'b0,
        30.0,
        0.0,
        0.0,
        2,
        1'b1,
        1,
        1'b0,
        1'b0,
        1'b0,
        1'b1,
        2,
        1'b0,
        -1
    };
    run_frame(f);
    f = '{
        "frame after the flush, header one period after training 2",
        1'b0,
        30.0,
        40.0,
        0.1,
        1,
        1'b1,
        2,
        1'b1,
        1'b1,
        1'b0,
        0,
        1,
        1'b0,
        -1
    };
    run_frame(f);
    flush_with_bin(`PVL_TYPE_HEADER, 9'd299);
    flush_with_bin(`PVL_TYPE_DATA, 9'd402);
    f = '{
        "frame after a flush with a bin presented",
        1'b0,
        30.0,
        -20.0,
        0.2,
        2,
        1'b1,
        1,
        1'b1,
        1'b1,
        1'b0,
        0,
        2,
        1'b0,
        -1
    };
    run_frame(f);
    f = '{
        "reset in the second training symbol",
        1'b0,
        30.0,
        0.0,
        0.0,
        2,
        1'b1,
        1,
        1'b0,
        1'b0,
        1'b0,
        2,
        2,
        1'b0,
        -1
    };
    run_frame(f);
    f = '{"frame after the reset", 1'b1, 30.0, -30.0, -0.15, 3, 1'b1, 2, 1'b1, 1'b1, 1'b1, 0, 2, 1'b0, -1};
    run_frame(f);

    // Refer the fine offset to the boundary at the largest rates
    f = '{
        "flat channel, fine offset at +120 ppm with the header",
        1'b1,
        40.0,
        120.0,
        0.05,
        2,
        1'b1,
        2,
        1'b0,
        1'b0,
        1'b1,
        0,
        2,
        1'b0,
        -1
    };
    run_frame(f);
    f = '{
        "flat channel, fine offset at -120 ppm, failed header",
        1'b1,
        40.0,
        -120.0,
        -0.05,
        2,
        1'b0,
        1,
        1'b0,
        1'b0,
        1'b1,
        0,
        2,
        1'b0,
        -1
    };
    run_frame(f);

    // Delays past the lag-256 range need the lag-32 angle to unwrap
    f = '{
        "flat channel, delay of 2.7 samples",
        1'b1,
        30.0,
        100.0,
        2.7,
        2,
        1'b1,
        1,
        1'b0,
        1'b0,
        1'b1,
        0,
        2,
        1'b0,
        -1
    };
    run_frame(f);
    f = '{
        "flat channel, delay of -3.4 samples, failed header",
        1'b1,
        30.0,
        -90.0,
        -3.4,
        2,
        1'b0,
        1,
        1'b0,
        1'b0,
        1'b1,
        1'b0,
        2,
        1'b0,
        -1
    };
    run_frame(f);

    // Measure the spread of the fine offset at 15 dB, with frames long
    // enough for the fit to take the loop's rate
    begin
      real error_sum;
      real rms;
      error_sum = 0.0;
      filler_symbols = 62;
      pilot_statistics = 1'b1;
      for (int trial = 0; trial < SPREAD_FRAMES; trial++) begin
        f = '{"flat channel, 15 dB", 1'b1, 15.0, 0.0, 0.0, 2, 1'b1, 1, 1'b0, 1'b0, 1'b0, 0, 2, 1'b0, -1};
        f.delay = random.range(1000) / 1000.0 - 0.5;
        f.ppm = 100.0 * (trial % 3 - 1);
        run_frame(f);
        error_sum += (fine - 64.0 * start_delay(f)) ** 2;
      end
      filler_symbols = 0;
      pilot_statistics = 1'b0;
      rms = $sqrt(error_sum / SPREAD_FRAMES);
      $display("fine offset at 15 dB: %0.3f/64 RMS over %0d frames, limit %0.2f/64", rms,
               SPREAD_FRAMES, SPREAD_LIMIT);
      if (rms > SPREAD_LIMIT) begin
        $error("fine offset spread %0.3f/64 RMS at 15 dB, limit %0.2f/64", rms, SPREAD_LIMIT);
        errors++;
      end
      // Pilot gain and slope of every symbol of these frames
      $display("pilot gain at 15 dB: %0.3f of the limit RMS over %0d symbols, worst %0.3f, %0d beyond",
               $sqrt(pilot_gain_square / pilot_symbols), pilot_symbols, pilot_gain_worst, pilot_beyond);
      $display("pilot slope at 15 dB: %0.3f of the limit RMS over %0d symbols",
               $sqrt(pilot_slope_square / pilot_symbols), pilot_symbols);
      if (pilot_symbols == 0 || pilot_gain_square / pilot_symbols > 1.0 ||
          pilot_slope_square / pilot_symbols > 1.0) begin
        $error("pilot gain or slope at 15 dB beyond the limit in RMS");
        errors++;
      end
    end

    // A frame whose last DATA symbols never come
    missing_symbols = 3;
    f = '{
        "flat channel, frame cut three symbols short",
        1'b1,
        30.0,
        0.0,
        -0.12,
        2,
        1'b1,
        2,
        1'b0,
        1'b0,
        1'b1,
        1'b0,
        2,
        1'b0,
        -1
    };
    run_frame(f);
    missing_symbols = 0;

    // Ignore a header decision that comes after the first TRAIN1 bin
    train_without_header();
    stale_header = 1'b1;
    f = '{
        "frame after a stale header decision",
        1'b0,
        30.0,
        50.0,
        0.15,
        2,
        1'b1,
        2,
        1'b1,
        1'b1,
        1'b0,
        0,
        2,
        1'b0,
        -1
    };
    run_frame(f);
    stale_header = 1'b0;

    $display("forwarded %0d bins", forwarded);
    $display("latency: pilot estimate %0d, header prediction %0d, initial rate %0d", latency_pilot,
             latency_header, latency_init);
    $display("latency: channel RAM written %0d, fine offset %0d clocks", latency_pass,
             latency_fine);
    $display("pilot gain of the other frames: smallest margin %0.2f (limit over error)", pilot_margin);
    if (noise_bins > 0)
      $display("noise in k=256..511 over %0d bins: %0.2f dB from the true noise, worst frame %0.2f dB, limit 1 dB",
               noise_bins, 10.0 * $log10(noise_ratio_sum / noise_bins), noise_worst_db);
    if (noise_bins == 0 || noise_ratio_sum / noise_bins > 1.26 || noise_ratio_sum / noise_bins < 1.0 / 1.26) begin
      $error("mean noise estimate beyond 1 dB from the true noise");
      errors++;
    end
    $display("fine offset of %0d directed frames: %0.3f/64 RMS, worst %0.3f/64, limit 1/64", fine_frames,
             $sqrt(fine_square / fine_frames), fine_worst);
    if (fine_frames == 0 || fine_square / fine_frames > 1.0) begin
      $error("fine offset of the directed frames beyond 1/64 in RMS");
      errors++;
    end
    if (latency_pilot > 60) begin
      $error("pilot estimate later than 60 clocks after the last pilot");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
