// AFE gain-code schedule
`include "pvl_defs.vh"

module pvl_afe_gain (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flush,
    input  wire                    rx_enable,
    // Only the gain fields of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `PVL_CFG_W-1:0] cfg_new,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    gap_open,
    input  wire                    commit_take,
    input  wire                    accept,
    input  wire [`PVL_INDEX_W-1:0] sample_index,
    input  wire                    frame_start,
    input  wire                    frame_end,
    input  wire [`PVL_INDEX_W-1:0] frame_end_index,
    // A frame spans less than 2^24 samples, so only the low bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PVL_INDEX_W-1:0] frame_boundary,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ `PVL_GAIN_W-1:0] sample_code,
    output wire                    sample_mask,
    input  wire                    measure_valid,
    input  wire [            23:0] measure_count,
    input  wire [            23:0] measure_high,
    input  wire [            15:0] measure_sat,
    output reg  [ `PVL_GAIN_W-1:0] m_gain_code,
    output reg                     m_gain_apply,
    output reg  [`PVL_INDEX_W-1:0] gain_settled_index
);

  localparam GAIN_W = `PVL_GAIN_W;
  localparam INDEX_W = `PVL_INDEX_W;
  localparam HALF_W = INDEX_W / 2;
  localparam DELAY_W = 8;
  localparam COUNT_W = 24;
  localparam SAT_W = 16;
  localparam SIXTEENTH_W = COUNT_W - 4;
  localparam SPAN_W = 24;
  localparam DRIFT_SHIFT = 13;
  localparam DRIFT_W = SPAN_W - DRIFT_SHIFT;
  localparam SLOT_W = 14;
  localparam ROOM_W = 11;
  localparam ROOM_CUT = 10;
  localparam SLACK_W = ROOM_W + 1;
  localparam [DRIFT_SHIFT-1:0] FRAME_MIN = `PVL_OFS_DATA0_BODY - `PVL_CP_LEN + `PVL_SYM_LEN;
  localparam [SLOT_W-1:0] SLOT_LENGTH = `PVL_GUARD_MIN - 16;
  localparam [SLOT_W-1:0] SHORT_SLOT_LENGTH = {1'b0, FRAME_MIN} + SLOT_LENGTH;
  localparam [ROOM_W-1:0] ROOM_MAX = (1 << ROOM_CUT) - 1;
  localparam [ROOM_W-1:0] ROOM_PASSED = {ROOM_W{1'b1}};

  // Switch state
  reg                    switch_pending_reg;
  reg  [    DELAY_W-1:0] switch_count_reg;
  reg  [    DELAY_W-1:0] settle_length_reg;
  reg  [    DELAY_W-1:0] settle_count_reg;
  reg  [     GAIN_W-1:0] applied_code_reg;
  wire [    DELAY_W-1:0] switch_remaining;
  wire [    DELAY_W-1:0] settle_value;
  wire                   switch_now;

  // Settled index in two halves
  reg                    settled_update_reg;
  reg  [       HALF_W:0] settled_low_reg;
  reg  [     HALF_W-1:0] settled_base_high_reg;

  // Decision pipeline
  reg                    decide_valid_reg;
  reg  [    COUNT_W-1:0] decide_count_reg;
  reg  [    COUNT_W-1:0] decide_high_reg;
  reg  [      SAT_W-1:0] decide_sat_reg;
  reg                    verdict_valid_reg;
  reg                    verdict_down_reg;
  reg                    verdict_up_reg;
  reg  [     GAIN_W-1:0] agc_want_reg;
  wire                   agc_enable;
  wire [     GAIN_W-1:0] min_code;
  wire [     GAIN_W-1:0] max_code;
  wire [     GAIN_W-1:0] want_code;
  wire [     GAIN_W-1:0] stepped_code;
  wire                   high_half;
  wire                   low_sixteenth;
  wire [SIXTEENTH_W-1:0] count_sixteenth;
  wire                   issue;
  wire                   agc_wanted;
  wire                   agc_blocked;

  // Slot of the last frame
  reg  [    INDEX_W-1:0] slot_end_reg;
  reg  [    DRIFT_W-1:0] slot_drift_reg;
  reg  [DRIFT_SHIFT-1:0] slot_span_low_reg;
  reg  [       HALF_W:0] slot_low_reg;
  reg  [     HALF_W-1:0] slot_end_high_reg;
  reg  [    INDEX_W-1:0] slot_limit_reg;
  wire [     SPAN_W-1:0] span;
  wire                   slot_short;
  wire [     SLOT_W-1:0] slot_length;

  // Room left in the slot
  reg  [       HALF_W:0] room_low_reg;
  reg  [     HALF_W-1:0] room_limit_high_reg;
  reg  [     HALF_W-1:0] room_index_high_reg;
  reg                    room_accept_reg;
  reg  [     ROOM_W-1:0] room_reg;
  reg  [            1:0] room_accepts_reg;
  wire [     HALF_W-1:0] room_high;
  wire [     ROOM_W-1:0] room_clamped;
  wire [    SLACK_W-1:0] slack;
  wire                   slot_ok;

  assign agc_enable = cfg_new[`PVL_CFG_AGC_EN];
  assign min_code = cfg_new[`PVL_CFG_AGC_MIN_CODE];
  assign max_code = cfg_new[`PVL_CFG_AGC_MAX_CODE];

  // Count the strobe delay in accepted samples
  assign switch_remaining = m_gain_apply ? cfg_new[`PVL_CFG_GAIN_DELAY] : switch_count_reg;
  assign switch_now = (m_gain_apply || switch_pending_reg) && accept &&
      (switch_remaining == {DELAY_W{1'b0}});
  assign sample_code = switch_now ? m_gain_code : applied_code_reg;
  assign settle_value = m_gain_apply ? cfg_new[`PVL_CFG_SETTLE] : settle_length_reg;
  assign sample_mask = switch_now ? (settle_value != {DELAY_W{1'b0}}) :
      (settle_count_reg != {DELAY_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      switch_pending_reg <= 1'b0;
      switch_count_reg   <= {DELAY_W{1'b0}};
      settle_length_reg  <= {DELAY_W{1'b0}};
      settle_count_reg   <= {DELAY_W{1'b0}};
      applied_code_reg   <= {GAIN_W{1'b0}};
    end else begin
      if (m_gain_apply) begin
        settle_length_reg <= cfg_new[`PVL_CFG_SETTLE];
      end
      if (switch_now) begin
        switch_pending_reg <= 1'b0;
        applied_code_reg   <= m_gain_code;
        settle_count_reg   <= sample_mask ? settle_value - 1'b1 : {DELAY_W{1'b0}};
      end else begin
        if (m_gain_apply) begin
          switch_pending_reg <= 1'b1;
        end
        if (m_gain_apply || switch_pending_reg) begin
          switch_count_reg <= accept ? switch_remaining - 1'b1 : switch_remaining;
        end
        if (accept && settle_count_reg != {DELAY_W{1'b0}}) begin
          settle_count_reg <= settle_count_reg - 1'b1;
        end
      end
    end
  end

  // Index of the first settled sample
  always @(posedge clk) begin
    if (!rst_n) begin
      settled_update_reg <= 1'b0;
      gain_settled_index <= {INDEX_W{1'b0}};
    end else begin
      settled_update_reg <= switch_now;
      if (settled_update_reg) begin
        gain_settled_index <= {
          settled_base_high_reg + {{(HALF_W - 1) {1'b0}}, settled_low_reg[HALF_W]},
          settled_low_reg[HALF_W-1:0]
        };
      end
    end
  end

  always @(posedge clk) begin
    if (switch_now) begin
      settled_low_reg <= {1'b0, sample_index[HALF_W-1:0]} +
          {{(HALF_W + 1 - DELAY_W) {1'b0}}, settle_value};
      settled_base_high_reg <= sample_index[INDEX_W-1:HALF_W];
    end
  end

  // Register a completed measurement
  always @(posedge clk) begin
    if (!rst_n) begin
      decide_valid_reg  <= 1'b0;
      verdict_valid_reg <= 1'b0;
    end else begin
      decide_valid_reg  <= measure_valid && !flush && !frame_start;
      verdict_valid_reg <= decide_valid_reg && !flush && !frame_start;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      decide_count_reg <= {COUNT_W{1'b0}};
    end else if (measure_valid) begin
      decide_count_reg <= measure_count;
    end
  end

  always @(posedge clk) begin
    if (measure_valid) begin
      decide_high_reg <= measure_high;
      decide_sat_reg  <= measure_sat;
    end
  end

  // Compare the level counts
  assign count_sixteenth = decide_count_reg[COUNT_W-1:4];
  assign high_half = decide_high_reg > {1'b0, decide_count_reg[COUNT_W-1:1]};
  assign low_sixteenth = ({{(COUNT_W - SIXTEENTH_W) {1'b0}}, count_sixteenth} > decide_high_reg) ||
      (({{(COUNT_W - SIXTEENTH_W) {1'b0}}, count_sixteenth} == decide_high_reg) &&
       (decide_count_reg[3:0] != 4'b0000));

  always @(posedge clk) begin
    verdict_down_reg <= (decide_sat_reg > cfg_new[`PVL_CFG_SAT_LIMIT]) || high_half;
    verdict_up_reg   <= low_sixteenth;
  end

  // Step the AGC code
  assign stepped_code = verdict_down_reg ? ((m_gain_code > min_code) ? m_gain_code - 1'b1 : min_code) :
      verdict_up_reg ? ((m_gain_code < max_code) ? m_gain_code + 1'b1 : max_code) :
      m_gain_code;

  // Take the end and span of each frame
  assign span = frame_end_index[SPAN_W-1:0] - frame_boundary[SPAN_W-1:0];

  always @(posedge clk) begin
    if (frame_end) begin
      slot_end_reg      <= frame_end_index;
      slot_drift_reg    <= span[SPAN_W-1:DRIFT_SHIFT];
      slot_span_low_reg <= span[DRIFT_SHIFT-1:0];
    end
  end

  // Extend a frame that ended before its first data symbol (a failed or
  // timed-out header) to the end of the shortest legal frame, because the next
  // short preamble cannot start before that end and a minimum guard.
  assign slot_short = (slot_drift_reg == {DRIFT_W{1'b0}}) && (slot_span_low_reg < FRAME_MIN);

  // Shorten the minimum guard by the gap hold's drift margin, in two halves
  assign slot_length = slot_short ? SHORT_SLOT_LENGTH - {1'b0, slot_span_low_reg} :
      SLOT_LENGTH - {{(SLOT_W - DRIFT_W) {1'b0}}, slot_drift_reg};

  always @(posedge clk) begin
    slot_low_reg <= {1'b0, slot_end_reg[HALF_W-1:0]} + {{(HALF_W + 1 - SLOT_W) {1'b0}}, slot_length};
    slot_end_high_reg <= slot_end_reg[INDEX_W-1:HALF_W];
    slot_limit_reg <= {
      slot_end_high_reg + {{(HALF_W - 1) {1'b0}}, slot_low_reg[HALF_W]}, slot_low_reg[HALF_W-1:0]
    };
  end

  // Subtract the sample index from the slot end, in two halves
  always @(posedge clk) begin
    room_low_reg        <= {1'b0, slot_limit_reg[HALF_W-1:0]} - {1'b0, sample_index[HALF_W-1:0]};
    room_limit_high_reg <= slot_limit_reg[INDEX_W-1:HALF_W];
    room_index_high_reg <= sample_index[INDEX_W-1:HALF_W];
  end

  assign room_high = room_limit_high_reg - room_index_high_reg -
      {{(HALF_W - 1) {1'b0}}, room_low_reg[HALF_W]};

  // Clamp the room to the range that a switch can use
  // The room lags the index by two clocks, so the accepts of those clocks
  // are kept beside it.
  assign room_clamped = room_high[HALF_W-1] ? ROOM_PASSED :
      (|{room_high, room_low_reg[HALF_W-1:ROOM_CUT]}) ? ROOM_MAX :
      {1'b0, room_low_reg[ROOM_CUT-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      room_accept_reg  <= 1'b0;
      room_accepts_reg <= 2'd0;
    end else begin
      room_accept_reg  <= accept;
      room_accepts_reg <= {1'b0, room_accept_reg} + {1'b0, accept};
    end
  end

  always @(posedge clk) begin
    room_reg <= room_clamped;
  end

  // Fit the switch and settling before the slot end
  assign slack = {room_reg[ROOM_W-1], room_reg} - {{(SLACK_W - 2) {1'b0}}, room_accepts_reg} -
      {{(SLACK_W - DELAY_W) {1'b0}}, cfg_new[`PVL_CFG_GAIN_DELAY]} -
      {{(SLACK_W - DELAY_W) {1'b0}}, cfg_new[`PVL_CFG_SETTLE]};
  assign slot_ok = !slack[SLACK_W-1] && ((slack != {SLACK_W{1'b0}}) || !accept);

  // Keep or drop the wanted AGC code
  // A wanted code that no longer fits its slot is dropped, so a late step can
  // never reach the next frame's preamble.
  assign agc_wanted = agc_want_reg != m_gain_code;

  always @(posedge clk) begin
    if (!rst_n) begin
      agc_want_reg <= {GAIN_W{1'b0}};
    end else if (!agc_enable || flush || frame_start || (agc_wanted && !slot_ok)) begin
      agc_want_reg <= m_gain_code;
    end else if (verdict_valid_reg && !switch_pending_reg && !m_gain_apply && !agc_wanted && rx_enable) begin
      agc_want_reg <= (stepped_code < min_code) ? min_code :
          (stepped_code > max_code) ? max_code : stepped_code;
    end
  end

  // Issue a change in a gap
  // An AGC step waits out a clock that can change cfg_new, so the slot test
  // sees the GAIN_DELAY and SETTLE of the strobe clock.
  assign want_code = agc_enable ? agc_want_reg : cfg_new[`PVL_CFG_MANUAL_CODE];
  assign agc_blocked = agc_enable && (!slot_ok || !rx_enable || flush || frame_start || commit_take);
  assign issue = gap_open && !switch_pending_reg && !m_gain_apply && (want_code != m_gain_code) &&
      !agc_blocked;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_gain_apply <= 1'b0;
      m_gain_code  <= {GAIN_W{1'b0}};
    end else begin
      m_gain_apply <= issue;
      if (issue) begin
        m_gain_code <= want_code;
      end
    end
  end

endmodule
