// Detection unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_detect #(
    parameter ACO_BUILD = 0
);

  localparam int LAT_DECIDE = 30;
  localparam int LAT_FALSE = 18;
  localparam int MAX_SAMPLES = 220000;
  localparam longint TIMEBASE_START = 64'h0000_00FF_FFFF_0000;
  localparam int TIMEBASE_STEP = 3;

  // Clock and DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                  rst_n;
  logic                  flush;
  logic                  rx_enable;
  logic [`PVL_CFG_W-1:0] cfg_new;
  logic [`PVL_CFG_W-1:0] cfg_old;
  logic                  cfg_epoch;
  logic                  s_valid;
  logic [           7:0] s_sample;
  logic [          31:0] s_index;
  logic                  s_epoch;
  logic [          31:0] gain_settled_index;
  logic [          63:0] timebase;
  logic                  det_busy;
  logic                  cand_valid;
  logic [          31:0] cand_boundary;
  logic [          63:0] cand_timestamp;
  logic                  ev_false_alarm;
  logic                  ev_reject;

  pvl_detect #(
      .ACO_BUILD(ACO_BUILD)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .rx_enable         (rx_enable),
      .cfg_new           (cfg_new),
      .cfg_old           (cfg_old),
      .cfg_epoch         (cfg_epoch),
      .s_valid           (s_valid),
      .s_sample          (s_sample),
      .s_index           (s_index),
      .s_epoch           (s_epoch),
      .gain_settled_index(gain_settled_index),
      .timebase          (timebase),
      .det_busy          (det_busy),
      .cand_valid        (cand_valid),
      .cand_boundary     (cand_boundary),
      .cand_timestamp    (cand_timestamp),
      .ev_false_alarm    (ev_false_alarm),
      .ev_reject         (ev_reject)
  );

  // Vectors
  int stream[MAX_SAMPLES];
  int total;
  longint index_base;
  int event_at[$];
  int event_kind[$];
  longint event_value[$];
  int expect_kind[$];
  int expect_at[$];
  longint expect_boundary[$];
  int errors;
  int matched;
  int cycle;
  int sample_clock[MAX_SAMPLES];
  longint timebase_at[int];

  string case_prefix;
  int xcorr_level;

  function automatic string case_path(string name);
    int fd;
    string path;
    name = {case_prefix, name};
    path = {"dv/tests/cases/", name};
    fd   = $fopen(path, "r");
    if (fd == 0) path = {"../../../dv/tests/cases/", name};
    else $fclose(fd);
    return path;
  endfunction

  task automatic read_vectors();
    int fd;
    string line;
    int word;
    int a;
    int b;
    longint c;
    fd = $fopen(case_path("_stream.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open detect_stream.txt");
    total = 0;
    while (!$feof(
        fd
    )) begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() > 1 && line[0] != "#" && $sscanf(line, "%h", word) == 1) begin
        stream[total] = word;
        total++;
      end
    end
    $fclose(fd);
    fd = $fopen(case_path("_events.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open detect_events.txt");
    void'($fgets(line, fd));
    void'($fgets(line, fd));
    void'($fgets(line, fd));
    void'($sscanf(line, "%d %d %d", index_base, xcorr_level, b));
    while (!$feof(
        fd
    )) begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() > 1 && $sscanf(line, "%d %d %d", a, b, c) == 3) begin
        event_at.push_back(a);
        event_kind.push_back(b);
        event_value.push_back(c);
      end
    end
    $fclose(fd);
    fd = $fopen(case_path("_expected.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open detect_expected.txt");
    while (!$feof(
        fd
    )) begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() > 1 && line[0] != "#" && $sscanf(line, "%d %d %d", a, b, c) == 3) begin
        expect_kind.push_back(a);
        expect_at.push_back(b);
        expect_boundary.push_back(c);
      end
    end
    $fclose(fd);
    $display("%0d samples, %0d configuration events, %0d expected outcomes", total,
             event_at.size(), expect_kind.size());
  endtask

  // Compare one outcome
  task automatic check_outcome(int kind, longint boundary, longint stamp);
    int at;
    int latency;
    longint boundary_sample;
    longint stamp_expected;
    if (expect_kind.size() == 0) begin
      $error("[%0d] unexpected outcome %0d", cycle, kind);
      errors++;
      return;
    end
    at = expect_at[0];
    latency = (kind == 3) ? LAT_FALSE : LAT_DECIDE;
    if (kind != expect_kind[0] || cycle != sample_clock[at] + latency ||
        (kind != 3 && boundary != expect_boundary[0])) begin
      $error(
          "[%0d] outcome %0d boundary %0d after sample clock %0d, expected %0d boundary %0d at sample %0d (clock %0d)",
          cycle, kind, boundary, cycle - latency, expect_kind[0], expect_boundary[0], at,
          sample_clock[at] + latency);
      errors++;
    end else if (kind == 1) begin
      boundary_sample = (boundary - index_base) & 64'hFFFF_FFFF;
      stamp_expected  = timebase_at[sample_clock[boundary_sample]-`PVL_LAT_DET];
      if (stamp !== stamp_expected) begin
        $error("[%0d] timestamp %h, expected %h", cycle, stamp, stamp_expected);
        errors++;
      end else begin
        matched++;
        $display("[%0d] candidate at boundary %0d, timestamp %h", cycle, boundary, stamp);
      end
    end else begin
      matched++;
      $display("[%0d] %s as expected", cycle, kind == 2 ? "reject" : "false alarm");
    end
    void'(expect_kind.pop_front());
    void'(expect_at.pop_front());
    void'(expect_boundary.pop_front());
  endtask

  // Drive one sample a clock
  int next_sample;
  bit cycle_started;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    timebase <= TIMEBASE_START + TIMEBASE_STEP * (cycle + 1);
    timebase_at[cycle+1] = TIMEBASE_START + TIMEBASE_STEP * (cycle + 1);
    if (cycle_started && next_sample < total) begin
      int word;
      word = stream[next_sample];
      s_valid  <= 1'b1;
      s_sample <= word[7:0];
      s_epoch  <= word[8];
      rx_enable <= word[9];
      flush    <= word[10];
      rst_n    <= !word[11];
      s_index  <= 32'(index_base + next_sample);
      sample_clock[next_sample] = cycle + 1;
      while (event_at.size() > 0 && event_at[0] == next_sample) begin
        if (event_kind[0] == 1) begin
          cfg_new[`PVL_CFG_DET_THRESH]  <= event_value[0][15:0];
          cfg_new[`PVL_CFG_DET_RELEASE] <= event_value[0][31:16];
          cfg_old[`PVL_CFG_DET_THRESH]  <= event_value[0][15:0];
          cfg_old[`PVL_CFG_DET_RELEASE] <= event_value[0][31:16];
        end else if (event_kind[0] == 3) begin
          // Commit as the register file does, a few samples ahead of the tag
          cfg_old                       <= cfg_new;
          cfg_new[`PVL_CFG_DET_THRESH]  <= event_value[0][15:0];
          cfg_new[`PVL_CFG_DET_RELEASE] <= event_value[0][31:16];
          cfg_epoch                     <= !cfg_epoch;
          $display("[%0d] commit at sample %0d, thresholds %h", cycle, next_sample,
                   event_value[0][31:0]);
        end else begin
          gain_settled_index <= event_value[0][31:0];
        end
        void'(event_at.pop_front());
        void'(event_kind.pop_front());
        void'(event_value.pop_front());
      end
      if (next_sample % 20000 == 0) $display("[%0d] sample %0d", cycle, next_sample);
      next_sample <= next_sample + 1;
    end else begin
      s_valid <= 1'b0;
      flush   <= 1'b0;
    end
  end

  // Note the first reset clock
  // The outputs hold their start-up values until the first clock edge in
  // reset, so outcomes are collected only after that edge.
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Collect outcomes
  always @(posedge clk) begin
    if (reset_seen) begin
      if (cand_valid) check_outcome(1, cand_boundary, cand_timestamp);
      if (ev_reject) check_outcome(2, cand_boundary, 0);
      if (ev_false_alarm) check_outcome(3, 0, 0);
    end
  end

  initial begin
    rst_n              = 1'b0;
    flush              = 1'b0;
    rx_enable          = 1'b1;
    cfg_new            = '0;
    cfg_old            = '0;
    cfg_epoch          = 1'b0;
    s_valid            = 1'b0;
    s_sample           = '0;
    s_index            = '0;
    s_epoch            = 1'b0;
    gain_settled_index = '0;
    timebase           = TIMEBASE_START;
    errors             = 0;
    matched            = 0;
    cycle              = 0;
    next_sample        = 0;
    cycle_started      = 1'b0;
    if (!$value$plusargs("CASE=%s", case_prefix)) case_prefix = "detect";
    read_vectors();
    gain_settled_index = index_base[31:0];
    cfg_new[`PVL_CFG_DET_THRESH] = 16'h8000;
    cfg_new[`PVL_CFG_DET_RELEASE] = 16'h4000;
    cfg_new[`PVL_CFG_XCORR_THRESH] = xcorr_level[15:0];
    cfg_old = cfg_new;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    cycle_started <= 1'b1;
    wait (next_sample == total);
    repeat (100) @(posedge clk);
    if (expect_kind.size() != 0) begin
      $error("%0d expected outcomes never came", expect_kind.size());
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d outcomes matched", matched);
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(2 * (MAX_SAMPLES + 1000));
    $fatal(1, "watchdog expired");
  end

endmodule
