// AFE front checker
`include "pvl_defs.vh"

module pvl_afe_front_checker (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic                    s_adc_valid,
    input logic                    commit_req,
    input logic                    commit_take,
    input logic                    cfg_epoch,
    input logic                    gap_open,
    input logic                    m_gain_apply,
    input logic                    afe_valid,
    input logic [`PVL_INDEX_W-1:0] afe_index,
    input logic                    afe_epoch,
    input logic                    det_valid,
    input logic                    lutp_valid,
    input logic [`PVL_INDEX_W-1:0] lutp_index,
    input logic                    frame_start,
    input logic                    frame_end,
    input logic [`PVL_INDEX_W-1:0] frame_end_index,
    input logic [`PVL_INDEX_W-1:0] frame_boundary,
    input logic [  `PVL_CFG_W-1:0] cfg_new,
    input logic [`PVL_INDEX_W-1:0] sample_index,
    input logic                    measure_valid
);

  localparam LATENCY = `PVL_LAT_AFE;
  localparam FRAME_MIN = `PVL_OFS_DATA0_BODY - `PVL_CP_LEN + `PVL_SYM_LEN;

  logic [`PVL_INDEX_W-1:0] last_index;
  logic                    last_index_valid;
  logic [`PVL_INDEX_W-1:0] last_entry;
  logic                    last_entry_valid;
  logic [            23:0] frame_span;
  logic [`PVL_INDEX_W-1:0] frame_end_legal;
  logic [`PVL_INDEX_W-1:0] slot_end;
  logic                    slot_known;
  logic [`PVL_INDEX_W-1:0] slot_slack;
  logic                    window_on;
  logic                    window_end_seen;

  // Track the previous output index and entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_index_valid <= 1'b0;
      last_entry_valid <= 1'b0;
    end else begin
      if (afe_valid) begin
        last_index       <= afe_index;
        last_index_valid <= 1'b1;
      end
      if (frame_start || flush) begin
        last_entry_valid <= 1'b0;
      end else if (lutp_valid) begin
        last_entry       <= lutp_index;
        last_entry_valid <= 1'b1;
      end
    end
  end

  // Take the end of the shortest legal frame when the frame ended earlier
  assign frame_span = frame_end_index[23:0] - frame_boundary[23:0];
  assign frame_end_legal = (frame_span >= FRAME_MIN) ? frame_end_index : frame_boundary + FRAME_MIN;

  // Slot end and frame window of the last frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_known      <= 1'b0;
      window_on       <= 1'b0;
      window_end_seen <= 1'b0;
    end else begin
      if (frame_end) begin
        slot_end <= frame_end_legal + `PVL_GUARD_MIN - 16 -
            ((frame_end_legal - frame_boundary) & 32'h00FF_FFFF) / 8192;
        slot_known <= 1'b1;
      end
      if (flush || measure_valid) begin
        window_on <= 1'b0;
      end else if (frame_start) begin
        window_on       <= 1'b1;
        window_end_seen <= 1'b0;
      end else if (frame_end && window_on) begin
        window_end_seen <= 1'b1;
      end
    end
  end

  assign slot_slack = slot_end - sample_index - cfg_new[`PVL_CFG_GAIN_DELAY] - cfg_new[`PVL_CFG_SETTLE];

  // An AGC step ends its switch and settling before its slot end
  assert property (@(posedge clk) disable iff (!rst_n) m_gain_apply && $past(
      cfg_new[`PVL_CFG_AGC_EN]
  ) |-> slot_known && !slot_slack[`PVL_INDEX_W-1])
  else $error("AGC strobe after its slot");

  // The AGC measures only frame windows, once each, after the frame's end
  assert property (@(posedge clk) disable iff (!rst_n) measure_valid |-> window_on && window_end_seen)
  else $error("AGC measurement outside a frame window");

  // Commit only on an accepted sample in a gap
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |-> s_adc_valid && commit_req && gap_open)
  else $error("commit_take without a sample, a request or a gap");

  // Strobe is one clock wide and follows a gap
  assert property (@(posedge clk) disable iff (!rst_n) m_gain_apply |=> !m_gain_apply)
  else $error("m_gain_apply longer than one clock");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(m_gain_apply) |-> $past(gap_open))
  else $error("m_gain_apply outside a gap");

  // Sample indices advance by one
  assert property (@(posedge clk) disable iff (!rst_n) afe_valid && last_index_valid |-> afe_index == last_index + 1)
  else $error("afe_index skipped or repeated");

  // Each sample carries the epoch of its acceptance clock
  assert property (@(posedge clk) disable iff (!rst_n) afe_valid |-> afe_epoch == $past(
      cfg_epoch ^ commit_take, LATENCY
  ))
  else $error("afe_epoch is not the epoch of the acceptance clock");

  // Detection follows the AFE output by two clocks
  assert property (@(posedge clk) disable iff (!rst_n) afe_valid |-> ##2 det_valid)
  else $error("det_valid missing");

  // Entries of a frame run forward in index
  assert property (@(posedge clk) disable iff (!rst_n)
      lutp_valid && last_entry_valid && !frame_start && !flush |-> $signed(
      lutp_index - last_entry
  ) > 0)
  else $error("lutp entries out of order");

endmodule

bind pvl_afe_front pvl_afe_front_checker u_afe_front_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .s_adc_valid    (s_adc_valid),
    .commit_req     (commit_req),
    .commit_take    (commit_take),
    .cfg_epoch      (cfg_epoch),
    .gap_open       (gap_open),
    .m_gain_apply   (m_gain_apply),
    .afe_valid      (afe_valid),
    .afe_index      (afe_index),
    .afe_epoch      (afe_epoch),
    .det_valid      (det_valid),
    .lutp_valid     (lutp_valid),
    .lutp_index     (lutp_index),
    .frame_start    (frame_start),
    .frame_end      (frame_end),
    .frame_end_index(frame_end_index),
    .frame_boundary (frame_boundary),
    .cfg_new        (cfg_new),
    .sample_index   (sample_index),
    .measure_valid  (measure_valid)
);
