// Gap hold checker
`include "pvl_defs.vh"

module pvl_gap_hold_checker (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic                    rx_enable,
    input logic                    sco_enable,
    input logic                    frame_end,
    input logic [`PVL_INDEX_W-1:0] frame_end_index,
    input logic [`PVL_INDEX_W-1:0] frame_boundary,
    input logic                    afe_valid,
    input logic [`PVL_INDEX_W-1:0] afe_index,
    input logic                    s_gap_open,
    input logic                    gap_open
);

  logic                    pending;
  logic                    gap_open_last;
  logic                    frame_sco;
  logic [`PVL_INDEX_W-1:0] limit;
  logic [            23:0] span;

  // Test an index at or beyond a bound
  function automatic bit passed(input logic [31:0] index, input logic [31:0] bound);
    logic [31:0] difference;
    difference = index - bound;
    return !difference[31];
  endfunction

  // Take SCO_EN where the sequencer's gap shuts for a frame
  always_ff @(posedge clk) begin
    gap_open_last <= s_gap_open;
    if (!rst_n || (!s_gap_open && gap_open_last)) frame_sco <= sco_enable;
  end

  // Track the widened end of the last frame with SCO_EN set
  assign span = frame_end_index[23:0] - frame_boundary[23:0];

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !rx_enable) begin
      pending <= 1'b0;
    end else if (frame_end) begin
      pending <= frame_sco;
      limit   <= frame_end_index + 32'(span >> 13) + 32'd16;
    end else if (afe_valid && passed(afe_index, limit)) begin
      pending <= 1'b0;
    end
  end

  // Keep the committed SCO_EN while the gap is shut
  // A commit is taken only in an open gap, at a flush or while disabled, so
  // the SCO_EN of the clock where the gap shut is the frame's own.
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(!s_gap_open && rx_enable && !flush) && rx_enable |-> $stable(sco_enable))
  else $error("committed SCO_EN changed while the sequencer's gap was shut");

  // Name the ending frame's boundary at frame_end
  // Its span is 4288 + 1088 N samples with N from 0 (failed header) to 2000,
  // which a newer frame's boundary would not give.
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end |-> span >= 24'd4288 && span <= 24'd4288 + 24'd1088 * 24'd2000
      && (span - 24'd4288) % 24'd1088 == 24'd0)
  else $error("frame_boundary does not name the ending frame (span %0d)", span);

  // The hold only narrows the sequencer's gap
  assert property (@(posedge clk) disable iff (!rst_n) gap_open |-> s_gap_open)
  else $error("gap open while the sequencer's gap is shut");

  // No gap before the widened end has passed
  assert property (@(posedge clk) disable iff (!rst_n) pending && rx_enable |-> !gap_open)
  else $error("gap open before the widened end of a frame with SCO_EN set");

  cover property (@(posedge clk) disable iff (!rst_n) $fell(pending) && !flush && rx_enable);

endmodule

bind pvl_gap_hold pvl_gap_hold_checker u_gap_hold_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .rx_enable      (rx_enable),
    .sco_enable     (sco_enable),
    .frame_end      (frame_end),
    .frame_end_index(frame_end_index),
    .frame_boundary (frame_boundary),
    .afe_valid      (afe_valid),
    .afe_index      (afe_index),
    .s_gap_open     (s_gap_open),
    .gap_open       (gap_open)
);
