// AFE frame tracking and per-symbol background
`include "pvl_defs.vh"

module pvl_afe_track #(
    parameter ACO_BUILD = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    input  wire [   `PVL_CFG_W-1:0] cfg_new,
    input  wire [   `PVL_CFG_W-1:0] cfg_old,
    input  wire                     cfg_epoch,
    input  wire                     s_valid,
    input  wire [`PVL_SAMPLE_W-1:0] s_sample,
    input  wire [ `PVL_INDEX_W-1:0] s_index,
    input  wire                     s_epoch,
    input  wire                     s_mask,
    input  wire                     s_rail,
    input  wire                     s_high,
    input  wire                     frame_start,
    input  wire [ `PVL_INDEX_W-1:0] frame_boundary,
    input  wire                     frame_end,
    // Frame positions fit in 24 bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `PVL_INDEX_W-1:0] frame_end_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                      measure_valid,
    output reg  [             23:0] measure_count,
    output reg  [             23:0] measure_high,
    output reg  [             15:0] measure_sat,
    output reg                      lutp_valid,
    output reg  [ `PVL_INDEX_W-1:0] lutp_index,
    output reg  [`PVL_SAMPLE_W-1:0] lutp_background,
    output reg  [`PVL_SAMPLE_W-1:0] lutp_fine_gain,
    output reg  [             15:0] sat_frame,
    output wire [             15:0] background,
    output wire [             15:0] ambient
);

  localparam SAMPLE_W = `PVL_SAMPLE_W;
  localparam INDEX_W = `PVL_INDEX_W;
  localparam HALF_W = INDEX_W / 2;
  localparam POS_W = 24;
  localparam PHASE_W = 11;
  localparam SYMBOL_W = 11;
  localparam COUNT_W = 24;
  localparam SAT_W = 16;
  localparam RUN_W = 22;
  localparam RUN_SHIFT = 4;
  localparam RUN_POS_W = 6;
  localparam RUN_COUNT_W = 4;
  localparam [RUN_POS_W-1:0] RUN_POS_LAST = 6'd63;
  localparam [RUN_COUNT_W-1:0] RUN_COUNT_LAST = 4'd15;
  localparam TOTAL_W = 22;
  localparam MEAN_SHIFT = 6;
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam [POS_W-1:0] HEADER_BODY_POS = 24'd3264;
  localparam [POS_W-1:0] FIRST_DATA_CP_POS = 24'd4288;
  localparam [POS_W-1:0] TRAINING_CP_POS = -24'sd64;
  localparam [POS_W-1:0] SYMBOL_POS_STEP = 24'd1088;
  localparam [PHASE_W-1:0] PHASE_LAST = 11'd1087;
  localparam [PHASE_W-1:0] PHASE_CP = 11'd1024;
  localparam [SYMBOL_W-1:0] DATA_SYMBOL_LIMIT = 11'd2000;
  localparam [TOTAL_W-1:0] MEAN_ROUND = 22'd32;
  localparam [SAMPLE_W-1:0] SAMPLE_MAX = 16'h7FFF;
  localparam [SAMPLE_W-1:0] SAMPLE_MIN = 16'h8000;

  // Sample stage
  reg                   t_valid_reg;
  reg  [  SAMPLE_W-1:0] t_sample_reg;
  reg  [   INDEX_W-1:0] t_index_reg;
  reg                   t_epoch_reg;
  reg                   t_mask_reg;
  reg                   t_rail_reg;
  reg                   t_high_reg;
  reg                   t_frame_reg;
  reg  [     POS_W-1:0] t_pos_reg;

  // Frame state
  reg                   frame_on_reg;
  reg                   frame_epoch_reg;
  reg  [   INDEX_W-1:0] boundary_reg;
  reg                   window_open_reg;
  reg                   end_known_reg;
  reg                   end_check_reg;
  reg  [     POS_W-1:0] end_pos_reg;
  reg  [     POS_W-1:0] last_pos_reg;
  reg  [   COUNT_W-1:0] frame_count_reg;
  reg  [   COUNT_W-1:0] frame_high_reg;
  reg  [     SAT_W-1:0] frame_sat_reg;
  reg  [     SLOTS-1:0] slot_valid_reg;
  reg  [     POS_W-1:0] slot_pos_reg           [0:SLOTS-1];
  reg  [   COUNT_W-1:0] slot_count_reg         [0:SLOTS-1];
  reg  [   COUNT_W-1:0] slot_high_reg          [0:SLOTS-1];
  reg  [     SAT_W-1:0] slot_sat_reg           [0:SLOTS-1];
  wire                  frame_sample;
  wire                  count_sample;
  wire [   COUNT_W-1:0] frame_count_next;
  wire [   COUNT_W-1:0] frame_high_next;
  wire [     SAT_W-1:0] frame_sat_next;
  wire                  close_by_pos;
  wire [     SLOTS-1:0] slot_match;
  wire                  end_passed;
  wire [     POS_W-1:0] end_distance;
  reg  [   COUNT_W-1:0] match_count;
  reg  [   COUNT_W-1:0] match_high;
  reg  [     SAT_W-1:0] match_sat;
  wire                  close_now;

  // Symbol tracking
  reg                   started_reg;
  reg  [   PHASE_W-1:0] phase_reg;
  reg  [  SYMBOL_W-1:0] symbol_reg;
  reg  [     RUN_W-1:0] run_sum_reg;
  reg                   run_done_reg;
  reg                   run_first_reg;
  reg                   run_last_reg;
  reg  [  SYMBOL_W-1:0] run_symbol_reg;
  reg  [     RUN_W-1:0] run_value_reg;
  reg  [   TOTAL_W-1:0] total_reg;
  reg                   mean_ready_reg;
  reg  [  SYMBOL_W-1:0] mean_symbol_reg;
  reg  [  SAMPLE_W-1:0] header_mean_reg;
  reg                   header_ok_reg;
  reg                   data_step_reg;
  reg  [    SAMPLE_W:0] mean_diff_reg;
  reg  [     POS_W-1:0] cp_pos_reg;
  reg                   stopped_reg;
  wire                  symbol_start;
  wire                  symbol_active;
  wire [   PHASE_W-1:0] current_phase;
  wire [  SYMBOL_W-1:0] current_symbol;
  wire                  in_body;
  wire [     RUN_W-1:0] run_next;
  wire [  SAMPLE_W-1:0] mean_value;
  wire [  SAMPLE_W+1:0] data_background_sum;
  wire [  SAMPLE_W-1:0] data_background;
  wire [     POS_W-1:0] stop_distance;

  // Entry issue
  reg                   request_valid_reg;
  reg  [     POS_W-1:0] request_pos_reg;
  reg  [  SAMPLE_W-1:0] request_background_reg;
  reg                   issue_valid_reg;
  reg  [      HALF_W:0] issue_low_reg;
  reg  [    HALF_W-1:0] issue_high_reg;
  reg  [    HALF_W-1:0] issue_offset_high_reg;
  reg  [  SAMPLE_W-1:0] issue_background_reg;

  // Guard results
  wire                  guard_done;
  wire [  SAMPLE_W-1:0] guard_background;
  wire [  SAMPLE_W-1:0] fine_gain;
  // Only the fields of the fine gain and ambient are used from the frame configuration
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`PVL_CFG_W-1:0] frame_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign frame_cfg = (frame_epoch_reg == cfg_epoch) ? cfg_new : cfg_old;

  // Register the sample and its frame position
  always @(posedge clk) begin
    if (!rst_n) begin
      t_valid_reg <= 1'b0;
      t_frame_reg <= 1'b0;
    end else begin
      t_valid_reg <= s_valid;
      t_frame_reg <= frame_on_reg && !frame_start && !flush;
    end
  end

  always @(posedge clk) begin
    t_sample_reg <= s_sample;
    t_index_reg  <= s_index;
    t_mask_reg   <= s_mask;
    t_rail_reg   <= s_rail;
    t_high_reg   <= s_high;
    t_pos_reg    <= s_index[POS_W-1:0] - boundary_reg[POS_W-1:0];
  end

  // Guard background and fine gain
  pvl_afe_guard #(
      .ACO_BUILD(ACO_BUILD)
  ) u_guard (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .frame_cfg       (frame_cfg),
      .s_valid         (t_valid_reg),
      .s_sample        (t_sample_reg),
      .s_index         (t_index_reg),
      .s_epoch         (t_epoch_reg),
      .s_mask          (t_mask_reg),
      .start           (frame_start),
      .start_boundary  (frame_boundary),
      .done            (guard_done),
      .guard_background(guard_background),
      .fine_gain       (fine_gain),
      .ambient         (ambient)
  );

  assign background = guard_background;

  // Frame window counts
  assign frame_sample = t_valid_reg && t_frame_reg;
  assign count_sample = frame_sample && window_open_reg && !t_mask_reg;
  assign frame_count_next = frame_count_reg + {{(COUNT_W - 1) {1'b0}}, count_sample && !(&frame_count_reg)};
  assign frame_high_next = frame_high_reg +
      {{(COUNT_W - 1) {1'b0}}, count_sample && t_high_reg && !(&frame_high_reg)};
  assign frame_sat_next = frame_sat_reg +
      {{(SAT_W - 1) {1'b0}}, count_sample && t_rail_reg && !(&frame_sat_reg)};

  // Close the frame window at its end index
  // Counts are kept at the last four data CP starts, because a short frame's header is
  // decoded up to three symbols after its last sample.
  assign close_by_pos = frame_sample && window_open_reg && end_known_reg && (t_pos_reg == end_pos_reg);
  assign end_distance = last_pos_reg - end_pos_reg;
  assign end_passed = !end_distance[POS_W-1];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      assign slot_match[slot] = slot_valid_reg[slot] && (slot_pos_reg[slot] == end_pos_reg);
    end
  endgenerate

  integer k;
  always @(*) begin
    match_count = frame_count_reg;
    match_high  = frame_high_reg;
    match_sat   = frame_sat_reg;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (slot_match[k]) begin
        match_count = slot_count_reg[k];
        match_high  = slot_high_reg[k];
        match_sat   = slot_sat_reg[k];
      end
    end
  end

  assign close_now = window_open_reg && ((end_check_reg && ((|slot_match) || end_passed)) || close_by_pos);

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_on_reg    <= 1'b0;
      window_open_reg <= 1'b0;
      end_known_reg   <= 1'b0;
      end_check_reg   <= 1'b0;
      slot_valid_reg  <= {SLOTS{1'b0}};
      sat_frame       <= {SAT_W{1'b0}};
    end else if (flush) begin
      frame_on_reg    <= 1'b0;
      window_open_reg <= 1'b0;
      end_known_reg   <= 1'b0;
      end_check_reg   <= 1'b0;
      slot_valid_reg  <= {SLOTS{1'b0}};
    end else if (frame_start) begin
      frame_on_reg    <= 1'b1;
      window_open_reg <= 1'b1;
      end_known_reg   <= 1'b0;
      end_check_reg   <= 1'b0;
      slot_valid_reg  <= {SLOTS{1'b0}};
    end else begin
      end_check_reg <= frame_end && frame_on_reg && !end_known_reg;
      if (frame_end && frame_on_reg && !end_known_reg) begin
        end_known_reg <= 1'b1;
      end
      if (symbol_active && current_phase == PHASE_CP) begin
        slot_valid_reg[current_symbol[SLOT_W-1:0]] <= 1'b1;
      end
      if (close_now) begin
        window_open_reg <= 1'b0;
        sat_frame       <= (end_check_reg && (|slot_match)) ? match_sat : frame_sat_reg;
      end
    end
  end

  integer slot_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        slot_count_reg[slot_index] <= {COUNT_W{1'b0}};
      end
    end else if (symbol_active && current_phase == PHASE_CP) begin
      slot_count_reg[current_symbol[SLOT_W-1:0]] <= frame_count_reg;
    end
  end

  // Hold the epoch of the sample stream and of the frame
  always @(posedge clk) begin
    if (!rst_n) begin
      t_epoch_reg     <= 1'b0;
      frame_epoch_reg <= 1'b0;
    end else begin
      t_epoch_reg <= s_epoch;
      if (frame_start) frame_epoch_reg <= s_epoch;
    end
  end

  always @(posedge clk) begin
    if (frame_start) begin
      boundary_reg <= frame_boundary;
    end
    if (frame_end && !end_known_reg) begin
      end_pos_reg <= frame_end_index[POS_W-1:0] - boundary_reg[POS_W-1:0];
    end
    if (frame_sample) begin
      last_pos_reg <= t_pos_reg;
    end
    if (!rst_n || frame_start || flush) begin
      frame_count_reg <= {COUNT_W{1'b0}};
      frame_high_reg  <= {COUNT_W{1'b0}};
      frame_sat_reg   <= {SAT_W{1'b0}};
    end else begin
      frame_count_reg <= frame_count_next;
      frame_high_reg  <= frame_high_next;
      frame_sat_reg   <= frame_sat_next;
    end
    if (symbol_active && current_phase == PHASE_CP) begin
      slot_pos_reg[current_symbol[SLOT_W-1:0]]  <= t_pos_reg;
      slot_high_reg[current_symbol[SLOT_W-1:0]] <= frame_high_reg;
      slot_sat_reg[current_symbol[SLOT_W-1:0]]  <= frame_sat_reg;
    end
  end

  // Report a finished measurement
  always @(posedge clk) begin
    if (!rst_n) begin
      measure_valid <= 1'b0;
    end else begin
      measure_valid <= close_now && !flush && !frame_start;
    end
  end

  always @(posedge clk) begin
    if (close_now) begin
      measure_count <= (end_check_reg && (|slot_match)) ? match_count : frame_count_reg;
      measure_high  <= (end_check_reg && (|slot_match)) ? match_high : frame_high_reg;
      measure_sat   <= (end_check_reg && (|slot_match)) ? match_sat : frame_sat_reg;
    end
  end

  // Follow the symbol schedule from the header body on
  assign symbol_start = frame_sample && !started_reg && (t_pos_reg == HEADER_BODY_POS);
  assign symbol_active = frame_sample && (started_reg || symbol_start);
  assign current_phase = started_reg ? phase_reg : {PHASE_W{1'b0}};
  assign current_symbol = started_reg ? symbol_reg : {SYMBOL_W{1'b0}};
  assign in_body = !current_phase[PHASE_W-1];
  assign run_next = ((current_phase[RUN_POS_W-1:0] == {RUN_POS_W{1'b0}}) ? {RUN_W{1'b0}} : run_sum_reg) +
      {{(RUN_W - SAMPLE_W) {t_sample_reg[SAMPLE_W-1]}}, t_sample_reg};

  always @(posedge clk) begin
    if (!rst_n || flush || frame_start) begin
      started_reg <= 1'b0;
      phase_reg   <= {PHASE_W{1'b0}};
      symbol_reg  <= {SYMBOL_W{1'b0}};
    end else if (symbol_active) begin
      started_reg <= 1'b1;
      phase_reg <= (current_phase == PHASE_LAST) ? {PHASE_W{1'b0}} : current_phase + 1'b1;
      symbol_reg  <= (current_phase == PHASE_LAST && !(&current_symbol)) ? current_symbol + 1'b1 :
          current_symbol;
    end
  end

  // Sum each body in runs of 64
  always @(posedge clk) begin
    if (symbol_active && in_body) begin
      run_sum_reg <= run_next;
    end
    run_value_reg  <= run_next;
    run_first_reg  <= (current_phase[RUN_POS_W+RUN_COUNT_W-1:RUN_POS_W] == {RUN_COUNT_W{1'b0}});
    run_last_reg   <= (current_phase[RUN_POS_W+RUN_COUNT_W-1:RUN_POS_W] == RUN_COUNT_LAST);
    run_symbol_reg <= current_symbol;
    if (run_done_reg) begin
      total_reg <= (run_first_reg ? MEAN_ROUND : total_reg) +
          {{RUN_SHIFT{run_value_reg[RUN_W-1]}}, run_value_reg[RUN_W-1:RUN_SHIFT]};
    end
    mean_symbol_reg <= run_symbol_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || flush || frame_start) begin
      run_done_reg   <= 1'b0;
      mean_ready_reg <= 1'b0;
    end else begin
      run_done_reg   <= symbol_active && in_body && (current_phase[RUN_POS_W-1:0] == RUN_POS_LAST);
      mean_ready_reg <= run_done_reg && run_last_reg;
    end
  end

  assign mean_value = total_reg[TOTAL_W-1:MEAN_SHIFT];

  // Background of each data symbol
  assign data_background_sum = {{2{guard_background[SAMPLE_W-1]}}, guard_background} +
      {mean_diff_reg[SAMPLE_W], mean_diff_reg};
  assign data_background = (data_background_sum[SAMPLE_W+1] && !(&data_background_sum[SAMPLE_W:SAMPLE_W-1])) ?
      SAMPLE_MIN : (!data_background_sum[SAMPLE_W+1] && (|data_background_sum[SAMPLE_W:SAMPLE_W-1])) ?
      SAMPLE_MAX : data_background_sum[SAMPLE_W-1:0];
  assign stop_distance = cp_pos_reg - end_pos_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || frame_start) begin
      header_ok_reg <= 1'b0;
      data_step_reg <= 1'b0;
      stopped_reg   <= 1'b0;
    end else begin
      data_step_reg <= mean_ready_reg && (mean_symbol_reg != {SYMBOL_W{1'b0}}) && header_ok_reg &&
          !stopped_reg && (mean_symbol_reg <= DATA_SYMBOL_LIMIT);
      if (mean_ready_reg && mean_symbol_reg == {SYMBOL_W{1'b0}}) begin
        header_ok_reg <= 1'b1;
      end
      if (data_step_reg && end_known_reg && !stop_distance[POS_W-1]) begin
        stopped_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (mean_ready_reg && mean_symbol_reg == {SYMBOL_W{1'b0}}) begin
      header_mean_reg <= mean_value;
    end
    mean_diff_reg <= {mean_value[SAMPLE_W-1], mean_value} - {header_mean_reg[SAMPLE_W-1], header_mean_reg};
    if (frame_start) begin
      cp_pos_reg <= FIRST_DATA_CP_POS;
    end else if (data_step_reg) begin
      cp_pos_reg <= cp_pos_reg + SYMBOL_POS_STEP;
    end
  end

  // Queue one entry, the training entry first
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      request_valid_reg <= 1'b0;
    end else begin
      request_valid_reg <= guard_done || (data_step_reg && !(end_known_reg && !stop_distance[POS_W-1]));
    end
  end

  always @(posedge clk) begin
    request_pos_reg        <= guard_done ? TRAINING_CP_POS : cp_pos_reg;
    request_background_reg <= guard_done ? guard_background : data_background;
  end

  // Add the boundary in two halves
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      issue_valid_reg <= 1'b0;
      lutp_valid      <= 1'b0;
    end else begin
      issue_valid_reg <= request_valid_reg;
      lutp_valid      <= issue_valid_reg;
    end
  end

  always @(posedge clk) begin
    issue_low_reg <= {1'b0, boundary_reg[HALF_W-1:0]} + {1'b0, request_pos_reg[HALF_W-1:0]};
    issue_high_reg <= boundary_reg[INDEX_W-1:HALF_W];
    issue_offset_high_reg <= {
      {(INDEX_W - POS_W) {request_pos_reg[POS_W-1]}}, request_pos_reg[POS_W-1:HALF_W]
    };
    issue_background_reg <= request_background_reg;
    lutp_index <= {
      issue_high_reg + issue_offset_high_reg + {{(HALF_W - 1) {1'b0}}, issue_low_reg[HALF_W]},
      issue_low_reg[HALF_W-1:0]
    };
    lutp_background <= issue_background_reg;
    lutp_fine_gain <= fine_gain;
  end

endmodule
