// Preamble detection and frame timing
`include "pvl_defs.vh"

module pvl_detect #(
    parameter ACO_BUILD = 0
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       rx_enable,
    input  wire [     `PVL_CFG_W-1:0] cfg_new,
    input  wire [     `PVL_CFG_W-1:0] cfg_old,
    input  wire                       cfg_epoch,
    input  wire                       s_valid,
    input  wire [                7:0] s_sample,
    input  wire [   `PVL_INDEX_W-1:0] s_index,
    input  wire                       s_epoch,
    input  wire [   `PVL_INDEX_W-1:0] gain_settled_index,
    input  wire [`PVL_TIMEBASE_W-1:0] timebase,
    output wire                       det_busy,
    output wire                       cand_valid,
    output wire [   `PVL_INDEX_W-1:0] cand_boundary,
    output wire [`PVL_TIMEBASE_W-1:0] cand_timestamp,
    output wire                       ev_false_alarm,
    output wire                       ev_reject
);

  localparam integer TB_W = 16;
  localparam integer MAG_W = 14;
  localparam integer SIDE_W = `PVL_INDEX_W + TB_W;
  localparam integer XCORR_ALIGN = 4;
  localparam integer TB_DEPTH = 512;
  localparam integer TB_ADDR_W = 9;
  localparam [TB_ADDR_W-1:0] TB_LAG = 9'd127;
  localparam integer SIDE_DEPTH = 128;
  localparam integer SIDE_ADDR_W = 7;
  localparam integer WINDOW_W = 12;
  localparam integer ENTRIES = 8;
  localparam integer ENTRY_W = 3;
  localparam integer POSITION_W = 3;
  localparam integer AGE_W = 11;
  localparam [WINDOW_W-1:0] WINDOW_LEN = 12'd3264;
  localparam [WINDOW_W-1:0] WINDOW_HOLD = 12'd1128;
  localparam [AGE_W-1:0] TABLE_AGE = 11'd1120;
  localparam [2:0] PEAK_SPACING = 3'd5;
  localparam [15:0] PAIR_LOW = 16'd1086;
  localparam [15:0] PAIR_HIGH = 16'd1090;
  localparam [15:0] BODY_OFFSET = 16'd127;
  localparam [15:0] PREAMBLE_OFFSET = 16'd1279;
  localparam [7:0] SAMPLE_MIN = 8'h80;
  localparam [7:0] SAMPLE_CLAMP = 8'h81;

  integer k;

  // Timebase at the ADC clock of each sample
  reg [TB_W-1:0] tb_delay_reg[0:`PVL_LAT_DET-1];

  always @(posedge clk) begin
    tb_delay_reg[0] <= timebase[TB_W-1:0];
    for (k = 1; k < `PVL_LAT_DET; k = k + 1) begin
      tb_delay_reg[k] <= tb_delay_reg[k-1];
    end
  end

  // Register and clamp the input
  reg                           in_valid_reg [0:2];
  reg signed [             7:0] in_sample_reg[0:2];
  reg        [`PVL_INDEX_W-1:0] in_index_reg [0:2];
  reg                           in_epoch_reg [0:2];
  reg        [        TB_W-1:0] in_tb_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (k = 0; k <= 2; k = k + 1) begin
        in_valid_reg[k] <= 1'b0;
      end
    end else begin
      in_valid_reg[0] <= s_valid;
      in_valid_reg[1] <= in_valid_reg[0];
      in_valid_reg[2] <= in_valid_reg[1];
    end
    in_sample_reg[0] <= (s_sample == SAMPLE_MIN) ? SAMPLE_CLAMP : s_sample;
    in_index_reg[0]  <= s_index;
    in_tb_reg        <= tb_delay_reg[`PVL_LAT_DET-1];
    for (k = 1; k <= 2; k = k + 1) begin
      in_sample_reg[k] <= in_sample_reg[k-1];
      in_index_reg[k]  <= in_index_reg[k-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k <= 2; k = k + 1) begin
        in_epoch_reg[k] <= 1'b0;
      end
    end else begin
      in_epoch_reg[0] <= s_epoch;
      for (k = 1; k <= 2; k = k + 1) begin
        in_epoch_reg[k] <= in_epoch_reg[k-1];
      end
    end
  end

  // Timebase of the sample 127 back
  // The line is deeper than its lag so that the RAM wrapper places it in a
  // macro. In flip-flops its hold repair does not fit the unit's layout.
  reg [TB_ADDR_W-1:0] tb_pointer_reg;
  wire [TB_W-1:0] tb_read;
  reg [TB_W-1:0] tb_start_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tb_pointer_reg <= {TB_ADDR_W{1'b0}};
    end else if (in_valid_reg[0]) begin
      tb_pointer_reg <= tb_pointer_reg + 9'd1;
    end
    tb_start_reg <= tb_read;
  end

  pvl_ram_stream #(
      .DEPTH(TB_DEPTH),
      .WIDTH(TB_W)
  ) u_tb_history (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(flush),
      .wr_en  (in_valid_reg[0]),
      .wr_addr(tb_pointer_reg),
      .wr_data(in_tb_reg),
      .rd_en  (in_valid_reg[0]),
      .rd_addr(tb_pointer_reg - TB_LAG),
      .rd_data(tb_read)
  );

  // Last epoch change on the stream
  reg                    epoch_known_reg;
  reg                    epoch_last_reg;
  reg                    epoch_seen_reg;
  reg [`PVL_INDEX_W-1:0] epoch_index_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      epoch_known_reg <= 1'b0;
      epoch_last_reg  <= 1'b0;
      epoch_seen_reg  <= 1'b0;
      epoch_index_reg <= {`PVL_INDEX_W{1'b0}};
    end else if (in_valid_reg[0]) begin
      epoch_known_reg <= 1'b1;
      epoch_last_reg  <= in_epoch_reg[0];
      if (epoch_known_reg && in_epoch_reg[0] != epoch_last_reg) begin
        epoch_seen_reg  <= 1'b1;
        epoch_index_reg <= in_index_reg[0];
      end
    end
  end

  // Autocorrelation trigger test
  wire auto_valid;
  wire auto_on;
  wire auto_off;

  pvl_detect_autocorr u_autocorr (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .cfg_new  (cfg_new),
      .cfg_old  (cfg_old),
      .cfg_epoch(cfg_epoch),
      .s_valid  (in_valid_reg[2]),
      .s_sample (in_sample_reg[2]),
      .s_epoch  (in_epoch_reg[2]),
      .m_valid  (auto_valid),
      .m_on     (auto_on),
      .m_off    (auto_off)
  );

  // Cross-correlation marks
  wire xcorr_valid;
  wire xcorr_mark;
  wire [MAG_W-1:0] xcorr_magnitude;

  pvl_detect_xcorr #(
      .ACO_BUILD(ACO_BUILD)
  ) u_xcorr (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cfg_new    (cfg_new),
      .cfg_old    (cfg_old),
      .cfg_epoch  (cfg_epoch),
      .s_valid    (in_valid_reg[2]),
      .s_sample   (in_sample_reg[2]),
      .s_epoch    (in_epoch_reg[2]),
      .m_valid    (xcorr_valid),
      .m_mark     (xcorr_mark),
      .m_magnitude(xcorr_magnitude)
  );

  // Align the marks with the trigger
  reg             align_mark_reg[1:XCORR_ALIGN];
  reg [MAG_W-1:0] align_mag_reg [1:XCORR_ALIGN];

  always @(posedge clk) begin
    align_mark_reg[1] <= xcorr_valid && xcorr_mark;
    align_mag_reg[1]  <= xcorr_magnitude;
    for (k = 2; k <= XCORR_ALIGN; k = k + 1) begin
      align_mark_reg[k] <= align_mark_reg[k-1];
      align_mag_reg[k]  <= align_mag_reg[k-1];
    end
  end

  // Sample index and window-start timebase of each sample, in a macro line
  // The line is read one clock before its sample reaches the window, which
  // is three clocks after the mark leaves the cross-correlation. It replaces
  // a pipeline of flip-flops whose hold repair did not fit the layout.
  reg  [SIDE_ADDR_W-1:0] side_write_pointer_reg;
  reg  [SIDE_ADDR_W-1:0] side_read_pointer_reg;
  reg  [            3:1] side_read_reg;
  wire [     SIDE_W-1:0] side_read;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      side_write_pointer_reg <= {SIDE_ADDR_W{1'b0}};
      side_read_pointer_reg  <= {SIDE_ADDR_W{1'b0}};
      side_read_reg          <= 3'd0;
    end else begin
      if (in_valid_reg[2]) begin
        side_write_pointer_reg <= side_write_pointer_reg + 7'd1;
      end
      if (side_read_reg[3]) begin
        side_read_pointer_reg <= side_read_pointer_reg + 7'd1;
      end
      side_read_reg <= {side_read_reg[2:1], xcorr_valid};
    end
  end

  pvl_ram_stream #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(SIDE_W)
  ) u_side_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(flush),
      .wr_en  (in_valid_reg[2]),
      .wr_addr(side_write_pointer_reg),
      .wr_data({in_index_reg[2], tb_start_reg}),
      .rd_en  (side_read_reg[3]),
      .rd_addr(side_read_pointer_reg),
      .rd_data(side_read)
  );

  // Trigger state and validation window
  reg trigger_reg;
  reg [WINDOW_W-1:0] window_reg;
  reg false_alarm_reg;
  reg accept_reg;
  reg decide_reg;
  wire extend;
  wire trigger_next = trigger_reg ? !auto_off : auto_on;
  wire rising = auto_valid && trigger_next && !trigger_reg && rx_enable;
  wire [WINDOW_W-1:0] window_step = (window_reg != {WINDOW_W{1'b0}}) ? window_reg - 12'd1 : window_reg;
  wire [WINDOW_W-1:0] window_count = !auto_valid ? window_reg : (rising ? WINDOW_LEN : window_step);
  wire [WINDOW_W-1:0] window_held = (extend && window_count < WINDOW_HOLD) ? WINDOW_HOLD : window_count;
  wire [WINDOW_W-1:0] window_next = decide_reg ? {WINDOW_W{1'b0}} : window_held;
  wire sample_open = rising || (window_reg > 12'd1);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      trigger_reg     <= 1'b0;
      window_reg      <= {WINDOW_W{1'b0}};
      false_alarm_reg <= 1'b0;
    end else begin
      if (auto_valid) begin
        trigger_reg <= trigger_next;
      end
      window_reg <= window_next;
      false_alarm_reg <= (window_reg != {WINDOW_W{1'b0}}) && (window_next == {WINDOW_W{1'b0}}) && !decide_reg;
    end
  end

  // Window of the last five samples, newest first
  reg              w_new_reg;
  reg              w_mark_reg[0:4];
  reg              w_open_reg[0:4];
  reg [ MAG_W-1:0] w_mag_reg [0:4];
  reg [SIDE_W-1:0] w_side_reg[0:4];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w_new_reg <= 1'b0;
      for (k = 0; k <= 4; k = k + 1) begin
        w_mark_reg[k] <= 1'b0;
        w_open_reg[k] <= 1'b0;
        w_mag_reg[k]  <= {MAG_W{1'b0}};
      end
    end else begin
      w_new_reg <= auto_valid;
      if (auto_valid) begin
        w_mark_reg[0] <= align_mark_reg[XCORR_ALIGN];
        w_open_reg[0] <= sample_open;
        w_mag_reg[0]  <= align_mag_reg[XCORR_ALIGN];
        for (k = 1; k <= 4; k = k + 1) begin
          w_mark_reg[k] <= w_mark_reg[k-1];
          w_open_reg[k] <= w_open_reg[k-1];
          w_mag_reg[k]  <= w_mag_reg[k-1];
        end
      end
    end
    if (auto_valid) begin
      w_side_reg[0] <= side_read;
      for (k = 1; k <= 4; k = k + 1) begin
        w_side_reg[k] <= w_side_reg[k-1];
      end
    end
  end

  // Form a peak at the middle sample
  reg [2:0] spacing_reg;
  wire form = w_new_reg && w_mark_reg[2] && (spacing_reg >= PEAK_SPACING);
  wire [2:0] spacing_step = (spacing_reg != 3'd7) ? spacing_reg + 3'd1 : spacing_reg;
  wire [2:0] spacing_next = !w_new_reg ? spacing_reg : (form ? 3'd1 : spacing_step);

  // Extend the window in the clock of the sample that forms a peak in it. The
  // peak is stored eight clocks later, and a window that ran out in between
  // would raise a false alarm and lose the pair.
  assign extend = auto_valid && w_mark_reg[1] && w_open_reg[1] && (spacing_next >= PEAK_SPACING);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      spacing_reg <= 3'd7;
    end else begin
      spacing_reg <= spacing_next;
    end
  end

  // Best position, earliest on a tie
  // The tree carries positions, and the sidebands wait in registers that load
  // only for a peak. Peaks form at least five clocks apart, so each of them
  // holds until its peak has been stored.
  reg  [           6:1] peak_valid_reg;
  reg                   peak_open_reg      [1:6];
  reg  [     MAG_W-1:0] first_mag_reg      [0:4];
  reg  [    SIDE_W-1:0] first_side_reg     [0:4];
  reg  [     MAG_W-1:0] second_mag_reg     [0:2];
  reg  [POSITION_W-1:0] second_position_reg[0:1];
  reg  [     MAG_W-1:0] third_mag_reg      [0:1];
  reg  [POSITION_W-1:0] third_position_reg;
  reg  [    SIDE_W-1:0] best_side_reg;
  reg  [    SIDE_W-1:0] third_side;
  wire                  kill = decide_reg;

  always @(*) begin
    case (third_position_reg)
      3'd1:    third_side = first_side_reg[1];
      3'd2:    third_side = first_side_reg[2];
      3'd3:    third_side = first_side_reg[3];
      default: third_side = first_side_reg[4];
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 1; k <= 6; k = k + 1) begin
        peak_open_reg[k] <= 1'b0;
      end
    end else begin
      peak_open_reg[1] <= w_open_reg[2];
      for (k = 2; k <= 6; k = k + 1) begin
        peak_open_reg[k] <= peak_open_reg[k-1];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k <= 4; k = k + 1) begin
        first_side_reg[k] <= {SIDE_W{1'b0}};
      end
    end else if (form) begin
      for (k = 0; k <= 4; k = k + 1) begin
        first_side_reg[k] <= w_side_reg[k];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || kill) begin
      peak_valid_reg <= 6'd0;
    end else begin
      peak_valid_reg <= {peak_valid_reg[5:1], form};
    end
    for (k = 0; k <= 4; k = k + 1) begin
      first_mag_reg[k] <= w_mag_reg[k];
    end

    second_mag_reg[0] <= (first_mag_reg[3] > first_mag_reg[4]) ? first_mag_reg[3] : first_mag_reg[4];
    second_position_reg[0] <= (first_mag_reg[3] > first_mag_reg[4]) ? 3'd3 : 3'd4;
    second_mag_reg[1] <= (first_mag_reg[1] > first_mag_reg[2]) ? first_mag_reg[1] : first_mag_reg[2];
    second_position_reg[1] <= (first_mag_reg[1] > first_mag_reg[2]) ? 3'd1 : 3'd2;
    second_mag_reg[2] <= first_mag_reg[0];

    third_mag_reg[0] <= (second_mag_reg[1] > second_mag_reg[0]) ? second_mag_reg[1] : second_mag_reg[0];
    third_position_reg <= (second_mag_reg[1] > second_mag_reg[0]) ? second_position_reg[1] : second_position_reg[0];
    third_mag_reg[1] <= second_mag_reg[2];

    if (peak_valid_reg[3]) begin
      best_side_reg <= (third_mag_reg[1] > third_mag_reg[0]) ? first_side_reg[0] : third_side;
    end
  end

  // Peak table
  reg  [     ENTRIES-1:0] entry_valid_reg;
  reg  [`PVL_INDEX_W-1:0] entry_index_reg                           [0:ENTRIES-1];
  reg  [        TB_W-1:0] entry_tb_reg                              [0:ENTRIES-1];
  reg  [     ENTRY_W-1:0] entry_pointer_reg;
  reg  [       AGE_W-1:0] age_reg;
  wire [`PVL_INDEX_W-1:0] best_index = best_side_reg[SIDE_W-1:TB_W];
  wire [        TB_W-1:0] best_tb = best_side_reg[TB_W-1:0];

  // Distances to every entry
  reg  [            15:0] distance_reg                              [0:ENTRIES-1];
  reg  [     ENTRIES-1:0] distance_valid_reg;
  reg  [     ENTRIES-1:0] match_reg;

  always @(posedge clk) begin
    for (k = 0; k < ENTRIES; k = k + 1) begin
      distance_reg[k] <= best_index[15:0] - entry_index_reg[k][15:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      match_reg          <= {ENTRIES{1'b0}};
      distance_valid_reg <= {ENTRIES{1'b0}};
    end else begin
      for (k = 0; k < ENTRIES; k = k + 1) begin
        match_reg[k]    <= distance_valid_reg[k] && (distance_reg[k] >= PAIR_LOW) && (distance_reg[k] <= PAIR_HIGH);
      end
      distance_valid_reg <= entry_valid_reg;
    end
  end

  // Oldest matching entry
  wire [2*ENTRIES-1:0] match_twice = {match_reg, match_reg} >> entry_pointer_reg;
  reg [ENTRY_W-1:0] match_offset;
  reg match_any;

  always @(*) begin
    match_offset = {ENTRY_W{1'b0}};
    match_any    = 1'b0;
    for (k = ENTRIES - 1; k >= 0; k = k - 1) begin
      if (match_twice[k]) begin
        match_offset = k[ENTRY_W-1:0];
        match_any    = 1'b1;
      end
    end
  end

  wire [ENTRY_W-1:0] match_select = entry_pointer_reg + match_offset;
  wire store = peak_valid_reg[6] && peak_open_reg[6];
  reg [`PVL_INDEX_W-1:0] first_index_reg;
  reg [TB_W-1:0] first_tb_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || decide_reg) begin
      entry_valid_reg   <= {ENTRIES{1'b0}};
      entry_pointer_reg <= {ENTRY_W{1'b0}};
      age_reg           <= {AGE_W{1'b0}};
      accept_reg        <= 1'b0;
    end else begin
      accept_reg <= peak_valid_reg[6] && match_any;
      if (store) begin
        entry_valid_reg[entry_pointer_reg] <= 1'b1;
        entry_pointer_reg                  <= entry_pointer_reg + 3'd1;
        age_reg                            <= {AGE_W{1'b0}};
      end else if (auto_valid && entry_valid_reg != {ENTRIES{1'b0}}) begin
        if (age_reg == TABLE_AGE - 11'd1) begin
          entry_valid_reg <= {ENTRIES{1'b0}};
          age_reg         <= {AGE_W{1'b0}};
        end else begin
          age_reg <= age_reg + 11'd1;
        end
      end
    end
    if (store) begin
      entry_index_reg[entry_pointer_reg] <= best_index;
      entry_tb_reg[entry_pointer_reg]    <= best_tb;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_index_reg <= {`PVL_INDEX_W{1'b0}};
      first_tb_reg    <= {TB_W{1'b0}};
    end else begin
      first_index_reg <= entry_index_reg[match_select];
      first_tb_reg    <= entry_tb_reg[match_select];
    end
  end

  // Candidate checks and timestamp
  reg [4:1] check_valid_reg;
  reg [`PVL_INDEX_W-1:0] boundary_reg[1:5];
  reg [`PVL_INDEX_W-1:0] start_reg[2:3];
  reg [`PVL_TIMEBASE_W-1:0] stamp_base_reg[1:3];
  reg [15:0] stamp_delta_reg;
  reg [`PVL_INDEX_W-1:0] gain_index_reg[1:3];
  reg [`PVL_INDEX_W-1:0] change_index_reg[1:3];
  reg change_seen_reg[1:4];
  reg boundary_borrow_reg;
  reg start_borrow_reg;
  reg [15:0] start_low_reg;
  reg [15:0] boundary_low_reg;
  reg [24:0] stamp_low_reg[2:4];
  reg [24:0] stamp_mid_reg[3:4];
  reg [15:0] stamp_high_reg;
  reg change_borrow_reg;
  reg gain_borrow_reg;
  reg change_early_reg;
  reg gain_early_reg;
  reg reject_reg;
  reg cand_reg;

  // Only the sign of each 32-bit difference is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] change_high = start_reg[3][31:16] - change_index_reg[3][31:16] - {15'd0, change_borrow_reg};
  wire [15:0] gain_high = start_reg[3][31:16] - gain_index_reg[3][31:16] - {15'd0, gain_borrow_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 1; k <= 4; k = k + 1) begin
        change_seen_reg[k] <= 1'b0;
      end
    end else begin
      change_seen_reg[1] <= epoch_seen_reg;
      for (k = 2; k <= 4; k = k + 1) begin
        change_seen_reg[k] <= change_seen_reg[k-1];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      check_valid_reg <= 4'd0;
      decide_reg      <= 1'b0;
      reject_reg      <= 1'b0;
      cand_reg        <= 1'b0;
    end else begin
      check_valid_reg <= {check_valid_reg[3:1], accept_reg};
      decide_reg <= accept_reg;
      reject_reg      <= check_valid_reg[4] && ((change_seen_reg[4] && change_early_reg) || gain_early_reg);
      cand_reg        <= check_valid_reg[4] && !((change_seen_reg[4] && change_early_reg) || gain_early_reg);
    end

    // Boundary and preamble start
    {boundary_borrow_reg, boundary_low_reg} <= {1'b0, first_index_reg[15:0]} - {1'b0, BODY_OFFSET};
    {start_borrow_reg, start_low_reg} <= {1'b0, first_index_reg[15:0]} - {1'b0, PREAMBLE_OFFSET};
    boundary_reg[1] <= first_index_reg;
    stamp_base_reg[1] <= timebase;
    stamp_delta_reg <= timebase[15:0] - first_tb_reg;
    gain_index_reg[1] <= gain_settled_index;
    change_index_reg[1] <= epoch_index_reg;

    boundary_reg[2] <= {boundary_reg[1][31:16] - {15'd0, boundary_borrow_reg}, boundary_low_reg};
    start_reg[2] <= {boundary_reg[1][31:16] - {15'd0, start_borrow_reg}, start_low_reg};
    stamp_low_reg[2] <= {1'b0, stamp_base_reg[1][23:0]} - {9'd0, stamp_delta_reg};

    // Distances to the epoch change and the gain settling
    start_reg[3] <= start_reg[2];
    change_borrow_reg <= start_reg[2][15:0] < change_index_reg[2][15:0];
    gain_borrow_reg <= start_reg[2][15:0] < gain_index_reg[2][15:0];
    stamp_mid_reg[3] <= {1'b0, stamp_base_reg[2][47:24]} - {24'd0, stamp_low_reg[2][24]};
    stamp_low_reg[3] <= stamp_low_reg[2];

    change_early_reg <= change_high[15];
    gain_early_reg <= gain_high[15];
    stamp_high_reg <= stamp_base_reg[3][63:48] - {15'd0, stamp_mid_reg[3][24]};
    stamp_mid_reg[4] <= stamp_mid_reg[3];
    stamp_low_reg[4] <= stamp_low_reg[3];

    for (k = 2; k <= 3; k = k + 1) begin
      stamp_base_reg[k]   <= stamp_base_reg[k-1];
      gain_index_reg[k]   <= gain_index_reg[k-1];
      change_index_reg[k] <= change_index_reg[k-1];
    end
    for (k = 3; k <= 5; k = k + 1) begin
      boundary_reg[k] <= boundary_reg[k-1];
    end
  end

  // Outputs
  reg [`PVL_TIMEBASE_W-1:0] stamp_reg;

  always @(posedge clk) begin
    stamp_reg <= {stamp_high_reg, stamp_mid_reg[4][23:0], stamp_low_reg[4][23:0]};
  end

  // Stay busy through the candidate checks, so that the sequencer's gap stays shut
  // until cand_valid or ev_reject ends the decision
  assign det_busy       = (window_reg != {WINDOW_W{1'b0}}) || (|check_valid_reg);
  assign cand_valid     = cand_reg;
  assign cand_boundary  = boundary_reg[5];
  assign cand_timestamp = stamp_reg;
  assign ev_false_alarm = false_alarm_reg;
  assign ev_reject      = reject_reg;

endmodule
