// Frame record ownership and frame end bound proof harness
`include "pvl_defs.vh"

module pvl_seq_formal #(
    parameter ACO_BUILD = 0
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       flush,
    input wire                       rx_enable,
    input wire                       cfg_epoch,
    input wire [   `PVL_INDEX_W-1:0] afe_index,
    input wire                       afe_valid,
    input wire                       lin_valid,
    input wire                       lin_epoch,
    input wire                       det_busy,
    input wire                       cand_valid,
    input wire [   `PVL_INDEX_W-1:0] cand_boundary,
    input wire [`PVL_TIMEBASE_W-1:0] cand_timestamp,
    input wire                       hdr_llr_valid,
    input wire [     `PVL_LLR_W-1:0] hdr_llr,
    input wire [                5:0] hdr_llr_index,
    input wire                       hdr_llr_last,
    input wire                       dm_valid,
    input wire                       dm_last,
    input wire [    `PVL_STAG_W-1:0] dm_tag,
    input wire                       fine_valid,
    input wire [               15:0] fine_offset,
    input wire [                1:0] fine_frame,
    input wire                       ev_llr_drop,
    input wire                       llr_idle,
    input wire                       rpt_idle
);

  localparam INDEX_W = `PVL_INDEX_W;
  localparam [INDEX_W-1:0] HDR_DEADLINE = 32'd9216;
  localparam [1:0] REC_FREE = 2'd0;
  localparam [1:0] REC_ACTIVE = 2'd1;

  wire               frame_start;
  wire [INDEX_W-1:0] frame_boundary;
  wire [        1:0] frame_id;
  wire               hdr_done;
  wire               hdr_ok;
  wire [       63:0] hdr_bits;
  wire               fr_valid;
  wire [INDEX_W-1:0] fr_boundary;

  pvl_seq #(
      .ACO_BUILD(ACO_BUILD)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .rx_enable      (rx_enable),
      .cfg_epoch      (cfg_epoch),
      .afe_index      (afe_index),
      .afe_valid      (afe_valid),
      .lin_index      (afe_index),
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
      .fine_frame     (fine_frame),
      .ev_llr_drop    (ev_llr_drop),
      .llr_idle       (llr_idle),
      .rpt_idle       (rpt_idle),
      .gap_open       (),
      .commit_drained (),
      .frame_start    (frame_start),
      .frame_boundary (frame_boundary),
      .frame_id       (frame_id),
      .frame_end      (),
      .frame_end_index(),
      .hdr_done       (hdr_done),
      .hdr_ok         (hdr_ok),
      .hdr_bits       (hdr_bits),
      .rs_stop        (),
      .fr_valid       (fr_valid),
      .fr_status      (),
      .fr_timestamp   (),
      .fr_boundary    (fr_boundary),
      .fr_fine        (),
      .fr_header      (),
      .seq_busy       (),
      .ev_frame_ok    (),
      .ev_hdr_err     (),
      .ev_cand_drop   ()
  );

  // Start in reset, then run
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Decoder rules: a decision goes to the record that waits for its header,
  // never in a flush or an abort, with one result
  always @(*) begin
    if (hdr_done) begin
      assume (u_dut.header_target_valid && !flush && !u_dut.timeout_fire);
      assume (!(hdr_ok && (u_dut.decode_crc_error || u_dut.decode_field_error)));
      assume (hdr_ok || u_dut.decode_crc_error || u_dut.decode_field_error);
    end
  end

  // The AFE index counts the samples
  reg [INDEX_W-1:0] index_next_reg;

  always @(posedge clk) begin
    index_next_reg <= afe_index + {{(INDEX_W - 1) {1'b0}}, afe_valid};
  end

  always @(*) begin
    if (started_reg) assume (afe_index == index_next_reg);
  end

  // Detection reports a boundary at most 2^14 samples before the current sample
  wire [INDEX_W-1:0] cand_age = afe_index - cand_boundary;

  always @(*) begin
    if (cand_valid) assume (cand_age < 32'd16384);
  end

  // Detection gives one candidate for each preamble, so two are never closer than three clocks
  reg [1:0] cand_recent_reg = 2'd0;

  always @(posedge clk) begin
    cand_recent_reg <= {cand_recent_reg[0], cand_valid};
  end

  always @(*) begin
    if (cand_recent_reg != 2'd0) assume (!cand_valid);
  end

  // Watch one record, chosen by its unset start value
  reg [1:0] watch_id;

  always @(posedge clk) begin
    watch_id <= watch_id;
  end

  // Ghost owner of each record, set at open and cleared at release
  reg [3:0] owned_reg = 4'd0;
  wire      open = u_dut.accept;
  wire [1:0] open_id = u_dut.next_id_reg;
  wire      release_now = u_dut.report_pick_valid;
  wire [1:0] release_id = u_dut.report_pick;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= 4'd0;
    end else begin
      if (release_now) owned_reg[release_id] <= 1'b0;
      if (open) owned_reg[open_id] <= 1'b1;
    end
  end

`ifdef SEQ_OWN
  // Open a free record only, and release an owned one exactly once
  always @(*) begin
    if (rst_n && started_reg) begin
      if (open) assert (!owned_reg[open_id] && u_dut.rec_state_reg[open_id] == REC_FREE);
      if (release_now) assert (owned_reg[release_id]);
      if (open && release_now) assert (open_id != release_id);
      assert (owned_reg[watch_id] == (u_dut.rec_state_reg[watch_id] != REC_FREE));
    end
  end

  // The watched record keeps the boundary of its own frame until its report
  reg               watch_open_reg = 1'b0;
  reg [INDEX_W-1:0] watch_boundary_reg;
  reg               watch_report_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_open_reg   <= 1'b0;
      watch_report_reg <= 1'b0;
    end else begin
      watch_report_reg <= release_now && release_id == watch_id && watch_open_reg;
      if (release_now && release_id == watch_id) watch_open_reg <= 1'b0;
      if (open && open_id == watch_id) begin
        watch_open_reg     <= 1'b1;
        watch_boundary_reg <= u_dut.c2_boundary_reg;
      end
    end
  end

  always @(*) begin
    if (rst_n && started_reg) begin
      if (watch_open_reg) assert (u_dut.rec_boundary_reg[watch_id] == watch_boundary_reg);
      if (watch_report_reg) assert (fr_valid && fr_boundary == watch_boundary_reg);
    end
  end

