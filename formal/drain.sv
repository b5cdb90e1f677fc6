// Commit drain proof harness
`include "pvl_defs.vh"

module pvl_drain_formal #(
    parameter ACO_BUILD = 0
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       psel,
    input wire                       penable,
    input wire                       pwrite,
    input wire [`PVL_APB_ADDR_W-1:0] paddr,
    input wire [               31:0] pwdata,
    input wire [                3:0] pstrb,
    input wire [                2:0] pprot,
    input wire                       commit_take,
    input wire                       lut_rd_ready,
    input wire [`PVL_LUT_DATA_W-1:0] lut_rdata,
    input wire [               31:0] tbl_rdata,
    input wire [                7:0] events,
    input wire [               31:0] sat_total,
    input wire [               15:0] sat_frame,
    input wire [    `PVL_GAIN_W-1:0] gain_code,
    input wire [               15:0] background,
    input wire [               15:0] ambient,
    input wire [               23:0] sco_rate,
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

  localparam NUM_RECORDS = 4;
  localparam [1:0] REC_FREE = 2'd0;

  wire                       cfg_epoch;
  wire                       rx_enable;
  wire                       flush;
  wire                       commit_req;
  wire                       commit_drained;
  wire                       seq_busy;
  wire                       ev_frame_ok;
  wire                       ev_hdr_err;
  wire                       ev_cand_drop;
  wire                       fr_valid;
  wire [               15:0] fr_fine;
  wire [`PVL_TIMEBASE_W-1:0] fr_timestamp;
  wire                       gap_open;
  wire                       hdr_done;

  pvl_regs #(
      .ACO_BUILD(ACO_BUILD)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (psel),
      .s_apb_penable (penable),
      .s_apb_pwrite  (pwrite),
      .s_apb_paddr   (paddr),
      .s_apb_pwdata  (pwdata),
      .s_apb_pstrb   (pstrb),
      .s_apb_pprot   (pprot),
      .s_apb_prdata  (),
      .s_apb_pready  (),
      .s_apb_pslverr (),
      .cfg_new       (),
      .cfg_old       (),
      .cfg_epoch     (cfg_epoch),
      .tia_new       (),
      .tia_old       (),
      .cal_new       (),
      .cal_old       (),
      .rx_enable     (rx_enable),
      .flush         (flush),
      .commit_req    (commit_req),
      .commit_take   (commit_take),
      .commit_drained(commit_drained),
      .lut_wr        (),
      .lut_rd        (),
      .lut_rd_ready  (lut_rd_ready),
      .lut_addr      (),
      .lut_wdata     (),
      .lut_rdata     (lut_rdata),
      .tbl_wr        (),
      .tbl_rd        (),
      .tbl_addr      (),
      .tbl_wdata     (),
      .tbl_rdata     (tbl_rdata),
      .seq_busy      (seq_busy),
      .ev_frame_ok   (ev_frame_ok),
      .ev_hdr_err    (ev_hdr_err),
      .ev_llr_drop   (ev_llr_drop),
      .ev_rpt_discard(events[0]),
      .ev_false_alarm(events[1]),
      .ev_reject     (events[2]),
      .ev_no_stats   (events[3]),
      .ev_cand_drop  (ev_cand_drop),
      .ev_slip       (events[4]),
      .ev_insert     (events[5]),
      .sat_total     (sat_total),
      .sat_frame     (sat_frame),
      .gain_code     (gain_code),
      .background    (background),
      .ambient       (ambient),
      .sco_rate      (sco_rate),
      .fr_valid      (fr_valid),
      .fr_fine       (fr_fine),
      .fr_timestamp  (fr_timestamp),
      .irq           ()
  );

  pvl_seq #(
      .ACO_BUILD(ACO_BUILD)
  ) u_seq (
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
      .gap_open       (gap_open),
      .commit_drained (commit_drained),
      .frame_start    (),
      .frame_boundary (),
      .frame_id       (),
      .frame_end      (),
      .frame_end_index(),
      .hdr_done       (hdr_done),
      .hdr_ok         (),
      .hdr_bits       (),
      .rs_stop        (),
      .fr_valid       (fr_valid),
      .fr_status      (),
      .fr_timestamp   (fr_timestamp),
      .fr_boundary    (),
      .fr_fine        (fr_fine),
      .fr_header      (),
      .seq_busy       (seq_busy),
      .ev_frame_ok    (ev_frame_ok),
      .ev_hdr_err     (ev_hdr_err),
      .ev_cand_drop   (ev_cand_drop)
  );

  // Start in reset, then run
  reg started_reg = 1'b0;
  reg running_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    running_reg <= started_reg;
  end

  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Requester rules of APB4: setup then access, and the request held while it waits
  reg                       setup_reg = 1'b0;
  reg                       waiting_reg = 1'b0;
  reg                       past_write_reg;
  reg [`PVL_APB_ADDR_W-1:0] past_addr_reg;
  reg [               31:0] past_wdata_reg;
  reg [                3:0] past_strb_reg;

  always @(posedge clk) begin
    setup_reg      <= psel && !penable;
    waiting_reg    <= psel && penable && !u_regs.s_apb_pready;
    past_write_reg <= pwrite;
    past_addr_reg  <= paddr;
    past_wdata_reg <= pwdata;
    past_strb_reg  <= pstrb;
  end

  always @(*) begin
    if (penable) assume (psel);
    if (started_reg && setup_reg) assume (psel && penable);
    if (started_reg && (setup_reg || waiting_reg)) begin
      assume (pwrite == past_write_reg && paddr == past_addr_reg);
      assume (pwdata == past_wdata_reg && pstrb == past_strb_reg);
    end
    if (started_reg && penable) assume (setup_reg || waiting_reg);
  end

  // The AFE takes a pending commit only at a sample in the sequencer's gap
  always @(*) begin
    if (commit_take) assume (commit_req && gap_open);
  end

  // Decoder rules: a decision goes to the record that waits for its header,
  // never in a flush or an abort, with one result
  always @(*) begin
    if (hdr_done) begin
      assume (u_seq.header_target_valid && !flush && !u_seq.timeout_fire);
      assume (!(u_seq.decode_ok && (u_seq.decode_crc_error || u_seq.decode_field_error)));
      assume (u_seq.decode_ok || u_seq.decode_crc_error || u_seq.decode_field_error);
    end
  end

  // Values of the clock before, none taken from before the reset
  reg  past_epoch_reg = 1'b0;
  reg  past_enable_reg = 1'b0;
  reg  past_flush_reg = 1'b0;
  reg  past2_flush_reg = 1'b0;
  reg  past_pending_reg = 1'b0;
  wire commit_pending = u_regs.pending_reg;
  wire swap = running_reg && cfg_epoch != past_epoch_reg;

  always @(posedge clk) begin
    past_epoch_reg   <= cfg_epoch;
    past_enable_reg  <= rst_n && rx_enable;
    past_flush_reg   <= rst_n && flush;
    past2_flush_reg  <= past_flush_reg;
    past_pending_reg <= rst_n && commit_pending;
  end

