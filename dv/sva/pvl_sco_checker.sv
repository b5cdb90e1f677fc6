// SCO loop invariants
module pvl_sco_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        frame_start,
    input logic        boundary,
    input logic        pass_start,
    input logic        busy,
    input logic        late_request,
    input logic        late_window,
    input logic        sco_valid,
    input logic [23:0] sco_phase,
    input logic [23:0] sco_rate
);

  localparam int LATENCY = 11;

  // New values only at a fixed distance from the start of an update
  a_output_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n || flush || frame_start) sco_valid |-> $past(
      pass_start, LATENCY
  ));

  // A symbol boundary never meets an update in progress
  a_boundary_alone :
  assert property (@(posedge clk) disable iff (!rst_n || flush || frame_start) boundary |-> !busy);

  // A late initial rate is applied before DATA 1 begins
  a_late_init_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || flush || frame_start)
      late_request |-> late_window);

  // The rate never leaves the clamp
  a_rate_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      sco_rate
  ) <= 24'sd128849 && $signed(
      sco_rate
  ) >= -24'sd128849);

  // Outputs change only with sco_valid or a restart
  a_outputs_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !sco_valid && $past(
      rst_n
  ) && !$past(
      flush
  ) && !$past(
      frame_start
  ) |-> $stable(
      sco_phase
  ) && $stable(
      sco_rate
  ));

endmodule

bind pvl_sco pvl_sco_checker u_sco_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .frame_start (frame_start),
    .boundary    (event_start),
    .pass_start  (pass_start),
    .busy        (step_reg != 10'd0),
    .late_request(late_request),
    .late_window (late_window),
    .sco_valid   (sco_valid),
    .sco_phase   (sco_phase),
    .sco_rate    (sco_rate)
);
