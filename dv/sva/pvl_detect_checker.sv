// Detection invariants
module pvl_detect_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic [31:0] newest_index,
    input logic [11:0] window,
    input logic        det_busy,
    input logic [4:1]  checks,
    input logic        cand_valid,
    input logic [31:0] cand_boundary,
    input logic        ev_false_alarm,
    input logic        ev_reject,
    input logic [23:0] correlation_sum,
    input logic [23:0] energy_sum,
    input logic        sample_valid,
    input logic        sample_open
);

  logic [24:0] correlation_twice;

  assign correlation_twice = correlation_sum[23] ? -{correlation_sum, 1'b0} : {correlation_sum, 1'b0};

  // Decide before the first training CP reaches the resampler
  a_decision_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid |-> (newest_index - cand_boundary) < 32'd1984);

  // Outcomes are single pulses, one at a time
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cand_valid, ev_reject, ev_false_alarm}
  ));

  a_candidate_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cand_valid || ev_reject) |=> !(cand_valid || ev_reject));

  // The window never exceeds its length
  a_window_length :
  assert property (@(posedge clk) disable iff (!rst_n) window <= 12'd3264);

  a_busy_is_window :
  assert property (@(posedge clk) disable iff (!rst_n) det_busy == ((window != 12'd0) || (checks != 4'd0)));

  // Keep the gap shut from the decision to its outcome. The reset clears an open
  // window too, and the disable ends in the clock of the release, so a fall
  // sampled in that clock is the reset's own.
  a_busy_to_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(det_busy) && $past(rst_n) && !$past(flush) |-> cand_valid || ev_reject || ev_false_alarm);

  // A flush clears the window and the checks in flight, so no outcome of a
  // window from before it follows
  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !det_busy && !cand_valid && !ev_reject && !ev_false_alarm);

  a_false_alarm_closes :
  assert property (@(posedge clk) disable iff (!rst_n) ev_false_alarm |-> !det_busy);

  // Bound the correlation by the mean window energy
  a_correlation_bound :
  assert property (@(posedge clk) disable iff (!rst_n) correlation_twice <= {1'b0, energy_sum});

  // Open a window only at a sample whose peak takes its timebase from a
  // history word written after reset or the flush. A best position lies at
  // most two samples before the window's sample and needs 127 samples
  // before it.
  localparam logic [8:0] HISTORY_SAMPLES = 9'd129;

  logic [8:0] accepted;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      accepted <= '0;
    end else if (sample_valid && accepted != HISTORY_SAMPLES) begin
      accepted <= accepted + 1'b1;
    end
  end

  a_window_after_history :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_valid && sample_open |-> accepted == HISTORY_SAMPLES);

endmodule

bind pvl_detect pvl_detect_checker u_detect_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .newest_index   (in_index_reg[0]),
    .window         (window_reg),
    .det_busy       (det_busy),
    .checks         (check_valid_reg),
    .cand_valid     (cand_valid),
    .cand_boundary  (cand_boundary),
    .ev_false_alarm (ev_false_alarm),
    .ev_reject      (ev_reject),
    .correlation_sum(u_autocorr.cross_sum_reg),
    .energy_sum     (u_autocorr.energy_sum_reg),
    .sample_valid   (auto_valid),
    .sample_open    (sample_open)
);
