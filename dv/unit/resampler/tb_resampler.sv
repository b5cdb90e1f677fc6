// Resampler unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_resampler;

  `include "pvl_farrow_coeffs.vh"

  localparam int LATENCY = 19;
  localparam int RAW_LEN = 252000;
  localparam int CYCLE_OFFSET = 1000;
  localparam int RELEASE_OFFSET = 1023 + `PVL_L_FIX - (`PVL_LAT_AFE + 2048 + `PVL_LAT_BUF + `PVL_LAT_LUT);
  localparam int FRAMES = 18;
  localparam int MAX_DATA = 40;
  localparam int WATCHDOG = 500000;
  localparam int EPOCH_SWITCH = 138000;
  localparam int CFG_SWITCH = 145000;
  localparam real PI = 3.14159265358979;

  // Clock and DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                   rst_n;
  logic                   flush;
  logic [ `PVL_CFG_W-1:0] cfg_new;
  logic [ `PVL_CFG_W-1:0] cfg_old;
  logic                   cfg_epoch;
  logic                   s_valid;
  logic [           15:0] s_sample;
  logic [           31:0] s_index;
  logic                   s_epoch;
  logic [           15:0] cycle_count;
  logic                   frame_start;
  logic [           31:0] frame_boundary;
  logic [            1:0] frame_id;
  logic                   hdr_done;
  logic                   hdr_ok;
  logic [           63:0] hdr_bits;
  logic                   rs_stop;
  logic                   sco_valid;
  logic [           23:0] sco_phase;
  logic [           23:0] sco_rate;
  logic                   m_valid;
  logic [           15:0] m_sample;
  logic                   m_first;
  logic                   m_last;
  logic [`PVL_STAG_W-1:0] m_tag;
  logic                   ev_slip;
  logic                   ev_insert;

  pvl_resampler dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .cfg_new       (cfg_new),
      .cfg_old       (cfg_old),
      .cfg_epoch     (cfg_epoch),
      .s_valid       (s_valid),
      .s_sample      (s_sample),
      .s_index       (s_index),
      .s_epoch       (s_epoch),
      .cycle_count   (cycle_count),
      .frame_start   (frame_start),
      .frame_boundary(frame_boundary),
      .frame_id      (frame_id),
      .hdr_done      (hdr_done),
      .hdr_ok        (hdr_ok),
      .hdr_bits      (hdr_bits),
      .rs_stop       (rs_stop),
      .sco_valid     (sco_valid),
      .sco_phase     (sco_phase),
      .sco_rate      (sco_rate),
      .m_valid       (m_valid),
      .m_sample      (m_sample),
      .m_first       (m_first),
      .m_last        (m_last),
      .m_tag         (m_tag),
      .ev_slip       (ev_slip),
      .ev_insert     (ev_insert)
  );

  // Frame plans
  int plan_boundary[FRAMES];
  int plan_start_at[FRAMES];
  int plan_backoff[FRAMES];
  int plan_hdr_slot[FRAMES];
  bit plan_hdr_ok[FRAMES];
  int plan_nsym[FRAMES];
  int plan_stop_slot[FRAMES];
  int plan_tone[FRAMES];
  bit plan_dropped[FRAMES];
  int plan_phase[FRAMES][MAX_DATA];
  int plan_rate[FRAMES][MAX_DATA];
  int flush_at;
  int reset_at;
  int raw[RAW_LEN];
  real tone_phase[FRAMES];

  typedef struct {
    int sample;
    bit first;
    bit last;
    logic [`PVL_STAG_W-1:0] tag;
    int source;
    bit slip;
    bit insert;
    int frame;
    int position;
    int rate;
    int data;
    int j;
    bit extension;
  } expect_t;

  expect_t expected[$];
  int cycle;
  int errors;
  int checked;
  int symbols_seen;
  int extension_seen;
  real tone_error[FRAMES];
  real tone_power[FRAMES];

  // Reference arithmetic
  function automatic longint rnd(longint value, int bits);
    return (value + (longint'(1) <<< (bits - 1))) >>> bits;
  endfunction

  function automatic int farrow_ref(int position, int rate, int j);
    longint u, x[-4:4], a[1:4], s[1:4], v1, v2, v3, h2, h1, y;
    longint c1[1:4], c2[0:4], c3[1:4];
    c1 = '{FARROW_C1_1, FARROW_C1_2, FARROW_C1_3, FARROW_C1_4};
    c2 = '{FARROW_C2_0, FARROW_C2_1, FARROW_C2_2, FARROW_C2_3, FARROW_C2_4};
    c3 = '{FARROW_C3_1, FARROW_C3_2, FARROW_C3_3, FARROW_C3_4};
    u  = rnd(longint'(rate) * (2 * j - 1023), 12);
    if (u > 32767) u = 32767;
    if (u < -32767) u = -32767;
    for (int t = -4; t <= 4; t++) x[t] = raw[position+t];
    v1 = 0;
    v3 = 0;
    v2 = rnd(c2[0] * x[0], FARROW_FRAC2 - 4);
    for (int t = 1; t <= 4; t++) begin
      a[t] = x[t] - x[-t];
      s[t] = x[t] + x[-t];
      v1 += rnd(c1[t] * a[t], FARROW_FRAC1 - 4);
      v2 += rnd(c2[t] * s[t], FARROW_FRAC2 - 4);
      v3 += rnd(c3[t] * a[t], FARROW_FRAC3 - 4);
    end
    h2 = v2 + rnd(u * v3, 15);
    h1 = v1 + rnd(u * h2, 15);
    y  = x[0] + rnd(u * h1, 19);
    if (y > 32767) y = 32767;
    if (y < -32768) y = -32768;
    return int'(y);
  endfunction

  // Expected FLUSH body
  function automatic void push_flush(int f, int position, logic [`PVL_STAG_W-1:0] tag,
                                     bit extension);
    expect_t e;
    for (int j = 0; j < 1024; j++) begin
      e.sample    = 0;
      e.first     = (j == 0);
      e.last      = (j == 1023);
      e.tag       = tag;
      e.source    = position + j + 4;
      e.slip      = 1'b0;
      e.insert    = 1'b0;
      e.frame     = f;
      e.position  = position + j;
      e.rate      = 0;
      e.data      = 1'b0;
      e.j         = j;
      e.extension = extension;
      expected.push_back(e);
    end
  endfunction

  // Expected symbols of one frame
  function automatic void build_expected(int f);
    int net;
    int slot;
    int kind;
    int number;
    int kind_offset;
    int bulk;
    int position;
    int rate;
    int type_out;
    bit slip;
    bit insert;
    bit stop_known;
    bit hdr_known;
    bit extension_done;
    logic [`PVL_STAG_W-1:0] tag;
    expect_t e;
    extension_done = 1'b0;
    net = 0;
    slot = 0;
    forever begin
      // The header extension carries a FLUSH body that ends the frame only after a stop
      if (slot == 2 && !extension_done) begin
        extension_done = 1'b1;
        position = plan_boundary[f] - plan_backoff[f] + 2176;
        stop_known = plan_stop_slot[f] >= 0 && plan_stop_slot[f] < slot;
        tag = '0;
        tag[`PVL_STAG_EPOCH] = (plan_boundary[f] >= EPOCH_SWITCH);
        tag[`PVL_STAG_FRAME] = f[1:0];
        tag[`PVL_STAG_TYPE] = `PVL_TYPE_FLUSH;
        tag[`PVL_STAG_RELEASE] = 16'(position + 4 + CYCLE_OFFSET + RELEASE_OFFSET);
        push_flush(f, position, tag, 1'b1);
        if (stop_known) break;
      end
      kind   = (slot < 3) ? slot : `PVL_TYPE_DATA;
      number = slot - 3;
      slip   = 1'b0;
      insert = 1'b0;
      bulk   = 0;
      if (kind == `PVL_TYPE_DATA) begin
        bulk = plan_phase[f][number] - net * 16384;
        if (bulk > 8192) begin
          slip = 1'b1;
          net++;
          bulk -= 16384;
        end else if (bulk < -8192) begin
          insert = 1'b1;
          net--;
          bulk += 16384;
        end
        if (bulk > 32767) bulk = 32767;
        if (bulk < -32768) bulk = -32768;
      end
      case (slot)
        0: kind_offset = 0;
        1: kind_offset = 1088;
        2: kind_offset = 3264;
        default: kind_offset = 4352 + 1088 * number;
      endcase
      position   = plan_boundary[f] - plan_backoff[f] + kind_offset + net;
      stop_known = plan_stop_slot[f] >= 0 && plan_stop_slot[f] < slot;
      hdr_known  = plan_hdr_slot[f] >= 0 && plan_hdr_slot[f] < slot;
      type_out   = kind;
      if (stop_known || (hdr_known && !plan_hdr_ok[f]) ||
          (kind == `PVL_TYPE_DATA && hdr_known && number >= plan_nsym[f])) begin
        type_out = `PVL_TYPE_FLUSH;
      end
      rate = (type_out == `PVL_TYPE_DATA) ? plan_rate[f][number] : 0;
      tag = '0;
      tag[`PVL_STAG_EPOCH] = (plan_boundary[f] >= EPOCH_SWITCH);
      tag[`PVL_STAG_FRAME] = f[1:0];
      tag[`PVL_STAG_TYPE] = type_out[2:0];
      tag[`PVL_STAG_SYMBOL] = (type_out == `PVL_TYPE_DATA) ? number[10:0] : 11'd0;
      tag[`PVL_STAG_BULK] = (type_out == `PVL_TYPE_DATA) ? bulk[15:0] : 16'd0;
      tag[`PVL_STAG_RELEASE] = 16'(position + 4 + CYCLE_OFFSET + RELEASE_OFFSET);
      for (int j = 0; j < 1024; j++) begin
        e.sample    = (type_out == `PVL_TYPE_FLUSH) ? 0 : farrow_ref(position + j, rate, j);
        e.first     = (j == 0);
        e.last      = (j == 1023);
        e.tag       = tag;
        e.source    = position + j + 4;
        e.slip      = (j == 0) && slip;
        e.insert    = (j == 0) && insert;
        e.frame     = f;
        e.position  = position + j;
        e.rate      = rate;
        e.data      = (type_out == `PVL_TYPE_DATA);
        e.j         = j;
        e.extension = 1'b0;
        expected.push_back(e);
      end
      if (type_out == `PVL_TYPE_FLUSH) break;
      slot++;
    end
  endfunction

  // Plan the frames
  task automatic plan_frames();
    int base;
    for (int f = 0; f < FRAMES; f++) begin
      plan_backoff[f]   = 8;
      plan_hdr_slot[f]  = 2;
      plan_hdr_ok[f]    = 1'b1;
      plan_nsym[f]      = 3;
      plan_stop_slot[f] = -1;
      plan_tone[f]      = 0;
      plan_dropped[f]   = 1'b0;
      for (int n = 0; n < MAX_DATA; n++) begin
        plan_phase[f][n] = $urandom_range(0, 12000) - 6000;
        plan_rate[f][n]  = $urandom_range(0, 2 * 128849) - 128849;
      end
    end

    // Slips on and past the half-sample boundary
    plan_boundary[0]   = 3000;
    plan_start_at[0]   = 2200;
    plan_nsym[0]       = 6;
    plan_phase[0][0:6] = '{8192, 8193, 12000, 20000, 26000, 30000, 30000};
    plan_rate[0][0:6]  = '{107374, 128849, -128849, 50000, -107374, 0, 0};

    // Inserts, held behind frame 0, length known late
    plan_boundary[1]   = 20000;
    plan_start_at[1]   = 10000;
    plan_backoff[1]    = 20;
    plan_nsym[1]       = 4;
    plan_hdr_slot[1]   = 8;
    plan_phase[1][0:7] = '{-8192, -8193, -12000, -20000, -26000, -30000, -33000, -33000};
    plan_rate[1][0:7]  = '{-107374, -128849, 128849, 0, 20000, -50000, 0, 0};

    // Header failure and a stop in training
    plan_boundary[2]   = 36000;
    plan_start_at[2]   = 35000;
    plan_backoff[2]    = 0;
    plan_hdr_ok[2]     = 1'b0;
    plan_boundary[3]   = 44000;
    plan_start_at[3]   = 43000;
    plan_backoff[3]    = 63;
    plan_stop_slot[3]  = 1;

    // Tones for the response per subcarrier
    for (int t = 0; t < 6; t++) begin
      base = 50000 + 12000 * t;
      plan_boundary[4+t] = base;
      plan_start_at[4+t] = base - 900;
      plan_tone[4+t]     = (t == 0) ? 16 : (t == 1) ? 128 : (t == 2) ? 256 : (t == 3) ? 384 : (t == 4) ? 461 : 500;
      tone_phase[4+t] = 0.37 * t;
      for (int n = 0; n < MAX_DATA; n++) begin
        plan_phase[4+t][n] = 0;
        plan_rate[4+t][n]  = (t % 2 == 0) ? 128849 : -128849;
      end
    end

    // Flush in the middle of a frame, then normal frames around a reset
    plan_boundary[10]  = 125000;
    plan_start_at[10]  = 124100;
    plan_nsym[10]      = 10;
    flush_at           = 125000 + 4352 + 2 * 1088 + 500;
    plan_boundary[11]  = 140000;
    plan_start_at[11]  = 139100;
    plan_nsym[11]      = 2;
    plan_backoff[11]   = 5;
    plan_boundary[12]  = 150000;
    plan_start_at[12]  = 149100;
    reset_at           = 150000 + 3000;
    plan_boundary[13]  = 160000;
    plan_start_at[13]  = 159100;
    plan_nsym[13]      = 1;

    // A stop before the first body is ignored
    plan_boundary[14]  = 172000;
    plan_start_at[14]  = 171100;
    plan_stop_slot[14] = -2;
    plan_nsym[14]      = 1;

    // A frame held behind a long one until its watch sample lies 38,000
    // samples back is dropped, and the next frame is received
    plan_boundary[15]  = 180000;
    plan_start_at[15]  = 179100;
    plan_nsym[15]      = 36;
    plan_boundary[16]  = 186000;
    plan_start_at[16]  = 185000;
    plan_dropped[16]   = 1'b1;
    plan_boundary[17]  = 240000;
    plan_start_at[17]  = 239100;
    plan_nsym[17]      = 2;
  endtask

  // Fill the raw stream
  task automatic fill_raw();
    for (int i = 0; i < RAW_LEN; i++) begin
      raw[i] = (i >= 4000 && i < 9000) ? $urandom_range(0, 65535) - 32768 :
          $urandom_range(0, 40000) - 20000;
    end
    for (int f = 4; f < 10; f++) begin
      for (int i = plan_boundary[f] - 1200; i < plan_boundary[f] + 4352 + 4 * 1088; i++) begin
        raw[i] = $rtoi(
            $floor(12000.0 * $cos(2.0 * PI * plan_tone[f] * i / 1024.0 + tone_phase[f]) + 0.5));
      end
    end
  endtask

  // Read the predicted response error of the design
  real design_worst[512];

  task automatic read_design();
    int fd;
    int k;
    real worst;
    real mean;
    string line;
    fd = $fopen("dv/tests/cases/farrow_response.txt", "r");
    if (fd == 0) fd = $fopen("../../../dv/tests/cases/farrow_response.txt", "r");
    if (fd == 0) $fatal(1, "cannot open farrow_response.txt");
    while (!$feof(
        fd
    )) begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() > 0 && line[0] != "#") begin
        if ($sscanf(line, "%d %f %f", k, worst, mean) == 3) design_worst[k] = worst;
      end
    end
    $fclose(fd);
  endtask

  // Pulse helpers
  task automatic send_sco(int phase, int rate);
    repeat (20) @(posedge clk);
    sco_phase <= phase[23:0];
    sco_rate  <= rate[23:0];
    sco_valid <= 1'b1;
    @(posedge clk);
    sco_valid <= 1'b0;
  endtask

  task automatic send_header(bit ok, int nsym);
    repeat (5) @(posedge clk);
    hdr_ok   <= ok;
    hdr_bits <= 64'(nsym) << 43;
    hdr_done <= 1'b1;
    @(posedge clk);
    hdr_done <= 1'b0;
  endtask

  task automatic send_stop();
    repeat (5) @(posedge clk);
    rs_stop <= 1'b1;
    @(posedge clk);
    rs_stop <= 1'b0;
  endtask

  // Drive the raw stream and frame starts
  int next_frame;
  int next_index;
  bit gaps;
  int clock_of[RAW_LEN];

  always @(posedge clk) begin
    bit present;
    cycle <= cycle + 1;
    cycle_count <= 16'(cycle + 1 + CYCLE_OFFSET);
    frame_start <= 1'b0;
    flush <= 1'b0;
    present = !gaps || ($urandom_range(0, 9) != 0);
    if (present && next_index < RAW_LEN) begin
      s_valid   <= 1'b1;
      s_index   <= next_index;
      s_sample  <= raw[next_index][15:0];
      s_epoch   <= (next_index >= EPOCH_SWITCH);
      cfg_epoch <= (next_index >= CFG_SWITCH);
      clock_of[next_index] = cycle + 1;
      if (next_index == flush_at) begin
        flush <= 1'b1;
        $display("[%0d] flush in the middle of frame 10", cycle);
      end
      if (next_frame < FRAMES && next_index == plan_start_at[next_frame]) begin
        frame_start               <= 1'b1;
        frame_boundary            <= plan_boundary[next_frame];
        frame_id                  <= next_frame[1:0];
        // Frame 11 carries the new epoch while the old configuration is still in force
        cfg_new[`PVL_CFG_BACKOFF] <= (next_frame == 11) ? 6'd30 : plan_backoff[next_frame][5:0];
        cfg_old[`PVL_CFG_BACKOFF] <= (next_frame == 11) ? 6'd5 : 6'd0;
        if (plan_stop_slot[next_frame] == -2) begin
          fork
            send_stop();
          join_none
        end
        if (plan_dropped[next_frame]) begin
          $display("[%0d] frame %0d starts, boundary %0d, to be dropped", cycle, next_frame,
                   plan_boundary[next_frame]);
        end else begin
          build_expected(next_frame);
          $display("[%0d] frame %0d starts, boundary %0d, %0d samples expected", cycle, next_frame,
                   plan_boundary[next_frame], expected.size());
        end
        next_frame <= next_frame + 1;
      end
      next_index <= next_index + 1;
    end else begin
      s_valid <= 1'b0;
    end
  end

  // Events that follow the output
  task automatic follow_output(int f);
    int kind;
    int slot;
    int next;
    kind = m_tag[`PVL_STAG_TYPE];
    slot = (kind < 3) ? kind : 3 + m_tag[`PVL_STAG_SYMBOL];
    if (kind == `PVL_TYPE_FLUSH) return;
    if (kind == `PVL_TYPE_HEADER || kind == `PVL_TYPE_DATA) begin
      next = (kind == `PVL_TYPE_HEADER) ? 0 : m_tag[`PVL_STAG_SYMBOL] + 1;
      fork
        send_sco(plan_phase[f][next], plan_rate[f][next]);
      join_none
    end
    if (slot == plan_hdr_slot[f]) begin
      fork
        send_header(plan_hdr_ok[f], plan_nsym[f]);
      join_none
    end
    if (slot == plan_stop_slot[f]) begin
      fork
        send_stop();
      join_none
    end
  endtask

  // Note the first reset clock
  // The outputs hold their start-up values until the first clock edge in
  // reset, so samples are compared only after that edge.
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Check the control sidebands after a reset clock edge
  // The house rule resets control state to zero, so these registers hold
  // zero from the first reset edge on, whatever their start-up value.
  bit reset_edge = 1'b0;

  always @(posedge clk) reset_edge <= !rst_n;

  always @(negedge clk) begin
    if (reset_edge) begin
      if (dut.first_delay_reg !== '0 || dut.last_delay_reg !== '0 || dut.flush_delay_reg !== '0 ||
          dut.slip_delay_reg !== '0 || dut.insert_delay_reg !== '0 ||
          {dut.in_epoch_reg, dut.t1_first_reg, dut.t1_last_reg} !== 3'b000 ||
          dut.out_tag_reg !== '0) begin
        $error("control sideband not zero after a reset edge: delays %b %b %b %b %b, epoch %b, tag %h",
               dut.first_delay_reg, dut.last_delay_reg, dut.flush_delay_reg, dut.slip_delay_reg,
               dut.insert_delay_reg, dut.in_epoch_reg, dut.out_tag_reg);
        errors++;
      end
    end
  end

  // Compare every output sample
  always @(posedge clk) begin
    if (reset_seen && m_valid) begin
      expect_t e;
      if (expected.size() == 0) begin
        $error("[%0d] unexpected output sample", cycle);
        errors++;
      end else begin
        e = expected.pop_front();
        checked++;
        e.tag[`PVL_STAG_RELEASE] = 16'(clock_of[e.position-e.j+4] + CYCLE_OFFSET + RELEASE_OFFSET);
        if (m_sample !== e.sample[15:0] || m_first !== e.first || m_last !== e.last || m_tag !== e.tag ||
            ev_slip !== e.slip || ev_insert !== e.insert || cycle - clock_of[e.source] != LATENCY) begin
          errors++;
          if (errors < 20) begin
            $error(
                "[%0d] frame %0d raw %0d: got %0d f%0b l%0b tag %h slip %0b ins %0b lat %0d, expected %0d f%0b l%0b tag %h slip %0b ins %0b",
                cycle, e.frame, e.position, $signed(m_sample), m_first, m_last, m_tag, ev_slip,
                ev_insert, cycle - clock_of[e.source], e.sample, e.first, e.last, e.tag, e.slip,
                e.insert);
          end
        end
        if (plan_tone[e.frame] != 0 && e.data) begin
          real d;
          real ideal;
          real diff;
          d = e.rate * (e.j - 511.5) / 1073741824.0;
          ideal = 12000.0 *
              $cos(2.0 * PI * plan_tone[e.frame] * (e.position + d) / 1024.0 + tone_phase[e.frame]);
          diff = $itor($signed(m_sample)) - ideal;
          tone_error[e.frame] += diff * diff;
          tone_power[e.frame] += ideal * ideal;
        end
        if (m_first) begin
          follow_output(e.frame);
        end
        if (m_last && e.extension) begin
          extension_seen++;
        end
        if (m_last) begin
          symbols_seen++;
          if (symbols_seen % 8 == 0) $display("[%0d] %0d symbols checked", cycle, symbols_seen);
        end
      end
    end
  end

  // Main sequence
  initial begin
    rst_n          = 1'b0;
    flush          = 1'b0;
    cfg_new        = '0;
    cfg_old        = '0;
    cfg_epoch      = 1'b0;
    s_valid        = 1'b0;
    s_sample       = '0;
    s_index        = '0;
    s_epoch        = 1'b0;
    cycle_count    = '0;
    frame_start    = 1'b0;
    frame_boundary = '0;
    frame_id       = '0;
    hdr_done       = 1'b0;
    hdr_ok         = 1'b0;
    hdr_bits       = '0;
    rs_stop        = 1'b0;
    sco_valid      = 1'b0;
    sco_phase      = '0;
    sco_rate       = '0;
    cycle          = 0;
    errors         = 0;
    checked        = 0;
    extension_seen = 0;
    next_frame     = 0;
    for (int f = 0; f < FRAMES; f++) begin
      tone_error[f] = 0.0;
      tone_power[f] = 0.0;
    end
    plan_frames();
    fill_raw();
    read_design();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (next_index == reset_at);
    $display("[%0d] reset in the middle of frame 12", cycle);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    expected.delete();
    wait (next_index >= RAW_LEN - 200);
    repeat (100) @(posedge clk);
    for (int f = 4; f < 10; f++) begin
      real ratio;
      ratio = 10.0 * $log10(tone_error[f] / tone_power[f]);
      $display("subcarrier %0d: error %0.2f dB, design worst %0.2f dB", plan_tone[f], ratio,
               design_worst[plan_tone[f]]);
      if (ratio > design_worst[plan_tone[f]] + 3.5) begin
        $error("subcarrier %0d response error above the design table", plan_tone[f]);
        errors++;
      end
    end
    if (expected.size() != 0) begin
      $error("%0d expected samples never came out", expected.size());
      errors++;
    end
    $display("%0d FLUSH bodies in header extensions", extension_seen);
    if (extension_seen < 10) begin
      $error("only %0d FLUSH bodies checked in header extensions", extension_seen);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d samples in %0d symbols matched", checked, symbols_seen);
    end else begin
      $error("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

  // Flushes drop the samples in flight
  logic flush_seen;

  always @(posedge clk) begin
    flush_seen <= flush;
    if (flush_seen) begin
      expected.delete();
    end
  end

  // Watchdog
  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

endmodule
