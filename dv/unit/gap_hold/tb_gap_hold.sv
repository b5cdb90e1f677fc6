// Gap hold unit testbench
`timescale 1ns / 1ps
`include "pvl_defs.vh"

module tb_gap_hold;

  localparam INDEX_W = `PVL_INDEX_W;
  localparam WATCHDOG_CLOCKS = 2000000;
  localparam FRAMES = 2000;

  `include "../shared/tb_random.svh"

  reg                clk = 1'b0;
  reg                rst_n = 1'b0;
  reg                flush = 1'b0;
  reg                rx_enable = 1'b1;
  reg                sco_enable = 1'b0;
  reg                frame_end = 1'b0;
  reg  [INDEX_W-1:0] frame_end_index = '0;
  reg  [INDEX_W-1:0] frame_boundary = '0;
  reg                afe_valid = 1'b0;
  reg  [INDEX_W-1:0] afe_index = '0;
  reg                s_gap_open = 1'b0;
  wire               gap_open;

  always #1 clk = ~clk;

  pvl_gap_hold dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .rx_enable      (rx_enable),
      .sco_enable     (sco_enable),
      .frame_end      (frame_end),
      .frame_end_index(frame_end_index),
      .frame_boundary (frame_boundary),
      .afe_valid      (afe_valid),
      .afe_index      (afe_index),
      .s_gap_open     (s_gap_open),
      .gap_open       (gap_open)
  );

  tb_random               random;
  int                     cycle = 0;
  int                     errors = 0;
  int                     checked = 0;
  int                     held = 0;
  int                     releases = 0;

  // Reference state (datapath specification, Gap and commit drain)
  logic                   model_hold = 1'b0;
  logic                   model_armed = 1'b0;
  logic                   model_frame_sco = 1'b0;
  logic     [INDEX_W-1:0] model_limit = '0;
  int                     compare_from = 0;
  int                     release_at = -1;

  // Stimulus state
  logic     [INDEX_W-1:0] next_index = '0;
  int                     valid_percent = 100;
  logic                   gap_want = 1'b0;
  logic                   sco_want = 1'b0;
  logic                   sco_locked = 1'b0;

  // Widen a frame's end by its drift bound
  function automatic logic [INDEX_W-1:0] widened_end(input logic [INDEX_W-1:0] end_index,
                                                     input logic [INDEX_W-1:0] boundary);
    logic [INDEX_W-1:0] span;
    span = end_index - boundary;
    return end_index + (span >> 13) + 32'd16;
  endfunction

  // Test an index at or beyond a bound (signed 32-bit difference)
  function automatic bit at_or_beyond(input logic [INDEX_W-1:0] index,
                                      input logic [INDEX_W-1:0] bound);
    logic [INDEX_W-1:0] difference;
    difference = index - bound;
    return !difference[INDEX_W-1];
  endfunction

  // Step the reference by one clock
  always @(posedge clk) begin : reference
    logic next_hold;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: no finish after %0d clocks", cycle);
    next_hold = model_hold;
    if (!rst_n) begin
      next_hold       = 1'b0;
      model_armed     = 1'b0;
      release_at      = -1;
      model_frame_sco = 1'b0;
    end else begin
      if (flush || !rx_enable) begin
        next_hold   = 1'b0;
        model_armed = 1'b0;
        release_at  = -1;
      end else if (frame_end) begin
        next_hold    = model_frame_sco;
        model_armed  = 1'b1;
        model_limit  = widened_end(frame_end_index, frame_boundary);
        compare_from = cycle + 3;
        release_at   = -1;
      end else begin
        if (release_at == cycle + 1) begin
          next_hold  = 1'b0;
          release_at = -1;
        end
        if (model_armed && cycle >= compare_from && afe_valid && at_or_beyond(
                afe_index, model_limit
            )) begin
          model_armed = 1'b0;
          release_at  = cycle + 2;
        end
      end
      if (!s_gap_open) model_frame_sco = sco_enable;
    end
    model_hold <= next_hold;
  end

  // Compare the gap with the reference
  always @(negedge clk) begin
    if (rst_n) begin
      if (gap_open !== (s_gap_open && !model_hold)) begin
        if (errors < 20)
          $error(
              "cycle %0d: gap_open %b, expected %b (s_gap_open %b, hold %b)",
              cycle,
              gap_open,
              s_gap_open && !model_hold,
              s_gap_open,
              model_hold
          );
        errors++;
      end
      checked++;
      if (model_hold && s_gap_open) held++;
      if (model_hold && s_gap_open && release_at == cycle + 1) releases++;
    end
  end

  // Drive one clock of samples and levels
  // SCO_EN changes only where the sequencer's gap was open in the clock before,
  // as for a commit, and never in the first shut clock of a frame.
  task automatic run_clocks(input int count);
    repeat (count) begin
      afe_valid = random.range(99) < valid_percent;
      afe_index = afe_valid ? next_index : random.next();
      if (!sco_locked) sco_enable = sco_want;
      s_gap_open = gap_want;
      @(posedge clk);
      #0.5;
      if (afe_valid) next_index = next_index + 1;
      sco_locked = !s_gap_open && rx_enable && !flush;
      flush = 1'b0;
      frame_end = 1'b0;
      frame_end_index = random.next();
      frame_boundary = random.next();
    end
  endtask

  // End a frame of N data symbols whose last body ends at end_index
  task automatic end_frame(input logic [INDEX_W-1:0] end_index, input int symbols);
    frame_end = 1'b1;
    frame_end_index = end_index;
    frame_boundary = end_index - (32'd4288 + 32'd1088 * symbols);
    run_clocks(1);
  endtask

  // Hold one frame with every sample valid and report the release clock
  task automatic directed_frame(input string name, input logic [INDEX_W-1:0] boundary,
                                input int symbols, input logic [INDEX_W-1:0] expected_limit);
    logic [INDEX_W-1:0] end_index;
    int end_clock;
    int open_clock;
    int sample_clock;
    end_index = boundary + 32'd4288 + 32'd1088 * symbols;
    valid_percent = 100;
    gap_want = 1'b1;
    sco_want = 1'b1;
    run_clocks(2);
    gap_want   = 1'b0;
    next_index = end_index - 32'd40;
    run_clocks(30);
    gap_want = 1'b1;
    run_clocks(1);
    end_frame(end_index, symbols);
    end_clock = cycle - 1;
    if (model_limit !== expected_limit) begin
      $error("%s: reference E_hold %h, specification gives %h", name, model_limit, expected_limit);
      errors++;
    end
    open_clock   = -1;
    sample_clock = -1;
    for (int k = 0; k < 400 && open_clock < 0; k++) begin
      if (next_index == expected_limit && sample_clock < 0) sample_clock = cycle;
      run_clocks(1);
      if (gap_open) open_clock = cycle;
    end
    $display(
        "tb_gap_hold: %s: E %h, E_hold %h, frame_end in clock %0d, sample at E_hold in clock %0d, gap open in clock %0d",
        name, end_index, expected_limit, end_clock, sample_clock, open_clock);
    if (sample_clock < 0 || open_clock != sample_clock + 2) begin
      $error("%s: gap opened in clock %0d, expected two clocks after the sample at E_hold (%0d)",
             name, open_clock, sample_clock);
      errors++;
    end
    gap_want = 1'b0;
    run_clocks(20);
  endtask

  // Release a hold at once by flush or a low rx_enable
  task automatic directed_release(input string name, input bit by_flush);
    logic [INDEX_W-1:0] end_index;
    end_index = next_index + 32'd100;
    sco_want  = 1'b1;
    gap_want  = 1'b1;
    end_frame(end_index, 1000);
    run_clocks(10);
    if (gap_open !== 1'b0) begin
      $error("%s: gap open while the frame's end is ahead", name);
      errors++;
    end
    if (by_flush) flush = 1'b1;
    else rx_enable = 1'b0;
    run_clocks(1);
    rx_enable = 1'b1;
    if (gap_open !== 1'b1) begin
      $error("%s: gap still shut in the clock after the release", name);
      errors++;
    end
    $display("tb_gap_hold: %s: gap open in clock %0d", name, cycle);
    gap_want = 1'b0;
    run_clocks(20);
  endtask

  // Random frames around the sample stream
  task automatic random_frames(input int count);
    int symbols;
    int ahead;
    for (int f = 0; f < count; f++) begin
      valid_percent = random.range(100, 40);
      if (random.range(9) == 0) next_index = random.next();
      else if (random.range(4) == 0)
        next_index = {next_index[INDEX_W-1:16] + 16'd1, 16'd0} - random.range(600);
      gap_want = 1'b0;
      run_clocks(random.range(60, 2));
      case (random.range(
          3
      ))
        0: symbols = 0;
        1: symbols = 2000;
        default: symbols = random.range(2000);
      endcase
      ahead = int'(random.range(700)) - 400;
      // Open the gap a clock before frame_end after a failed header
      // A commit taken in that clock changes SCO_EN in the clock of frame_end,
      // and the hold must still take the ending frame's own.
      if (random.range(2) == 0) begin
        gap_want = 1'b1;
        if (random.range(1) == 0) sco_want = !sco_want;
        run_clocks(1);
      end
      end_frame(next_index + ahead, symbols);
      run_clocks(random.range(40));
      gap_want = 1'b1;
      if (random.range(3) == 0) sco_want = random.range(1);
      case (random.range(
          11
      ))
        0: flush = 1'b1;
        1: begin
          run_clocks(random.range(100));
          rx_enable = 1'b0;
          run_clocks(random.range(5, 1));
          rx_enable = 1'b1;
        end
        2: begin
          run_clocks(random.range(100));
          rst_n = 1'b0;
          run_clocks(random.range(4, 1));
          rst_n = 1'b1;
        end
        default: ;
      endcase
      run_clocks(random.range(420));
      if (random.range(3) == 0) sco_want = random.range(1);
    end
  endtask

  initial begin
    random = new(tb_seed());
    $display("tb_gap_hold: seed %0d", tb_seed());
    repeat (4) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    run_clocks(10);

    // E_hold = E + ((E - B) >> 13) + 16 from the specification, worked by hand
    directed_frame("longest frame", 32'd1000, 2000, 32'd2181570);
    directed_frame("failed header across the index wrap", 32'hFFFF_EF38, 0, 32'h0000_0008);
    directed_frame("1000 symbols across a half carry", 32'h0001_FF70 - 32'd1092288, 1000,
                   32'h0002_0005);
    directed_release("flush", 1'b1);
    directed_release("rx_enable low", 1'b0);

    // Nothing is held with SCO_EN clear
    $display("tb_gap_hold: SCO_EN clear");
    sco_want = 1'b0;
    gap_want = 1'b1;
    run_clocks(4);
    gap_want = 1'b0;
    run_clocks(10);
    end_frame(next_index + 32'd200, 2000);
    gap_want = 1'b1;
    run_clocks(300);

    $display("tb_gap_hold: %0d random frames", FRAMES);
    random_frames(FRAMES);
    gap_want = 1'b1;
    run_clocks(600);

    $display(
        "tb_gap_hold: %0d clocks checked, %0d held open gaps, %0d releases at the widened end, %0d errors",
        checked, held, releases, errors);
    if (errors == 0 && held > 60000 && releases > 250) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