`ifdef DRAIN_OWED
  // A drain is owed for a commit taken with the receiver enabled outside a
  // flush, and any other pulse comes within two clocks of a flush
  reg drain_owed_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || flush || !rx_enable || commit_drained) begin
      drain_owed_reg <= 1'b0;
    end else if (swap && past_enable_reg && !past_flush_reg) begin
      drain_owed_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && running_reg && commit_drained) begin
      assert (drain_owed_reg || past_flush_reg || past2_flush_reg);
    end
  end

`endif

`ifdef DRAIN_PENDING
  // Old frames: the records open in the swap clock or opened in it. A record
  // leaves the set once it is seen free.
  reg [NUM_RECORDS-1:0] old_open_reg = {NUM_RECORDS{1'b0}};
  wire [NUM_RECORDS-1:0] open_mask;
  wire [NUM_RECORDS-1:0] opening = u_seq.accept ? ({{(NUM_RECORDS - 1) {1'b0}}, 1'b1} << u_seq.next_id_reg)
      : {NUM_RECORDS{1'b0}};

  genvar record;
  generate
    for (record = 0; record < NUM_RECORDS; record = record + 1) begin : g_open
      assign open_mask[record] = u_seq.rec_state_reg[record] != REC_FREE;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      old_open_reg <= {NUM_RECORDS{1'b0}};
    end else if (swap) begin
      old_open_reg <= open_mask | opening;
    end else begin
      old_open_reg <= old_open_reg & open_mask;
    end
  end

  // A sample of the new epoch has left the LED LUT since the swap
  reg  new_seen_reg = 1'b0;
  wire lin_new = lin_valid && lin_epoch == cfg_epoch;

  always @(posedge clk) begin
    if (!rst_n) begin
      new_seen_reg <= 1'b0;
    end else if (swap) begin
      new_seen_reg <= lin_new;
    end else begin
      new_seen_reg <= new_seen_reg || lin_new;
    end
  end

  // Drained state of each clock, judged in the next
  reg idle_reg = 1'b0;
  reg drained_reg = 1'b0;

  always @(posedge clk) begin
    idle_reg    <= llr_idle && rpt_idle;
    drained_reg <= old_open_reg == {NUM_RECORDS{1'b0}} && new_seen_reg && idle_reg;
  end

  // COMMIT_PENDING clears outside a flush only once every old frame has left
  // the sequencer, a new sample has arrived and both streams were idle
  wire pending_clear = running_reg && past_pending_reg && !commit_pending && !past_flush_reg;

  always @(*) begin
    if (rst_n && pending_clear) assert (drained_reg);
  end

`endif

endmodule
