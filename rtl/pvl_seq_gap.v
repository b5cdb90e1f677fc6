// Frame gap and commit drain
`include "pvl_defs.vh"

module pvl_seq_gap (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flush,
    input  wire                    rx_enable,
    input  wire                    cfg_epoch,
    input  wire                    afe_valid,
    input  wire [`PVL_INDEX_W-1:0] afe_index,
    input  wire                    lin_valid,
    input  wire                    lin_epoch,
    input  wire                    det_busy,
    input  wire                    llr_idle,
    input  wire                    rpt_idle,
    input  wire                    s_candidate,
    input  wire                    s_accept,
    input  wire [             1:0] s_accept_id,
    input  wire                    s_fail,
    input  wire [             1:0] s_fail_id,
    input  wire                    s_drop,
    input  wire [             1:0] s_drop_id,
    input  wire                    s_end_valid,
    input  wire [             1:0] s_end_id,
    input  wire [`PVL_INDEX_W-1:0] s_end_index,
    input  wire [             3:0] in_use,
    output wire                    gap_open,
    output wire                    seq_busy,
    output wire                    commit_drained
);

  localparam integer NUM_RECORDS = 4;
  localparam integer ID_W = 2;
  localparam integer INDEX_W = `PVL_INDEX_W;
  localparam integer HALF_W = INDEX_W / 2;

  reg gap_open_reg;
  reg seq_busy_reg;

  // Frame in flight at the ADC input
  reg adc_busy_reg;
  reg [ID_W-1:0] adc_id_reg;
  reg adc_end_known_reg;
  reg [INDEX_W-1:0] adc_end_index_reg;
  reg p1_valid_reg;
  reg [ID_W-1:0] p1_id_reg;
  reg [HALF_W:0] p1_diff_low_reg;
  reg [HALF_W-1:0] p1_index_high_reg;
  reg [HALF_W-1:0] p1_end_high_reg;

  wire [HALF_W-1:0] p1_diff_high = p1_index_high_reg - p1_end_high_reg -
      {{(HALF_W - 1) {1'b0}}, p1_diff_low_reg[HALF_W]};
  wire adc_passed = p1_valid_reg && !p1_diff_high[HALF_W-1] &&
      adc_busy_reg && adc_end_known_reg && p1_id_reg == adc_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= afe_valid && adc_busy_reg && adc_end_known_reg && !flush;
    end
  end

  always @(posedge clk) begin
    p1_id_reg         <= adc_id_reg;
    p1_diff_low_reg   <= {1'b0, afe_index[HALF_W-1:0]} - {1'b0, adc_end_index_reg[HALF_W-1:0]};
    p1_index_high_reg <= afe_index[INDEX_W-1:HALF_W];
    p1_end_high_reg   <= adc_end_index_reg[INDEX_W-1:HALF_W];
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      adc_busy_reg      <= 1'b0;
      adc_id_reg        <= {ID_W{1'b0}};
      adc_end_known_reg <= 1'b0;
    end else if (s_accept) begin
      adc_busy_reg      <= 1'b1;
      adc_id_reg        <= s_accept_id;
      adc_end_known_reg <= 1'b0;
    end else begin
      if (s_fail && s_fail_id == adc_id_reg) begin
        adc_busy_reg <= 1'b0;
      end
      if (s_drop && s_drop_id == adc_id_reg) begin
        adc_busy_reg <= 1'b0;
      end
      if (s_end_valid && s_end_id == adc_id_reg) begin
        adc_end_known_reg <= 1'b1;
      end
      if (adc_passed) begin
        adc_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_end_valid && s_end_id == adc_id_reg) begin
      adc_end_index_reg <= s_end_index;
    end
  end

  // Gap and busy flags

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_open_reg <= 1'b0;
      seq_busy_reg <= 1'b0;
    end else begin
      gap_open_reg <= !rx_enable || (!det_busy && !s_candidate && !adc_busy_reg);
      seq_busy_reg <= (|in_use) || s_candidate || !llr_idle || !rpt_idle;
    end
  end

  // Commit drain
  reg epoch_seen_reg;
  reg enable_seen_reg;
  reg flush_seen_reg;
  reg drain_pending_reg;
  reg drain_lin_seen_reg;
  reg [NUM_RECORDS-1:0] drain_mask_reg;
  reg commit_drained_reg;

  // Start no drain for a commit taken while the receiver was disabled. The register
  // file completes that commit at once, and a drain left open for it would end at a
  // later flush or sample, beside the pulse of another commit. Only a commit that the
  // flush itself takes is drained at once, because the AFE can take the next one two
  // clocks after the flush, ahead of samples of the old epoch.
  wire epoch_change = cfg_epoch != epoch_seen_reg;
  wire drain_start = epoch_change && enable_seen_reg;
  wire lin_new_epoch = lin_valid && lin_epoch == cfg_epoch;
  wire drain_ready = (drain_lin_seen_reg || lin_new_epoch) && (drain_mask_reg & in_use) == {NUM_RECORDS{1'b0}} &&
      llr_idle && rpt_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_seen_reg     <= 1'b0;
      enable_seen_reg    <= 1'b0;
      flush_seen_reg     <= 1'b0;
      drain_pending_reg  <= 1'b0;
      drain_lin_seen_reg <= 1'b0;
      drain_mask_reg     <= {NUM_RECORDS{1'b0}};
      commit_drained_reg <= 1'b0;
    end else begin
      epoch_seen_reg     <= cfg_epoch;
      enable_seen_reg    <= rx_enable;
      flush_seen_reg     <= flush;
      commit_drained_reg <= 1'b0;

      if (drain_start && (flush || flush_seen_reg)) begin
        commit_drained_reg <= 1'b1;
        drain_pending_reg  <= 1'b0;
      end else if (drain_start) begin
        drain_pending_reg  <= 1'b1;
        drain_lin_seen_reg <= lin_new_epoch;
        drain_mask_reg     <= in_use | (drain_pending_reg ? drain_mask_reg : {NUM_RECORDS{1'b0}});
      end else if (drain_pending_reg && (flush || drain_ready)) begin
        commit_drained_reg <= 1'b1;
        drain_pending_reg  <= 1'b0;
      end else if (drain_pending_reg) begin
        drain_lin_seen_reg <= drain_lin_seen_reg || lin_new_epoch;
        drain_mask_reg     <= drain_mask_reg & in_use;
      end
    end
  end

  assign gap_open       = gap_open_reg;
  assign seq_busy       = seq_busy_reg;
  assign commit_drained = commit_drained_reg;

endmodule
