// Sequencer unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_seq;

  import "DPI-C" function int model_seq_crc(input longint unsigned header);
  import "DPI-C" function int model_seq_status(input longint unsigned header);
  import "DPI-C" function int model_seq_scramble(input int j);
  import "DPI-C" function int unsigned model_seq_end_index(
    input int unsigned boundary,
    input longint unsigned header
  );

`ifdef TB_ACO
  localparam int ACO_BUILD = 1;
  localparam int COPIES = `PVL_HDR_COPIES_ACO;
`else
  localparam int ACO_BUILD = 0;
  localparam int COPIES = `PVL_HDR_COPIES_DCO;
`endif
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int HOLD_DELAY = 34;
  localparam int HDR_DEADLINE = 9216;

  localparam logic [15:0] ST_OK = 16'h0001;
  localparam logic [15:0] ST_CRC = 16'h0002;
  localparam logic [15:0] ST_FIELD = 16'h0004;
  localparam logic [15:0] ST_DROP = 16'h0008;
  localparam logic [15:0] ST_ABORT = 16'h0010;
  localparam logic [15:0] ST_TIMEOUT = 16'h0040;

  // Clock and stimulus
  logic clk = 1'b0;
  always #0.9375 clk = ~clk;

  logic                       rst_n;
  logic                       flush;
  logic                       rx_enable;
  logic                       cfg_epoch;
  logic [   `PVL_INDEX_W-1:0] afe_index;
  logic                       afe_valid;
  logic [   `PVL_INDEX_W-1:0] lin_index;
  logic                       lin_valid;
  logic                       lin_epoch;
  logic                       det_busy;
  logic                       cand_valid;
  logic [   `PVL_INDEX_W-1:0] cand_boundary;
  logic [`PVL_TIMEBASE_W-1:0] cand_timestamp;
  logic                       hdr_llr_valid;
  logic [     `PVL_LLR_W-1:0] hdr_llr;
  logic [                5:0] hdr_llr_index;
  logic                       hdr_llr_last;
  logic                       dm_valid;
  logic                       dm_last;
  logic [    `PVL_STAG_W-1:0] dm_tag;
  logic                       fine_valid;
  logic [               15:0] fine_offset;
  logic [               15:0] fine_rate;
  logic [                1:0] fine_frame;
  logic                       ev_llr_drop;
  logic                       llr_idle;
  logic                       rpt_idle;
  wire                        gap_open;
  wire                        commit_drained;
  wire                        frame_start;
  wire  [   `PVL_INDEX_W-1:0] frame_boundary;
  wire  [                1:0] frame_id;
  wire                        frame_end;
  wire  [   `PVL_INDEX_W-1:0] frame_end_index;
  wire                        hdr_done;
  wire                        hdr_ok;
  wire  [  `PVL_HDR_BITS-1:0] hdr_bits;
  wire                        rs_stop;
  wire                        fr_valid;
  wire  [               15:0] fr_status;
  wire  [`PVL_TIMEBASE_W-1:0] fr_timestamp;
  wire  [   `PVL_INDEX_W-1:0] fr_boundary;
  wire  [               15:0] fr_fine;
  wire  [               15:0] fr_rate;
  wire  [  `PVL_HDR_BITS-1:0] fr_header;
  wire                        seq_busy;
  wire                        ev_frame_ok;
  wire                        ev_hdr_err;
  wire                        ev_cand_drop;

  pvl_seq #(
      .ACO_BUILD(ACO_BUILD)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .rx_enable      (rx_enable),
      .cfg_epoch      (cfg_epoch),
      .afe_index      (afe_index),
      .afe_valid      (afe_valid),
      .lin_index      (lin_index),
      .lin_valid      (lin_valid),
      .lin_epoch      (lin_epoch),
      .det_busy       (det_busy),
      .cand_valid     (cand_valid),
      .cand_boundary  (cand_boundary),
      .cand_timestamp (cand_timestamp),
      .hdr_llr_valid  (hdr_llr_valid),
      .hdr_llr        (hdr_llr),
      .hdr_llr_index  (hdr_llr_index),
      .hdr_llr_last   (hdr_llr_last),
      .dm_valid       (dm_valid),
      .dm_last        (dm_last),
      .dm_tag         (dm_tag),
      .fine_valid     (fine_valid),
      .fine_offset    (fine_offset),
      .fine_rate      (fine_rate),
      .fine_frame     (fine_frame),
      .ev_llr_drop    (ev_llr_drop),
      .llr_idle       (llr_idle),
      .rpt_idle       (rpt_idle),
      .gap_open       (gap_open),
      .commit_drained (commit_drained),
      .frame_start    (frame_start),
      .frame_boundary (frame_boundary),
      .frame_id       (frame_id),
      .frame_end      (frame_end),
      .frame_end_index(frame_end_index),
      .hdr_done       (hdr_done),
      .hdr_ok         (hdr_ok),
      .hdr_bits       (hdr_bits),
      .rs_stop        (rs_stop),
      .fr_valid       (fr_valid),
      .fr_status      (fr_status),
      .fr_timestamp   (fr_timestamp),
      .fr_boundary    (fr_boundary),
      .fr_fine        (fr_fine),
      .fr_rate        (fr_rate),
      .fr_header      (fr_header),
      .seq_busy       (seq_busy),
      .ev_frame_ok    (ev_frame_ok),
      .ev_hdr_err     (ev_hdr_err),
      .ev_cand_drop   (ev_cand_drop)
  );

  // Cycle count and watchdog
  longint cyc = 0;
  int errors = 0;
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  // Free-running AFE and LUT indexes, which a test can stall or move on
  logic [31:0] afe_next;
  logic [31:0] watch_index;
  longint watch_cycle;
  logic afe_stall = 1'b0;
  logic afe_jump = 1'b0;
  logic [31:0] afe_jump_target;
  always @(negedge clk) begin
    if (afe_jump) begin
      afe_valid <= 1'b1;
      afe_index <= afe_jump_target;
      if (afe_jump_target == watch_index) watch_cycle = cyc;
      afe_next <= afe_jump_target + 1;
      afe_jump = 1'b0;
    end else if (afe_stall) begin
      afe_valid <= 1'b0;
      afe_index <= 'x;
    end else begin
      afe_valid <= 1'b1;
      afe_index <= afe_next;
      if (afe_next == watch_index) watch_cycle = cyc;
      afe_next <= afe_next + 1;
    end
    lin_valid <= 1'b1;
    lin_index <= afe_next - 2060;
  end

  // Move the AFE index on to a later sample
  task automatic jump_afe(input logic [31:0] target);
    @(posedge clk);
    afe_jump_target = target;
    afe_jump = 1'b1;
    step(2);
  endtask

  // Expected events
  typedef struct {
    longint      cycle;
    logic [31:0] boundary;
    logic [1:0]  id;
  } start_t;
  typedef struct {
    longint      cycle;
    logic        ok;
    logic [63:0] bits;
  } header_t;
  typedef struct {
    longint      cycle;
    logic [31:0] index;
  } end_t;
  typedef struct {
    longint      cycle;
    logic [15:0] status;
    logic [63:0] timestamp;
    logic [31:0] boundary;
    logic [15:0] fine;
    logic [15:0] rate;
    logic [63:0] header;
  } report_t;

  start_t  exp_start[$];
  header_t exp_header[$];
  end_t    exp_end[$];
  report_t exp_report[$];
  longint  exp_drained[$];
  longint  exp_stop[$];
  longint  exp_timeout[$];
  longint  exp_cand_drop[$];

  // Compare every output event with the next expected one
  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_start) begin
        if (exp_start.size() == 0) begin
          $error("cycle %0d: unexpected frame_start boundary %h", cyc, frame_boundary);
          errors++;
        end else begin
          start_t e;
          e = exp_start.pop_front();
          if (e.cycle != cyc || e.boundary != frame_boundary || e.id != frame_id) begin
            $error("cycle %0d: frame_start %h id %0d, expected cycle %0d %h id %0d", cyc,
                   frame_boundary, frame_id, e.cycle, e.boundary, e.id);
            errors++;
          end
        end
      end
      if (hdr_done) begin
        if (exp_header.size() == 0) begin
          $error("cycle %0d: unexpected hdr_done", cyc);
          errors++;
        end else begin
          header_t e;
          e = exp_header.pop_front();
          if (e.cycle != cyc || e.ok != hdr_ok || e.bits != hdr_bits || ev_frame_ok != e.ok || ev_hdr_err != !e.ok) begin
            $error("cycle %0d: hdr_done ok %0d bits %h, expected cycle %0d ok %0d bits %h", cyc,
                   hdr_ok, hdr_bits, e.cycle, e.ok, e.bits);
            errors++;
          end
        end
      end else if (ev_frame_ok) begin
        $error("cycle %0d: ev_frame_ok without hdr_done", cyc);
        errors++;
      end else if (ev_hdr_err) begin
        if (exp_timeout.size() == 0 || exp_timeout[0] != cyc) begin
          $error("cycle %0d: unexpected header timeout (next expected %0d)", cyc,
                 exp_timeout.size() ? exp_timeout[0] : -1);
          errors++;
        end
        if (exp_timeout.size() != 0) void'(exp_timeout.pop_front());
      end
      if (ev_cand_drop) begin
        if (exp_cand_drop.size() == 0 || exp_cand_drop[0] != cyc) begin
          $error("cycle %0d: unexpected ev_cand_drop (next expected %0d)", cyc,
                 exp_cand_drop.size() ? exp_cand_drop[0] : -1);
          errors++;
        end
        if (exp_cand_drop.size() != 0) void'(exp_cand_drop.pop_front());
      end
      if (frame_end) begin
        if (exp_end.size() == 0) begin
          $error("cycle %0d: unexpected frame_end", cyc);
          errors++;
        end else begin
          end_t e;
          e = exp_end.pop_front();
          if (e.cycle != cyc || e.index != frame_end_index) begin
            $error("cycle %0d: frame_end %h, expected cycle %0d %h", cyc, frame_end_index, e.cycle,
                   e.index);
            errors++;
          end
        end
      end
      if (fr_valid) begin
        if (exp_report.size() == 0) begin
          $error("cycle %0d: unexpected fr_valid status %h", cyc, fr_status);
          errors++;
        end else begin
          report_t e;
          e = exp_report.pop_front();
          if (e.cycle != cyc || e.status != fr_status || e.timestamp != fr_timestamp || e.boundary != fr_boundary ||
              e.fine != fr_fine || e.rate != fr_rate || e.header != fr_header) begin
            $error("cycle %0d: fr_valid status %h ts %h b %h fine %h rate %h hdr %h", cyc, fr_status,
                   fr_timestamp, fr_boundary, fr_fine, fr_rate, fr_header);
            $error("  expected cycle %0d status %h ts %h b %h fine %h rate %h hdr %h", e.cycle,
                   e.status, e.timestamp, e.boundary, e.fine, e.rate, e.header);
            errors++;
          end
        end
      end
      if (commit_drained) begin
        if (exp_drained.size() == 0 || exp_drained[0] != cyc) begin
          $error("cycle %0d: unexpected commit_drained (next expected %0d)", cyc,
                 exp_drained.size() ? exp_drained[0] : -1);
          errors++;
        end
        if (exp_drained.size() != 0) void'(exp_drained.pop_front());
      end
      if (rs_stop) begin
        if (exp_stop.size() == 0 || exp_stop[0] != cyc) begin
          $error("cycle %0d: unexpected rs_stop", cyc);
          errors++;
        end
        if (exp_stop.size() != 0) void'(exp_stop.pop_front());
      end
    end
  end

  // Reference frame records, indexed by frame id
  logic [ 1:0] model_next_id;
  logic [31:0] model_boundary[4];
  logic [63:0] model_stamp   [4];
  logic [15:0] model_fine    [4];
  logic [15:0] model_rate    [4];
  logic [63:0] model_header  [4];
  logic [15:0] model_status  [4];
  logic [31:0] model_end     [4];

  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic check_idle_queues(input string where);
    if (exp_start.size() || exp_header.size() || exp_end.size() || exp_report.size() || exp_drained.size() ||
        exp_stop.size() || exp_timeout.size() || exp_cand_drop.size()) begin
      $error(
          "%s: expected events missing: start %0d header %0d end %0d report %0d drained %0d stop %0d timeout %0d drop %0d",
          where, exp_start.size(), exp_header.size(), exp_end.size(), exp_report.size(),
          exp_drained.size(), exp_stop.size(), exp_timeout.size(), exp_cand_drop.size());
      errors++;
      exp_start.delete();
      exp_header.delete();
      exp_end.delete();
      exp_report.delete();
      exp_drained.delete();
      exp_stop.delete();
      exp_timeout.delete();
      exp_cand_drop.delete();
    end
  endtask

  task automatic expect_report(input logic [1:0] id, input longint cycle);
    report_t r;
    r.cycle = cycle;
    r.status = model_status[id];
    r.timestamp = model_stamp[id];
    r.boundary = model_boundary[id];
    r.fine = model_fine[id];
    r.rate = model_rate[id];
    r.header = model_header[id];
    exp_report.push_back(r);
  endtask

  // Present one candidate, return the frame id it gets
  task automatic candidate(input logic [31:0] boundary, input bit accepted, output logic [1:0] id);
    start_t s;
    logic [63:0] stamp = {$urandom, $urandom};
    @(negedge clk);
    cand_valid = 1'b1;
    cand_boundary = boundary;
    cand_timestamp = stamp;
    if (accepted) begin
      s.cycle = cyc + 3;
      s.boundary = boundary;
      s.id = model_next_id;
      exp_start.push_back(s);
      id = model_next_id;
      model_boundary[id] = boundary;
      model_stamp[id] = stamp;
      model_fine[id] = 16'd0;
      model_rate[id] = 16'd0;
      model_header[id] = 64'd0;
      model_status[id] = 16'd0;
      model_end[id] = boundary + 4288;
      model_next_id++;
    end
    @(negedge clk);
    cand_valid = 1'b0;
    cand_boundary = 'x;
  endtask

  // Build a header with its CRC
  function automatic logic [63:0] make_header(
      input logic [3:0] version, input logic [3:0] modulation, input logic [1:0] table_index,
      input logic [10:0] nsym);
    logic [63:0] h;
    h = {version, modulation, table_index, nsym, 16'($urandom), 11'd0, 16'd0};
    h[15:0] = 16'(model_seq_crc(h));
    return h;
  endfunction

  // Send C noisy copies of a header; the reference decides from the sums it sends
  task automatic send_header(input logic [63:0] h, input logic [1:0] id, input int flip_percent,
                             input bit expect_done, output logic [63:0] decided);
    int sums[64];
    header_t e;
    end_t f;
    int status;
    for (int i = 0; i < 64; i++) sums[i] = 0;
    for (int j = 0; j < 64 * COPIES; j++) begin
      int value;
      int flip = model_seq_scramble(j) ? -1 : 1;
      int sign = h[63-(j%64)] ? -1 : 1;
      if (($urandom % 100) < flip_percent) value = -sign * int'($urandom % 60);
      else value = sign * int'(10 + $urandom % 118);
      if (j == 0 && flip_percent == 0) value = sign * 127;
      while (($urandom % 4) == 0) begin
        @(negedge clk);
        hdr_llr_valid = 1'b0;
      end
      @(negedge clk);
      hdr_llr_valid = 1'b1;
      hdr_llr = 8'(flip * value);
      hdr_llr_index = 6'(j % 64);
      hdr_llr_last = (j == 64 * COPIES - 1);
      sums[j%64] += value;
    end
    for (int i = 0; i < 64; i++) decided[63-i] = sums[i] < 0;
    status = model_seq_status(decided);
    if (expect_done) begin
      e.cycle = cyc + 4;
      e.ok = status == 1;
      e.bits = decided;
      exp_header.push_back(e);
      f.cycle = cyc + 7;
      f.index = model_seq_end_index(model_boundary[id], decided);
      if (id == model_next_id - 2'd1) exp_end.push_back(f);
      model_header[id] = decided;
      model_status[id] = 16'(status);
      model_end[id] = f.index;
      if (status != 1) expect_report(id, cyc + 4 + HOLD_DELAY);
    end
    @(negedge clk);
    hdr_llr_valid = 1'b0;
    hdr_llr_last = 1'b0;
    hdr_llr = 'x;
  endtask

  // One demapper group
  task automatic dm_group(input logic [1:0] id, input int symbol, input bit last,
                          input logic [2:0] kind);
    @(negedge clk);
    dm_valid = 1'b1;
    dm_last = last;
    dm_tag = '0;
    dm_tag[`PVL_STAG_TYPE] = kind;
    dm_tag[`PVL_STAG_FRAME] = id;
    dm_tag[`PVL_STAG_SYMBOL] = 11'(symbol);
    @(negedge clk);
    dm_valid = 1'b0;
    dm_last  = 1'b0;
  endtask

  // Finish a frame with the last group of symbol N - 1
  task automatic finish_frame(input logic [1:0] id);
    int nsym = model_header[id][53:43];
    dm_group(id, nsym - 1, 1'b0, `PVL_TYPE_DATA);
    if (nsym > 1) dm_group(id, nsym - 2, 1'b1, `PVL_TYPE_DATA);
    dm_group(id, nsym - 1, 1'b1, `PVL_TYPE_FLUSH);
    @(negedge clk);
    dm_valid = 1'b1;
    dm_last = 1'b1;
    dm_tag = '0;
    dm_tag[`PVL_STAG_TYPE] = `PVL_TYPE_DATA;
    dm_tag[`PVL_STAG_FRAME] = id;
    dm_tag[`PVL_STAG_SYMBOL] = 11'(nsym - 1);
    expect_report(id, cyc + HOLD_DELAY);
    @(negedge clk);
    dm_valid = 1'b0;
    dm_last  = 1'b0;
  endtask

  // A fit rate that differs from its fine offset in every bit position
  function automatic logic [15:0] rate_of(input logic [15:0] value);
    return {value[10:0], value[15:11]} ^ 16'hA5C3;
  endfunction

  task automatic give_fine(input logic [1:0] id, input logic [15:0] value, input bit taken);
    @(negedge clk);
    fine_valid  = 1'b1;
    fine_offset = value;
    fine_rate   = rate_of(value);
    fine_frame  = id;
    if (taken) begin
      model_fine[id] = value;
      model_rate[id] = rate_of(value);
    end
    @(negedge clk);
    fine_valid = 1'b0;
  endtask

  // Flush: every open record reports oldest first
  task automatic do_flush(input int open_ids[$]);
    @(negedge clk);
    flush = 1'b1;
    foreach (open_ids[k]) begin
      model_status[open_ids[k]] |= ST_ABORT;
      expect_report(2'(open_ids[k]), cyc + 2 + k);
    end
    @(negedge clk);
    flush = 1'b0;
  endtask

  task automatic drop(input int id, input bit hit);
    @(negedge clk);
    ev_llr_drop = 1'b1;
    exp_stop.push_back(cyc + 1);
    if (hit) begin
      model_status[id] |= ST_DROP;
      expect_report(2'(id), cyc + 2);
    end
    @(negedge clk);
    ev_llr_drop = 1'b0;
  endtask

  task automatic check_gap(input bit expected, input string where);
    if (gap_open !== expected) begin
      $error("cycle %0d: gap_open %0b, expected %0b (%s)", cyc, gap_open, expected, where);
      errors++;
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    step(3);
    exp_start.delete();
    exp_header.delete();
    exp_end.delete();
    exp_report.delete();
    exp_drained.delete();
    exp_stop.delete();
    model_next_id = 2'd0;
    cfg_epoch = 1'b0;
    lin_epoch = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // A candidate that is admissible but finds no free record
  task automatic candidate_dropped(input logic [31:0] boundary);
    @(negedge clk);
    cand_valid = 1'b1;
    cand_boundary = boundary;
    cand_timestamp = {$urandom, $urandom};
    exp_cand_drop.push_back(cyc + 3);
    @(negedge clk);
    cand_valid = 1'b0;
    cand_boundary = 'x;
  endtask

  // Leave every earlier span behind and return a boundary whose deadline comes in lead samples
  task automatic deadline_base(input int lead, output logic [31:0] boundary);
    jump_afe(afe_next + 32'd20000);
    boundary = afe_next + 32'(lead) - HDR_DEADLINE;
  endtask

  // Wait until the AFE presents the given index; watch_cycle is its clock
  task automatic wait_watch(input logic [31:0] index);
    watch_index = index;
    watch_cycle = -1;
    while (watch_cycle < 0) step();
  endtask

  // Expect the header of a record to time out in clock t + 2
  task automatic expect_timeout(input logic [1:0] id, input longint sample_cycle);
    end_t f;
    exp_timeout.push_back(sample_cycle + 2);
    f.cycle = sample_cycle + 5;
    f.index = model_boundary[id] + 4288;
    if (id == model_next_id - 2'd1) exp_end.push_back(f);
    model_header[id] = 64'd0;
    model_status[id] = ST_TIMEOUT;
    model_end[id] = f.index;
    expect_report(id, sample_cycle + 2 + HOLD_DELAY);
  endtask

  // Send the first count LLRs of a clean scrambled header, one a clock from the given clock
  task automatic send_header_at(input logic [63:0] h, input longint first_cycle, input int count);
    while (cyc < first_cycle) @(negedge clk);
    if (cyc != first_cycle) begin
      $error("header start cycle %0d missed, now %0d", first_cycle, cyc);
      errors++;
    end
    for (int j = 0; j < count; j++) begin
      hdr_llr_valid = 1'b1;
      hdr_llr = 8'((model_seq_scramble(j) ? -1 : 1) * (h[63-(j%64)] ? -100 : 100));
      hdr_llr_index = 6'(j % 64);
      hdr_llr_last = (j == 64 * COPIES - 1);
      @(negedge clk);
    end
    hdr_llr_valid = 1'b0;
    hdr_llr_last = 1'b0;
    hdr_llr = 'x;
  endtask

  // Frame with a good header of N symbols, left in its data phase
  task automatic good_frame(input logic [31:0] boundary, input int nsym, output logic [1:0] id);
    logic [63:0] decided;
    logic [63:0] h = make_header(4'd1, 4'(1 + $urandom % 10), 2'($urandom), 11'(nsym));
    candidate(boundary, 1'b1, id);
    step(2);
    send_header(h, id, 0, 1'b1, decided);
    step(8);
    if (decided != h) begin
      $error("clean header decided wrongly");
      errors++;
    end
  endtask

  // Scenarios
  logic [1:0] id_a;
  logic [1:0] id_b;
  logic [1:0] id_c;
  logic [63:0] decided;
  logic [31:0] base;
  int ok_count;
  int fail_count;

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    rx_enable = 1'b1;
    cfg_epoch = 1'b0;
    afe_next = 32'hFFFF_0000;
    watch_index = 32'h0;
    lin_epoch = 1'b0;
    det_busy = 1'b0;
    cand_valid = 1'b0;
    cand_boundary = '0;
    cand_timestamp = '0;
    hdr_llr_valid = 1'b0;
    hdr_llr = '0;
    hdr_llr_index = '0;
    hdr_llr_last = 1'b0;
    dm_valid = 1'b0;
    dm_last = 1'b0;
    dm_tag = '0;
    fine_valid = 1'b0;
    fine_offset = '0;
    fine_rate = '0;
    fine_frame = '0;
    ev_llr_drop = 1'b0;
    llr_idle = 1'b1;
    rpt_idle = 1'b1;
    model_next_id = 2'd0;
    apply_reset();
    step(4);

    $display("[%0d] commit on an idle link", cyc);
    check_gap(1'b1, "idle");
    @(negedge clk);
    cfg_epoch = 1'b1;
    step(30);
    @(negedge clk);
    lin_epoch = 1'b1;
    exp_drained.push_back(cyc + 1);
    step(6);
    check_idle_queues("idle commit");

    $display("[%0d] good headers, N = 1, N = 2000 and random N", cyc);
    for (int n = 0; n < 6; n++) begin
      automatic int nsym = (n == 0) ? 1 : (n == 1) ? 2000 : 1 + $urandom % 2000;
      base = afe_next - 32'(2000 + $urandom % 1000);
      good_frame(base, nsym, id_a);
      give_fine(id_a, 16'($urandom), 1'b1);
      give_fine(id_a, 16'($urandom), 1'b1);
      jump_afe(model_end[id_a] + 32'(3000 + $urandom % 100));
      step(4);
      check_gap(1'b1, "frame passed the ADC");
      finish_frame(id_a);
      step(40);
      check_idle_queues("good frame");
    end
    base = afe_next + 32'd20000;

    $display("[%0d] noisy headers", cyc);
    ok_count   = 0;
    fail_count = 0;
    for (int n = 0; n < 20; n++) begin
      automatic
      logic [63:0]
      h = make_header(
          4'd1, 4'($urandom % 11), 2'($urandom), 11'(1 + $urandom % 2000)
      );
      candidate(base, 1'b1, id_a);
      step(3);
      send_header(h, id_a, 22, 1'b1, decided);
      step(10);
      if (model_status[id_a] == ST_OK) begin
        ok_count++;
        finish_frame(id_a);
      end else begin
        fail_count++;
      end
      step(40);
      check_idle_queues("noisy header");
      base = model_end[id_a] + 32'd20000;
    end
    $display("[%0d]   %0d decoded, %0d failed", cyc, ok_count, fail_count);

    $display("[%0d] CRC and field errors", cyc);
    for (int n = 0; n < 5; n++) begin
      logic [63:0] h;
      case (n)
        0: begin
          h = make_header(4'd1, 4'd4, 2'd0, 11'd10);
          h[3] = ~h[3];
        end
        1: h = make_header(4'd2, 4'd4, 2'd0, 11'd10);
        2: h = make_header(4'd1, 4'd11, 2'd0, 11'd10);
        3: h = make_header(4'd1, 4'd4, 2'd0, 11'd0);
        default: h = make_header(4'd1, 4'd4, 2'd0, 11'd2001);
      endcase
      candidate(base, 1'b1, id_a);
      step(3);
      send_header(h, id_a, 0, 1'b1, decided);
      if (model_status[id_a] != (n == 0 ? ST_CRC : ST_FIELD)) begin
        $error("reference status %h for error case %0d", model_status[id_a], n);
        errors++;
      end
      step(50);
      check_idle_queues("header error");
      base = base + 32'd20000;
    end

    $display("[%0d] header LLRs with no frame waiting are ignored", cyc);
    send_header(make_header(4'd1, 4'd1, 2'd0, 11'd3), 2'd0, 0, 1'b0, decided);
    step(20);
    check_idle_queues("stray header");

    $display("[%0d] candidates inside and beyond the span", cyc);
    candidate(base, 1'b1, id_a);
    step(2);
    candidate(base + 4287, 1'b0, id_b);
    step(2);
    candidate(base + 4288, 1'b1, id_b);
    step(2);
    candidate_dropped(base + 9000);
    step(4);
    send_header(make_header(4'd1, 4'd2, 2'd0, 11'd5), id_a, 0, 1'b1, decided);
    step(10);
    finish_frame(id_a);
    send_header(make_header(4'd1, 4'd2, 2'd0, 11'd7), id_b, 0, 1'b1, decided);
    step(10);
    candidate(model_end[id_b] - 1, 1'b0, id_c);
    step(2);
    candidate(model_end[id_b], 1'b1, id_c);
    step(4);
    finish_frame(id_b);
    step(40);
    do_flush('{id_c});
    step(6);
    check_idle_queues("span");
    base = base + 32'd100000;

    $display("[%0d] two frames in flight, fine offsets by frame", cyc);
    good_frame(base, 40, id_a);
    candidate(model_end[id_a] + 5000, 1'b1, id_b);
    step(3);
    give_fine(id_b, 16'h5678, 1'b1);
    give_fine(id_a, 16'h1234, 1'b1);
    give_fine(id_a, 16'h4321, 1'b1);
    give_fine(id_b + 2'd1, 16'hDEAD, 1'b0);
    finish_frame(id_a);
    step(5);
    // A fine offset in the end hold still replaces the last one
    give_fine(id_a, 16'h2468, 1'b1);
    exp_report[$].fine = 16'h2468;
    exp_report[$].rate = rate_of(16'h2468);
    step(40);
    send_header(make_header(4'd1, 4'd6, 2'd0, 11'd9), id_b, 0, 1'b1, decided);
    step(10);
    finish_frame(id_b);
    step(40);
    check_idle_queues("two frames");
    base = base + 32'd100000;

    $display("[%0d] second header while the first frame is in its data phase", cyc);
    good_frame(base, 40, id_a);
    candidate(model_end[id_a] + 5000, 1'b1, id_b);
    step(3);
    dm_group(id_a, 4, 1'b1, `PVL_TYPE_DATA);
    send_header(make_header(4'd1, 4'd3, 2'd2, 11'd6), id_b, 0, 1'b1, decided);
    step(10);
    finish_frame(id_a);
    step(40);
    finish_frame(id_b);
    step(40);
    check_idle_queues("header behind a frame in its data phase");
    base = base + 32'd100000;

    $display("[%0d] a younger frame that fails reports after the older frame", cyc);
    good_frame(base, 40, id_a);
    candidate(model_end[id_a] + 5000, 1'b1, id_b);
    step(3);
    begin
      logic [63:0] h;
      h = make_header(4'd1, 4'd3, 2'd2, 11'd6);
      h[0] = ~h[0];
      send_header(h, id_b, 0, 1'b1, decided);
    end
    void'(exp_report.pop_back());
    step(80);
    finish_frame(id_a);
    expect_report(id_b, exp_report[$].cycle + 1);
    step(40);
    check_idle_queues("younger frame reports after the older one");
    base = base + 32'd100000;

    $display("[%0d] header LLRs in the data phase with no frame waiting are ignored", cyc);
    good_frame(base, 20, id_a);
    dm_group(id_a, 2, 1'b1, `PVL_TYPE_DATA);
    send_header(make_header(4'd1, 4'd5, 2'd1, 11'd8), id_a, 0, 1'b0, decided);
    step(10);
    finish_frame(id_a);
    step(40);
    check_idle_queues("header in the data phase");
    base = base + 32'd100000;

    $display("[%0d] LLR drop in the data phase and in the end hold", cyc);
    good_frame(base, 100, id_a);
    dm_group(id_a, 3, 1'b1, `PVL_TYPE_DATA);
    give_fine(id_a, 16'h0042, 1'b1);
    drop(id_a, 1'b1);
    // A dropped record is no longer open
    give_fine(id_a, 16'hBEEF, 1'b0);
    step(3);
    candidate(base + 6000, 1'b1, id_b);
    step(4);
    send_header(make_header(4'd1, 4'd6, 2'd0, 11'd2), id_b, 0, 1'b1, decided);
    step(10);
    fork
      finish_frame(id_b);
      begin
        step(12);
        exp_report.delete();
        drop(id_b, 1'b1);
      end
    join
    step(50);
    drop(0, 1'b0);
    step(10);
    // A drop never ends a frame that still waits for its header
    candidate(base + 40000, 1'b1, id_c);
    step(3);
    drop(0, 1'b0);
    step(5);
    send_header(make_header(4'd1, 4'd6, 2'd0, 11'd2), id_c, 0, 1'b1, decided);
    step(10);
    finish_frame(id_c);
    step(40);
    check_idle_queues("drop");
    base = base + 32'd100000;

    $display("[%0d] flush in each frame phase", cyc);
    for (int phase = 0; phase < 7; phase++) begin
      case (phase)
        0: begin
          // Candidate still being checked
          @(negedge clk);
          cand_valid = 1'b1;
          cand_boundary = base;
          @(negedge clk);
          cand_valid = 1'b0;
          do_flush('{});
        end
        1: begin
          candidate(base, 1'b1, id_a);
          step(5);
          do_flush('{id_a});
        end
        2: begin
          candidate(base, 1'b1, id_a);
          step(3);
          fork
            begin
              send_header(make_header(4'd1, 4'd1, 2'd0, 11'd4), id_a, 0, 1'b0, decided);
            end
            begin
              step(100);
              do_flush('{id_a});
            end
          join
        end
        3: begin
          candidate(base, 1'b1, id_a);
          step(3);
          send_header(make_header(4'd1, 4'd1, 2'd0, 11'd4), id_a, 0, 1'b1, decided);
          exp_header.delete();
          exp_end.delete();
          model_header[id_a] = 64'd0;
          model_status[id_a] = 16'd0;
          do_flush('{id_a});
        end
        4: begin
          good_frame(base, 30, id_a);
          dm_group(id_a, 5, 1'b1, `PVL_TYPE_DATA);
          do_flush('{id_a});
        end
        5: begin
          good_frame(base, 30, id_a);
          finish_frame(id_a);
          exp_report.delete();
          step(5);
          do_flush('{id_a});
        end
        default: begin
          good_frame(base, 30, id_a);
          candidate(model_end[id_a] + 7000, 1'b1, id_b);
          step(4);
          do_flush('{id_a, id_b});
        end
      endcase
      step(10);
      check_idle_queues($sformatf("flush phase %0d", phase));
      // The next frame decodes from clean sums
      good_frame(base + 50000, 3, id_a);
      finish_frame(id_a);
      step(40);
      check_idle_queues("frame after flush");
      base = base + 32'd100000;
    end

    $display("[%0d] header deadline with no header", cyc);
    // Move the AFE beyond the span of every earlier frame
    jump_afe(base + 32'd200000);
    deadline_base(300, base);
    candidate(base, 1'b1, id_a);
    step(5);
    check_gap(1'b0, "record waiting for its header");
    wait_watch(base + HDR_DEADLINE);
    expect_timeout(id_a, watch_cycle);
    step(2);
    check_gap(1'b0, "timeout pipeline");
    step(4);
    check_gap(1'b1, "header timed out");
    step(40);
    check_idle_queues("deadline");

    $display("[%0d] header decided in the clock of its deadline", cyc);
    for (int late = 0; late < 2; late++) begin
      automatic logic [63:0] h = make_header(4'd1, 4'd2, 2'd0, 11'd3);
      automatic longint deadline_cycle;
      deadline_base(1000, base);
      candidate(base, 1'b1, id_a);
      wait_watch(base + HDR_DEADLINE - 600);
      deadline_cycle = watch_cycle + 600;
      if (late == 0) begin
        header_t e;
        end_t f;
        e.cycle = deadline_cycle + 2;
        e.ok = 1'b1;
        e.bits = h;
        exp_header.push_back(e);
        f.cycle = deadline_cycle + 5;
        f.index = model_seq_end_index(model_boundary[id_a], h);
        exp_end.push_back(f);
        model_header[id_a] = h;
        model_status[id_a] = ST_OK;
        model_end[id_a] = f.index;
        send_header_at(h, deadline_cycle - 1 - 64 * COPIES, 64 * COPIES);
        step(10);
        finish_frame(id_a);
      end else begin
        expect_timeout(id_a, deadline_cycle);
        send_header_at(h, deadline_cycle - 64 * COPIES, 64 * COPIES);
      end
      step(50);
      check_idle_queues($sformatf("decision at the deadline, late %0d", late));
    end

    $display("[%0d] timeout in the middle of a header, next header from clean sums", cyc);
    deadline_base(400, base);
    candidate(base, 1'b1, id_a);
    wait_watch(base + HDR_DEADLINE - 200);
    expect_timeout(id_a, watch_cycle + 200);
    send_header_at(make_header(4'd1, 4'd9, 2'd0, 11'd4), watch_cycle + 100, 64 * COPIES - 5);
    step(60);
    check_idle_queues("timeout in a header");
    good_frame(afe_next + 32'd1000, 5, id_a);
    finish_frame(id_a);
    step(40);
    check_idle_queues("frame after a timeout");

    $display("[%0d] oldest record times out, the next one takes its header", cyc);
    deadline_base(500, base);
    candidate(base, 1'b1, id_a);
    step(2);
    candidate(base + 4288, 1'b1, id_b);
    wait_watch(base + HDR_DEADLINE);
    expect_timeout(id_a, watch_cycle);
    step(50);
    send_header(make_header(4'd1, 4'd7, 2'd1, 11'd6), id_b, 0, 1'b1, decided);
    step(10);
    finish_frame(id_b);
    step(40);
    check_idle_queues("second record after a timeout");

    $display("[%0d] the deadline counts samples, not clocks", cyc);
    deadline_base(100, base);
    candidate(base, 1'b1, id_a);
    @(negedge clk);
    afe_stall = 1'b1;
    step(3000);
    check_gap(1'b0, "ADC stalled");
    watch_index = base + HDR_DEADLINE;
    watch_cycle = -1;
    afe_stall = 1'b0;
    while (watch_cycle < 0) step();
    expect_timeout(id_a, watch_cycle);
    step(60);
    check_idle_queues("stall");

    $display("[%0d] commit drain behind a record that times out", cyc);
    deadline_base(400, base);
    candidate(base, 1'b1, id_a);
    step(5);
    @(negedge clk);
    cfg_epoch = ~cfg_epoch;
    step(3);
    lin_epoch = cfg_epoch;
    wait_watch(base + HDR_DEADLINE);
    expect_timeout(id_a, watch_cycle);
    exp_drained.push_back(watch_cycle + 2 + HOLD_DELAY + 1);
    step(60);
    check_idle_queues("drain behind a timeout");

    $display("[%0d] third candidate while two frames are in flight", cyc);
    base = afe_next + 32'd20000;
    good_frame(base, 30, id_a);
    candidate(model_end[id_a], 1'b1, id_b);
    step(3);
    candidate(model_end[id_a] + 4287, 1'b0, id_c);
    step(3);
    candidate_dropped(model_end[id_a] + 4288);
    step(1);
    candidate_dropped(model_end[id_a] + 50000);
    step(2);
    rx_enable = 1'b0;
    candidate(model_end[id_a] + 60000, 1'b0, id_c);
    step(3);
    rx_enable = 1'b1;
    finish_frame(id_a);
    step(40);
    send_header(make_header(4'd1, 4'd2, 2'd0, 11'd4), id_b, 0, 1'b1, decided);
    step(10);
    candidate(model_end[id_b] + 100, 1'b1, id_c);
    step(3);
    finish_frame(id_b);
    step(40);
    do_flush('{id_c});
    step(6);
    check_idle_queues("third candidate");

    $display("[%0d] gap_open timing", cyc);
    begin
      logic [31:0] target;
      logic [31:0] boundary;
      target   = afe_next + 32'd2000;
      boundary = target - (4352 + 1088 * 2 - 64);
      @(negedge clk);
      det_busy = 1'b1;
      step(2);
      check_gap(1'b0, "det_busy");
      det_busy = 1'b0;
      step(2);
      check_gap(1'b1, "det idle");
      candidate(boundary, 1'b1, id_a);
      check_gap(1'b0, "candidate being checked");
      step(3);
      check_gap(1'b0, "frame in flight");
      watch_index = target;
      watch_cycle = -1;
      send_header(make_header(4'd1, 4'd3, 2'd0, 11'd2), id_a, 0, 1'b1, decided);
      if (model_end[id_a] != target) begin
        $error("gap test end index %h, expected %h", model_end[id_a], target);
        errors++;
      end
      while (watch_cycle < 0 || cyc < watch_cycle + 2) begin
        check_gap(1'b0, "before the frame end passed");
        step();
      end
      step();
      if (cyc != watch_cycle + 3) $error("gap step misaligned");
      check_gap(1'b1, "frame end passed");
      @(negedge clk);
      rx_enable = 1'b0;
      det_busy  = 1'b1;
      step(2);
      check_gap(1'b1, "receiver disabled");
      rx_enable = 1'b1;
      det_busy  = 1'b0;
      finish_frame(id_a);
      step(40);
      check_idle_queues("gap");
    end

    $display("[%0d] commit drain behind a frame", cyc);
    base = afe_next + 32'd100000;
    good_frame(base, 12, id_a);
    @(negedge clk);
    cfg_epoch = ~cfg_epoch;
    llr_idle  = 1'b0;
    step(10);
    @(negedge clk);
    lin_epoch = cfg_epoch;
    candidate(model_end[id_a] + 6000, 1'b1, id_b);
    step(20);
    finish_frame(id_a);
    step(60);
    @(negedge clk);
    llr_idle = 1'b1;
    exp_drained.push_back(cyc + 1);
    step(5);
    do_flush('{id_b});
    step(5);
    check_idle_queues("drain behind frame");

    $display("[%0d] commit drained by a flush", cyc);
    good_frame(base + 30000, 12, id_a);
    @(negedge clk);
    cfg_epoch = ~cfg_epoch;
    step(5);
    exp_drained.push_back(cyc + 2);
    do_flush('{id_a});
    step(5);
    lin_epoch = cfg_epoch;
    do_flush('{});
    cfg_epoch = ~cfg_epoch;
    exp_drained.push_back(cyc + 1);
    step(10);
    lin_epoch = cfg_epoch;
    check_idle_queues("drain by flush");

    $display("[%0d] commit taken two clocks after a flush drains in full", cyc);
    do_flush('{});
    step(1);
    @(negedge clk);
    cfg_epoch = ~cfg_epoch;
    step(10);
    @(negedge clk);
    lin_epoch = cfg_epoch;
    exp_drained.push_back(cyc + 1);
    step(5);
    check_idle_queues("drain after a flush");

    $display("[%0d] reset in mid-traffic", cyc);
    good_frame(afe_next + 32'd50000, 20, id_a);
    dm_group(id_a, 2, 1'b1, `PVL_TYPE_DATA);
    apply_reset();
    if (fr_valid || frame_start || hdr_done || seq_busy || commit_drained) begin
      $error("outputs not idle after reset");
      errors++;
    end
    candidate(afe_next + 32'd60000, 1'b1, id_a);
    step(3);
    send_header(make_header(4'd1, 4'd8, 2'd1, 11'd1), id_a, 0, 1'b1, decided);
    step(10);
    finish_frame(id_a);
    step(40);
    check_idle_queues("after reset");

    $display("[%0d] commit in the first clock after a reset while disabled", cyc);
    rx_enable = 1'b0;
    apply_reset();
    cfg_epoch = ~cfg_epoch;
    step(10);
    @(negedge clk);
    lin_epoch = cfg_epoch;
    step(40);
    check_idle_queues("commit after reset");

    step(20);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d mismatches", errors);
    $finish;
  end

endmodule