`endif

`ifdef SEQ_BOUND
  // Deadline of the watched frame, from the boundary B at its start
  reg               watch_started_reg = 1'b0;
  reg [INDEX_W-1:0] watch_deadline_reg;
  reg               past_deadline_reg = 1'b0;
  reg [        2:0] deadline_clocks_reg = 3'd0;
  wire              watch_active = u_dut.rec_state_reg[watch_id] == REC_ACTIVE;
  wire              watch_pending = watch_active && !u_dut.rec_hdr_known_reg[watch_id];

  always @(posedge clk) begin
    if (!rst_n || !watch_active) begin
      watch_started_reg <= 1'b0;
    end else if (frame_start && frame_id == watch_id) begin
      watch_started_reg  <= 1'b1;
      watch_deadline_reg <= frame_boundary + HDR_DEADLINE;
    end
  end

  // The deadline sample of the watched frame, once it is the oldest frame
  // that waits for its header; the oldest frame reaches its deadline first,
  // because a frame starts only after the header of the one before
  wire watch_target = u_dut.header_target_valid && u_dut.header_target == watch_id
      && u_dut.deadline_valid_reg && u_dut.deadline_id_reg == watch_id;

  always @(posedge clk) begin
    if (!rst_n || !watch_pending || flush) begin
      past_deadline_reg   <= 1'b0;
      deadline_clocks_reg <= 3'd0;
    end else if (past_deadline_reg) begin
      if (deadline_clocks_reg != 3'd7) deadline_clocks_reg <= deadline_clocks_reg + 3'd1;
    end else if (watch_started_reg && watch_target && afe_valid && afe_index == watch_deadline_reg) begin
      past_deadline_reg   <= 1'b1;
      deadline_clocks_reg <= 3'd0;
    end
  end

  // Last data symbol of the watched frame, from its decoded header
  reg        watch_header_reg = 1'b0;
  reg [10:0] watch_last_reg;
  reg        after_last_reg = 1'b0;
  reg [ 5:0] last_clocks_reg = 6'd0;
  wire       watch_last_symbol = dm_valid && dm_last && dm_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA
      && dm_tag[`PVL_STAG_FRAME] == watch_id && dm_tag[`PVL_STAG_SYMBOL] == watch_last_reg;

  always @(posedge clk) begin
    if (!rst_n || !watch_active) begin
      watch_header_reg <= 1'b0;
    end else if (hdr_done && u_dut.header_target == watch_id) begin
      watch_header_reg <= hdr_ok;
      watch_last_reg   <= hdr_bits[53:43] - 11'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !watch_active || flush) begin
      after_last_reg  <= 1'b0;
      last_clocks_reg <= 6'd0;
    end else if (after_last_reg) begin
      if (last_clocks_reg != 6'd63) last_clocks_reg <= last_clocks_reg + 6'd1;
    end else if (watch_header_reg && watch_last_symbol) begin
      after_last_reg  <= 1'b1;
      last_clocks_reg <= 6'd0;
    end
  end

  // End the frame within two clocks of its header deadline sample, and
  // within 33 clocks of its last data symbol
  always @(*) begin
    if (rst_n && started_reg) begin
      if (past_deadline_reg && watch_pending) assert (deadline_clocks_reg < 3'd2);
      if (after_last_reg && watch_active) assert (last_clocks_reg < 6'd33);
    end
  end

  // Tie the watched frame to the sequencer's own deadline pipeline and end
  // hold, so the bound is inductive
  wire [15:0] d1_diff_high = u_dut.d1_diff_high;

  integer record;

  always @(*) begin
    if (rst_n && started_reg) begin
      assert (u_dut.in_use_count <= 3'd2);
      if (u_dut.rec_state_reg[u_dut.next_id_reg-2'd1] == REC_FREE) begin
        assert (u_dut.rec_state_reg[u_dut.next_id_reg-2'd2] == REC_FREE);
      end
      for (record = 0; record < 4; record = record + 1) begin
        assert (u_dut.rec_state_reg[record] != 2'd3);
        if (u_dut.rec_hdr_good_reg[record]) assert (u_dut.rec_hdr_known_reg[record]);
        if (u_dut.rec_state_reg[record] != REC_FREE) begin
          assert (record[1:0] == u_dut.next_id_reg - 2'd1 || record[1:0] == u_dut.next_id_reg - 2'd2);
        end
      end
      if (watch_started_reg) assert (watch_deadline_reg == u_dut.rec_deadline_reg[watch_id]);
      if (u_dut.deadline_valid_reg) begin
        assert (u_dut.deadline_index_reg == u_dut.rec_deadline_reg[u_dut.deadline_id_reg]);
      end
      if (past_deadline_reg && watch_pending) begin
        assert (u_dut.header_target_valid && u_dut.header_target == watch_id);
        if (deadline_clocks_reg == 3'd0) begin
          assert (u_dut.d1_valid_reg && u_dut.d1_id_reg == watch_id && !d1_diff_high[15]);
        end
        if (deadline_clocks_reg == 3'd1) begin
          assert (u_dut.timeout_reg && u_dut.timeout_id_reg == watch_id);
        end
      end
      if (watch_header_reg && watch_active) begin
        assert (u_dut.rec_hdr_good_reg[watch_id] && u_dut.rec_hdr_known_reg[watch_id]);
        assert (u_dut.rec_last_sym_reg[watch_id] == watch_last_reg);
      end
      if (after_last_reg && watch_active) begin
        assert (watch_header_reg);
        assert (u_dut.rec_holding_reg[watch_id]);
        assert ({1'b0, u_dut.rec_hold_reg[watch_id]} + last_clocks_reg <= 6'd31);
      end
    end
  end
`endif

`ifdef SEQ_ORDER
  // Deadline order: of two frames that wait for their headers, the younger
  // one's deadline lies at least the header body end (4,288 samples) after the
  // older one's, in the signed modular sense of the deadline comparison, so
  // the oldest waiting frame reaches its deadline first
  localparam [INDEX_W-1:0] HDR_BODY_END = 32'd4288;

  wire [1:0] newer_id = u_dut.next_id_reg - 2'd1;
  wire [1:0] older_id = u_dut.next_id_reg - 2'd2;
  wire       newer_waits = u_dut.rec_state_reg[newer_id] == REC_ACTIVE && !u_dut.rec_hdr_known_reg[newer_id];
  wire       older_waits = u_dut.rec_state_reg[older_id] == REC_ACTIVE && !u_dut.rec_hdr_known_reg[older_id];
  wire [INDEX_W-1:0] deadline_step = u_dut.rec_deadline_reg[newer_id] - u_dut.rec_deadline_reg[older_id]
      - HDR_BODY_END;

  always @(*) begin
    if (rst_n && started_reg) begin
      if (newer_waits && older_waits) assert (!deadline_step[INDEX_W-1]);
    end
  end

  // Tie the waiting frames to their records and to the candidate check's
  // span, so the order is inductive
  integer record;

  always @(*) begin
    if (rst_n && started_reg) begin
      assert (u_dut.in_use_count <= 3'd2);
      if (u_dut.rec_state_reg[newer_id] == REC_FREE) assert (u_dut.rec_state_reg[older_id] == REC_FREE);
      for (record = 0; record < 4; record = record + 1) begin
        assert (u_dut.rec_state_reg[record] != 2'd3);
        if (u_dut.rec_state_reg[record] != REC_FREE) assert (record[1:0] == newer_id || record[1:0] == older_id);
        if (u_dut.rec_state_reg[record] == REC_ACTIVE && !u_dut.rec_hdr_known_reg[record]) begin
          assert (u_dut.rec_deadline_reg[record] == u_dut.rec_boundary_reg[record] + HDR_DEADLINE);
        end
      end
      assert (cand_recent_reg != 2'b11);
      if (u_dut.c1_valid_reg) assert (cand_recent_reg[0]);
      if (u_dut.c2_valid_reg) assert (cand_recent_reg[1]);
      if (newer_waits) begin
        assert (u_dut.span_set_reg && u_dut.span_id_reg == newer_id);
        assert (u_dut.span_limit_reg == u_dut.rec_boundary_reg[newer_id] + HDR_BODY_END);
      end
    end
  end
`endif

`ifdef SEQ_GAP
  // The receiver is disabled only together with a flush
  always @(*) begin
    if (!rx_enable) assume (flush);
  end

  // Frame in flight at the ADC: from its candidate to its end index, unless
  // its header fails, it is dropped or flushed
  reg               recent_cand_reg = 1'b0;
  reg [        1:0] cand_age_reg = 2'd0;
  reg               in_flight_reg = 1'b0;
  reg [        1:0] flight_id_reg;
  reg               end_known_reg = 1'b0;
  reg [INDEX_W-1:0] end_index_reg;
  wire [INDEX_W-1:0] end_lead = afe_index - end_index_reg;
  wire              flight_fail = (u_dut.header_fail && u_dut.header_target == flight_id_reg)
      || (u_dut.drop_hit && u_dut.drop_target == flight_id_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_flight_reg   <= 1'b0;
      end_known_reg   <= 1'b0;
      cand_age_reg    <= 2'd0;
    end else begin
      cand_age_reg <= cand_valid ? 2'd3 : (cand_age_reg != 2'd0 ? cand_age_reg - 2'd1 : 2'd0);
      if (u_dut.accept) begin
        in_flight_reg <= 1'b1;
        flight_id_reg <= u_dut.next_id_reg;
        end_known_reg <= 1'b0;
      end else begin
        if (u_dut.e2_valid_reg && u_dut.e2_newest && u_dut.e2_ok_reg) begin
          end_known_reg <= 1'b1;
          end_index_reg <= u_dut.e2_end_index;
        end
        if (flight_fail) in_flight_reg <= 1'b0;
        if (end_known_reg && afe_valid && !end_lead[INDEX_W-1]) in_flight_reg <= 1'b0;
      end
    end
  end

  // Keep the gap closed while a candidate is checked or its frame is in flight
  wire gap_open = u_dut.gap_open;

  always @(*) begin
    if (rst_n && started_reg) begin
      if (cand_age_reg != 2'd0) assert (!gap_open);
      if (in_flight_reg) assert (!gap_open);
    end
  end

  // Tie the frame in flight to the gap unit's own record of it
  always @(*) begin
    if (rst_n && started_reg) begin
      if (cand_age_reg == 2'd3) assert (u_dut.c1_valid_reg);
      if (cand_age_reg == 2'd2) assert (u_dut.c2_valid_reg);
      if (in_flight_reg) begin
        assert (u_dut.u_gap.adc_busy_reg && u_dut.u_gap.adc_id_reg == flight_id_reg);
        assert (u_dut.u_gap.adc_end_known_reg == end_known_reg);
        if (end_known_reg) assert (u_dut.u_gap.adc_end_index_reg == end_index_reg);
        assert (u_dut.span_set_reg && u_dut.span_id_reg == flight_id_reg);
      end
    end
  end
`endif


endmodule
