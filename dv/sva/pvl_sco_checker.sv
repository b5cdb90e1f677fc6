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
    input logic        data_start,
    input logic [ 1:0] data_count,
    input logic        sco_valid,
    input logic [23:0] sco_phase,
    input logic [23:0] sco_rate
);

  localparam int LATENCY = 11;

  // New values only at a fixed distance from the start of an update
  a_output_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) sco_valid |-> $past(
      pass_start, LATENCY
  ));

  // A symbol boundary never meets an update in progress
  a_boundary_alone :
  assert property (@(posedge clk) disable iff (!rst_n) boundary |-> !busy);

  // A late initial rate is applied before DATA 1 begins
  a_late_init_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_request |-> late_window);

`ifndef PVL_SCO_UNIT
  // A late initial rate comes during the HEADER body (m = 0)
  // In the receiver the last TRAIN2 bin leaves the FFT 49 + 717 clocks after
  // it takes x[1021] of the EXTENSION body and the rate follows 76 clocks
  // later, 865 clocks after the resampler takes that raw sample, while DATA 0
  // begins at least 1154 raw samples after it. The unit testbench also drives
  // m = 1, which the unit allows.
  a_late_init_in_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_request |-> data_count == 2'd0 && !data_start)
  else $error("late initial rate during DATA %0d", data_count);
`endif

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

  // Reset, flush and frame start zero the outputs before any later event
  a_restart_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush || frame_start |=> sco_valid || (sco_phase == 24'd0 && sco_rate == 24'd0));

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
    .data_start  (event_data),
    .data_count  (data_count_reg),
    .sco_valid   (sco_valid),
    .sco_phase   (sco_phase),
    .sco_rate    (sco_rate)
);
