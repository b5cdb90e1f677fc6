// Frame sequencer
`include "pvl_defs.vh"

module pvl_seq #(
    parameter ACO_BUILD = 0
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       rx_enable,
    input  wire                       cfg_epoch,
    input  wire [   `PVL_INDEX_W-1:0] afe_index,
    input  wire                       afe_valid,
    // Only the epoch of the LUT output is needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `PVL_INDEX_W-1:0] lin_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       lin_valid,
    input  wire                       lin_epoch,
    input  wire                       det_busy,
    input  wire                       cand_valid,
    input  wire [   `PVL_INDEX_W-1:0] cand_boundary,
    input  wire [`PVL_TIMEBASE_W-1:0] cand_timestamp,
    input  wire                       hdr_llr_valid,
    input  wire [     `PVL_LLR_W-1:0] hdr_llr,
    input  wire [                5:0] hdr_llr_index,
    input  wire                       hdr_llr_last,
    input  wire                       dm_valid,
    input  wire                       dm_last,
    // Only the frame, type and symbol fields of the tag are needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `PVL_STAG_W-1:0] dm_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       fine_valid,
    input  wire [               15:0] fine_offset,
    input  wire [               15:0] fine_rate,
    input  wire [                1:0] fine_frame,
    input  wire                       ev_llr_drop,
    input  wire                       llr_idle,
    input  wire                       rpt_idle,
    output wire                       gap_open,
    output wire                       commit_drained,
    output wire                       frame_start,
    output wire [   `PVL_INDEX_W-1:0] frame_boundary,
    output wire [                1:0] frame_id,
    output wire                       frame_end,
    output wire [   `PVL_INDEX_W-1:0] frame_end_index,
    output wire                       hdr_done,
    output wire                       hdr_ok,
    output wire [  `PVL_HDR_BITS-1:0] hdr_bits,
    output wire                       rs_stop,
    output wire                       fr_valid,
    output wire [               15:0] fr_status,
    output wire [`PVL_TIMEBASE_W-1:0] fr_timestamp,
    output wire [   `PVL_INDEX_W-1:0] fr_boundary,
    output wire [               15:0] fr_fine,
    output wire [               15:0] fr_rate,
    output wire [  `PVL_HDR_BITS-1:0] fr_header,
    output wire                       seq_busy,
    output wire                       ev_frame_ok,
    output wire                       ev_hdr_err,
    output wire                       ev_cand_drop
);

  localparam integer NUM_RECORDS = 4;
  localparam integer ID_W = 2;
  localparam integer INDEX_W = `PVL_INDEX_W;
  localparam integer HALF_W = INDEX_W / 2;
  localparam integer STAMP_W = `PVL_TIMEBASE_W;
  localparam integer HDR_W = `PVL_HDR_BITS;
  localparam integer STATUS_W = 7;
  localparam integer SYMBOL_W = `PVL_SYMNUM_W;
  localparam integer OFFSET_W = 22;
  localparam integer HOLD_W = 5;
  localparam [2:0] MAX_IN_FLIGHT = 3'd2;

  // Header sums wide enough for the copies of one build
  localparam integer HDR_SUM_W = (ACO_BUILD != 0) ? 10 : 11;

  // Record states
  localparam [1:0] REC_FREE = 2'd0;
  localparam [1:0] REC_ACTIVE = 2'd1;
  localparam [1:0] REC_DONE = 2'd2;

  // Offsets from the first training body
  localparam [OFFSET_W-1:0] HDR_BODY_END = 22'd4288;
  localparam [HALF_W-1:0] HDR_DEADLINE = 16'd9216;
  localparam [HOLD_W-1:0] END_HOLD_LAST = 5'd31;

  // Status bits
  localparam [STATUS_W-1:0] ST_HDR_OK = 7'b0000001 << `PVL_ST_HDR_OK;
  localparam [STATUS_W-1:0] ST_CRC_ERR = 7'b0000001 << `PVL_ST_CRC_ERR;
  localparam [STATUS_W-1:0] ST_FIELD_ERR = 7'b0000001 << `PVL_ST_FIELD_ERR;
  localparam [STATUS_W-1:0] ST_LLR_DROP = 7'b0000001 << `PVL_ST_LLR_DROP;
  localparam [STATUS_W-1:0] ST_ABORTED = 7'b0000001 << `PVL_ST_ABORTED;
  localparam [STATUS_W-1:0] ST_HDR_TIMEOUT = 7'b0000001 << `PVL_ST_HDR_TIMEOUT;

  integer                   i;
  integer                   age;

  // Frame records
  reg     [            1:0] rec_state_reg       [0:NUM_RECORDS-1];
  reg                       rec_hdr_known_reg   [0:NUM_RECORDS-1];
  reg                       rec_hdr_good_reg    [0:NUM_RECORDS-1];
  reg                       rec_holding_reg     [0:NUM_RECORDS-1];
  reg     [     HOLD_W-1:0] rec_hold_reg        [0:NUM_RECORDS-1];
  reg     [   STATUS_W-1:0] rec_status_reg      [0:NUM_RECORDS-1];
  reg     [    INDEX_W-1:0] rec_boundary_reg    [0:NUM_RECORDS-1];
  reg     [    INDEX_W-1:0] rec_deadline_reg    [0:NUM_RECORDS-1];
  reg     [    STAMP_W-1:0] rec_timestamp_reg   [0:NUM_RECORDS-1];
  reg     [           15:0] rec_fine_reg        [0:NUM_RECORDS-1];
  reg     [           15:0] rec_rate_reg        [0:NUM_RECORDS-1];
  reg     [      HDR_W-1:0] rec_header_reg      [0:NUM_RECORDS-1];
  reg     [   SYMBOL_W-1:0] rec_last_sym_reg    [0:NUM_RECORDS-1];
  reg     [       ID_W-1:0] next_id_reg;

  // Search the records oldest first
  reg     [       ID_W-1:0] age_id;
  reg     [       ID_W-1:0] header_target;
  reg                       header_target_valid;
  reg     [       ID_W-1:0] drop_target;
  reg                       drop_target_valid;
  reg     [       ID_W-1:0] report_pick;
  reg                       report_pick_valid;
  reg     [NUM_RECORDS-1:0] in_use;
  reg     [            2:0] in_use_count;
  reg                       oldest_seen;

  always @(*) begin
    header_target       = {ID_W{1'b0}};
    header_target_valid = 1'b0;
    drop_target         = {ID_W{1'b0}};
    drop_target_valid   = 1'b0;
    report_pick         = {ID_W{1'b0}};
    report_pick_valid   = 1'b0;
    in_use              = {NUM_RECORDS{1'b0}};
    in_use_count        = 3'd0;
    oldest_seen         = 1'b0;
    for (age = 0; age < NUM_RECORDS; age = age + 1) begin
      age_id = next_id_reg + age[ID_W-1:0];
      if (rec_state_reg[age_id] == REC_ACTIVE && !rec_hdr_known_reg[age_id] && !header_target_valid) begin
        header_target       = age_id;
        header_target_valid = 1'b1;
      end
      if (rec_state_reg[age_id] == REC_ACTIVE && rec_hdr_good_reg[age_id] && !drop_target_valid) begin
        drop_target       = age_id;
        drop_target_valid = 1'b1;
      end
      // Report strictly in the order the records were opened
      if (rec_state_reg[age_id] != REC_FREE && !oldest_seen) begin
        oldest_seen       = 1'b1;
        report_pick       = age_id;
        report_pick_valid = rec_state_reg[age_id] == REC_DONE;
      end
      if (rec_state_reg[age] != REC_FREE) begin
        in_use[age]  = 1'b1;
        in_use_count = in_use_count + 3'd1;
      end
    end
  end

  // Candidate check, two clocks
  reg c1_valid_reg;
  reg [INDEX_W-1:0] c1_boundary_reg;
  reg [STAMP_W-1:0] c1_timestamp_reg;
  reg [HALF_W:0] c1_diff_low_reg;
  reg [HALF_W-1:0] c1_limit_high_reg;
  reg c1_span_set_reg;
  reg [HALF_W:0] c1_end_low_reg;
  reg [HALF_W:0] c1_deadline_low_reg;
  reg c2_valid_reg;
  reg [INDEX_W-1:0] c2_boundary_reg;
  reg [STAMP_W-1:0] c2_timestamp_reg;
  reg c2_inside_reg;
  reg [INDEX_W-1:0] c2_limit_reg;
  reg [INDEX_W-1:0] c2_deadline_reg;
  reg span_set_reg;
  reg [INDEX_W-1:0] span_limit_reg;
  reg [ID_W-1:0] span_id_reg;

  wire [HALF_W-1:0] c1_diff_high = c1_boundary_reg[INDEX_W-1:HALF_W] - c1_limit_high_reg -
      {{(HALF_W - 1) {1'b0}}, c1_diff_low_reg[HALF_W]};
  wire [HALF_W-1:0] c1_end_high = c1_boundary_reg[INDEX_W-1:HALF_W] +
      {{(HALF_W - 1) {1'b0}}, c1_end_low_reg[HALF_W]};
  wire [HALF_W-1:0] c1_deadline_high = c1_boundary_reg[INDEX_W-1:HALF_W] +
      {{(HALF_W - 1) {1'b0}}, c1_deadline_low_reg[HALF_W]};

  wire record_free = in_use_count < MAX_IN_FLIGHT && rec_state_reg[next_id_reg] == REC_FREE;
  wire admissible = c2_valid_reg && !c2_inside_reg && rx_enable && !flush;
  wire accept = admissible && record_free;
  wire cand_drop = admissible && !record_free;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      c1_valid_reg <= 1'b0;
      c2_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= cand_valid;
      c2_valid_reg <= c1_valid_reg;
    end
  end

  always @(posedge clk) begin
    c1_boundary_reg   <= cand_boundary;
    c1_timestamp_reg  <= cand_timestamp;
    c1_diff_low_reg   <= {1'b0, cand_boundary[HALF_W-1:0]} - {1'b0, span_limit_reg[HALF_W-1:0]};
    c1_limit_high_reg <= span_limit_reg[INDEX_W-1:HALF_W];
    c1_end_low_reg    <= {1'b0, cand_boundary[HALF_W-1:0]} + {1'b0, HDR_BODY_END[HALF_W-1:0]};
    c1_deadline_low_reg <= {1'b0, cand_boundary[HALF_W-1:0]} + {1'b0, HDR_DEADLINE};
    c2_boundary_reg   <= c1_boundary_reg;
    c2_timestamp_reg  <= c1_timestamp_reg;
    c2_limit_reg      <= {c1_end_high, c1_end_low_reg[HALF_W-1:0]};
    c2_deadline_reg   <= {c1_deadline_high, c1_deadline_low_reg[HALF_W-1:0]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      c1_span_set_reg <= 1'b0;
      c2_inside_reg   <= 1'b0;
    end else begin
      c1_span_set_reg <= span_set_reg;
      c2_inside_reg   <= c1_span_set_reg && c1_diff_high[HALF_W-1];
    end
  end

  // Header deadline of the oldest record that waits for its header
  reg               deadline_valid_reg;
  reg [   ID_W-1:0] deadline_id_reg;
  reg [INDEX_W-1:0] deadline_index_reg;
  reg               d1_valid_reg;
  reg [   ID_W-1:0] d1_id_reg;
  reg [   HALF_W:0] d1_diff_low_reg;
  reg [ HALF_W-1:0] d1_index_high_reg;
  reg [ HALF_W-1:0] d1_deadline_high_reg;
  reg               timeout_reg;
  reg [   ID_W-1:0] timeout_id_reg;
  wire              decode_done;
  wire              timeout_fire;

  wire [HALF_W-1:0] d1_diff_high = d1_index_high_reg - d1_deadline_high_reg -
      {{(HALF_W - 1) {1'b0}}, d1_diff_low_reg[HALF_W]};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      deadline_valid_reg <= 1'b0;
      d1_valid_reg       <= 1'b0;
      timeout_reg        <= 1'b0;
    end else begin
      deadline_valid_reg <= header_target_valid;
      d1_valid_reg       <= afe_valid && deadline_valid_reg;
      timeout_reg        <= d1_valid_reg && !d1_diff_high[HALF_W-1];
    end
  end

  always @(posedge clk) begin
    deadline_id_reg      <= header_target;
    deadline_index_reg   <= rec_deadline_reg[header_target];
    d1_id_reg            <= deadline_id_reg;
    d1_diff_low_reg      <= {1'b0, afe_index[HALF_W-1:0]} - {1'b0, deadline_index_reg[HALF_W-1:0]};
    d1_index_high_reg    <= afe_index[INDEX_W-1:HALF_W];
    d1_deadline_high_reg <= deadline_index_reg[INDEX_W-1:HALF_W];
    timeout_id_reg       <= d1_id_reg;
  end

  // A decision in the clock of the deadline wins
  assign timeout_fire = timeout_reg && header_target_valid && header_target == timeout_id_reg &&
      !decode_done && !flush;

  // Header decoder
  wire             decode_ok;
  wire             decode_crc_error;
  wire             decode_field_error;
  wire [HDR_W-1:0] decode_bits;

  pvl_hdr_decode #(
      .SUM_W(HDR_SUM_W)
  ) u_hdr_decode (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .s_abort      (timeout_fire),
      .s_valid      (hdr_llr_valid && header_target_valid),
      .s_llr        (hdr_llr),
      .s_index      (hdr_llr_index),
      .s_last       (hdr_llr_last),
      .m_done       (decode_done),
      .m_ok         (decode_ok),
      .m_crc_error  (decode_crc_error),
      .m_field_error(decode_field_error),
      .m_bits       (decode_bits)
  );

  wire [SYMBOL_W-1:0] decode_nsym = decode_bits[53:43];
  wire [STATUS_W-1:0] decode_status = (decode_ok ? ST_HDR_OK : {STATUS_W{1'b0}}) |
      (decode_crc_error ? ST_CRC_ERR : {STATUS_W{1'b0}}) |
      (decode_field_error ? ST_FIELD_ERR : {STATUS_W{1'b0}});

  // Frame end index, three clocks after the decision
  reg e1_valid_reg;
  reg e1_ok_reg;
  reg [ID_W-1:0] e1_id_reg;
  reg [OFFSET_W-1:0] e1_offset_reg;
  reg [INDEX_W-1:0] e1_boundary_reg;
  reg e2_valid_reg;
  reg e2_ok_reg;
  reg [ID_W-1:0] e2_id_reg;
  reg [HALF_W:0] e2_low_reg;
  reg [HALF_W-1:0] e2_boundary_high_reg;
  reg [OFFSET_W-HALF_W-1:0] e2_offset_high_reg;
  reg frame_end_reg;
  reg [INDEX_W-1:0] frame_end_index_reg;

  wire [HALF_W-1:0] e2_high = e2_boundary_high_reg +
      {{(INDEX_W - OFFSET_W) {1'b0}}, e2_offset_high_reg} +
      {{(HALF_W - 1) {1'b0}}, e2_low_reg[HALF_W]};
  wire [INDEX_W-1:0] e2_end_index = {e2_high, e2_low_reg[HALF_W-1:0]};

  // The AFE follows only the frame it started last, so the end of an older
  // frame is not sent once a newer one has been accepted.
  wire e2_newest = span_set_reg && e2_id_reg == span_id_reg && !accept;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      e1_valid_reg  <= 1'b0;
      e2_valid_reg  <= 1'b0;
      frame_end_reg <= 1'b0;
    end else begin
      e1_valid_reg  <= decode_done || timeout_fire;
      e2_valid_reg  <= e1_valid_reg;
      frame_end_reg <= e2_valid_reg && e2_newest;
    end
  end

  always @(posedge clk) begin
    e1_ok_reg       <= decode_ok;
    e1_id_reg       <= header_target;
    e1_boundary_reg <= rec_boundary_reg[header_target];
    if (decode_ok) begin
      e1_offset_reg <= HDR_BODY_END + {decode_nsym, 10'd0} + {5'd0, decode_nsym, 6'd0};
    end else begin
      e1_offset_reg <= HDR_BODY_END;
    end
    e2_ok_reg            <= e1_ok_reg;
    e2_id_reg            <= e1_id_reg;
    e2_low_reg           <= {1'b0, e1_boundary_reg[HALF_W-1:0]} + {1'b0, e1_offset_reg[HALF_W-1:0]};
    e2_boundary_high_reg <= e1_boundary_reg[INDEX_W-1:HALF_W];
    e2_offset_high_reg   <= e1_offset_reg[OFFSET_W-1:HALF_W];
    if (e2_valid_reg) begin
      frame_end_index_reg <= e2_end_index;
    end
  end

  // Frame end events
  wire dm_tag_data = dm_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA;
  wire [ID_W-1:0] dm_id = dm_tag[`PVL_STAG_FRAME];
  wire dm_frame_last = dm_valid && dm_last && dm_tag_data &&
      rec_state_reg[dm_id] == REC_ACTIVE && rec_hdr_good_reg[dm_id] && !rec_holding_reg[dm_id] &&
      dm_tag[`PVL_STAG_SYMBOL] == rec_last_sym_reg[dm_id];
  wire drop_hit = ev_llr_drop && drop_target_valid;

  // Record control state
  always @(posedge clk) begin
    if (!rst_n) begin
      next_id_reg <= {ID_W{1'b0}};
      for (i = 0; i < NUM_RECORDS; i = i + 1) begin
        rec_state_reg[i]     <= REC_FREE;
        rec_hdr_known_reg[i] <= 1'b0;
        rec_hdr_good_reg[i]  <= 1'b0;
        rec_holding_reg[i]   <= 1'b0;
        rec_hold_reg[i]      <= {HOLD_W{1'b0}};
        rec_status_reg[i]    <= {STATUS_W{1'b0}};
      end
    end else begin
      // Count down the end hold
      for (i = 0; i < NUM_RECORDS; i = i + 1) begin
        if (rec_state_reg[i] == REC_ACTIVE && rec_holding_reg[i]) begin
          rec_hold_reg[i] <= rec_hold_reg[i] - 1'b1;
          if (rec_hold_reg[i] == {HOLD_W{1'b0}}) begin
            rec_state_reg[i]   <= REC_DONE;
            rec_holding_reg[i] <= 1'b0;
          end
        end
      end

      // Open a record
      if (accept) begin
        rec_state_reg[next_id_reg]     <= REC_ACTIVE;
        rec_hdr_known_reg[next_id_reg] <= 1'b0;
        rec_hdr_good_reg[next_id_reg]  <= 1'b0;
        rec_holding_reg[next_id_reg]   <= 1'b0;
        rec_status_reg[next_id_reg]    <= {STATUS_W{1'b0}};
        next_id_reg                    <= next_id_reg + 1'b1;
      end

      // Record the header result
      if (decode_done && !flush) begin
        rec_hdr_known_reg[header_target] <= 1'b1;
        rec_hdr_good_reg[header_target]  <= decode_ok;
        rec_status_reg[header_target]    <= decode_status;
        if (!decode_ok) begin
          rec_holding_reg[header_target] <= 1'b1;
          rec_hold_reg[header_target]    <= END_HOLD_LAST;
        end
      end

      // End a record whose header missed its deadline
      if (timeout_fire) begin
        rec_hdr_known_reg[timeout_id_reg] <= 1'b1;
        rec_status_reg[timeout_id_reg]    <= ST_HDR_TIMEOUT;
        rec_holding_reg[timeout_id_reg]   <= 1'b1;
        rec_hold_reg[timeout_id_reg]      <= END_HOLD_LAST;
      end

      // Start the hold after the last data symbol
      if (dm_frame_last) begin
        rec_holding_reg[dm_id] <= 1'b1;
        rec_hold_reg[dm_id]    <= END_HOLD_LAST;
      end

      // End a dropped frame at once
      if (drop_hit) begin
        rec_state_reg[drop_target]   <= REC_DONE;
        rec_holding_reg[drop_target] <= 1'b0;
        rec_status_reg[drop_target]  <= rec_status_reg[drop_target] | ST_LLR_DROP;
      end

      // End every open frame on flush
      if (flush) begin
        for (i = 0; i < NUM_RECORDS; i = i + 1) begin
          if (rec_state_reg[i] == REC_ACTIVE) begin
            rec_state_reg[i]   <= REC_DONE;
            rec_holding_reg[i] <= 1'b0;
            rec_status_reg[i]  <= rec_status_reg[i] | ST_ABORTED;
          end
        end
      end

      // Release the record that reports
      if (report_pick_valid) begin
        rec_state_reg[report_pick] <= REC_FREE;
      end
    end
  end

  // Record contents
  always @(posedge clk) begin
    if (accept) begin
      rec_boundary_reg[next_id_reg]  <= c2_boundary_reg;
      rec_deadline_reg[next_id_reg]  <= c2_deadline_reg;
      rec_timestamp_reg[next_id_reg] <= c2_timestamp_reg;
      rec_fine_reg[next_id_reg]      <= 16'd0;
      rec_rate_reg[next_id_reg]      <= 16'd0;
      rec_header_reg[next_id_reg]    <= {HDR_W{1'b0}};
    end
    if (decode_done) begin
      rec_header_reg[header_target]   <= decode_bits;
      rec_last_sym_reg[header_target] <= decode_nsym - 1'b1;
    end
    // Every fine offset of an open record replaces the one before
    if (fine_valid && rec_state_reg[fine_frame] == REC_ACTIVE) begin
      rec_fine_reg[fine_frame] <= fine_offset;
      rec_rate_reg[fine_frame] <= fine_rate;
    end
  end

  // Frame start and span
  reg               frame_start_reg;
  reg [INDEX_W-1:0] frame_boundary_reg;
  reg [   ID_W-1:0] frame_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_start_reg <= 1'b0;
      frame_id_reg    <= {ID_W{1'b0}};
      span_set_reg    <= 1'b0;
      span_id_reg     <= {ID_W{1'b0}};
    end else begin
      frame_start_reg <= accept;
      if (accept) begin
        frame_id_reg <= next_id_reg;
      end
      if (flush) begin
        span_set_reg <= 1'b0;
      end else if (accept) begin
        span_set_reg <= 1'b1;
        span_id_reg  <= next_id_reg;
      end else if (drop_hit && drop_target == span_id_reg) begin
        span_set_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      frame_boundary_reg <= c2_boundary_reg;
      span_limit_reg     <= c2_limit_reg;
    end else if (e2_valid_reg && e2_ok_reg && e2_id_reg == span_id_reg) begin
      span_limit_reg <= e2_end_index;
    end
  end

  // Gap, busy and commit drain
  wire header_fail = (decode_done && !decode_ok) || timeout_fire;

  pvl_seq_gap u_gap (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .rx_enable     (rx_enable),
      .cfg_epoch     (cfg_epoch),
      .afe_valid     (afe_valid),
      .afe_index     (afe_index),
      .lin_valid     (lin_valid),
      .lin_epoch     (lin_epoch),
      .det_busy      (det_busy),
      .llr_idle      (llr_idle),
      .rpt_idle      (rpt_idle),
      .s_candidate   (cand_valid || c1_valid_reg || c2_valid_reg),
      .s_accept      (accept),
      .s_accept_id   (next_id_reg),
      .s_fail        (header_fail),
      .s_fail_id     (header_target),
      .s_drop        (drop_hit),
      .s_drop_id     (drop_target),
      .s_end_valid   (e2_valid_reg && e2_ok_reg),
      .s_end_id      (e2_id_reg),
      .s_end_index   (e2_end_index),
      .in_use        (in_use),
      .gap_open      (gap_open),
      .seq_busy      (seq_busy),
      .commit_drained(commit_drained)
  );

  // Frame report
  reg                fr_valid_reg;
  reg [STATUS_W-1:0] fr_status_reg;
  reg [ STAMP_W-1:0] fr_timestamp_reg;
  reg [ INDEX_W-1:0] fr_boundary_reg;
  reg [        15:0] fr_fine_reg;
  reg [        15:0] fr_rate_reg;
  reg [   HDR_W-1:0] fr_header_reg;
  reg                rs_stop_reg;
  reg                cand_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fr_valid_reg  <= 1'b0;
      rs_stop_reg   <= 1'b0;
      cand_drop_reg <= 1'b0;
    end else begin
      fr_valid_reg  <= report_pick_valid;
      rs_stop_reg   <= ev_llr_drop;
      cand_drop_reg <= cand_drop;
    end
  end

  always @(posedge clk) begin
    if (report_pick_valid) begin
      fr_status_reg    <= rec_status_reg[report_pick];
      fr_timestamp_reg <= rec_timestamp_reg[report_pick];
      fr_boundary_reg  <= rec_boundary_reg[report_pick];
      fr_fine_reg      <= rec_fine_reg[report_pick];
      fr_rate_reg      <= rec_rate_reg[report_pick];
      fr_header_reg    <= rec_header_reg[report_pick];
    end
  end

  assign frame_start     = frame_start_reg;
  assign frame_boundary  = frame_boundary_reg;
  assign frame_id        = frame_id_reg;
  assign frame_end       = frame_end_reg;
  assign frame_end_index = frame_end_index_reg;
  assign hdr_done        = decode_done;
  assign hdr_ok          = decode_ok;
  assign hdr_bits        = decode_bits;
  assign rs_stop         = rs_stop_reg;
  assign fr_valid        = fr_valid_reg;
  assign fr_status       = {{(16 - STATUS_W) {1'b0}}, fr_status_reg};
  assign fr_timestamp    = fr_timestamp_reg;
  assign fr_boundary     = fr_boundary_reg;
  assign fr_fine         = fr_fine_reg;
  assign fr_rate         = fr_rate_reg;
  assign fr_header       = fr_header_reg;
  assign ev_frame_ok     = decode_done && decode_ok;
  assign ev_hdr_err      = header_fail;
  assign ev_cand_drop    = cand_drop_reg;

endmodule
