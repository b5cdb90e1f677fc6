// Sequencer assertions
`include "pvl_defs.vh"

module pvl_seq_checker (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   hdr_done,
    input logic                   hdr_ok,
    input logic                   timeout,
    input logic                   cand_drop,
    input logic                   frame_start,
    input logic                   accept,
    input logic                   decided_newest,
    input logic                   frame_end,
    input logic                   ev_frame_ok,
    input logic                   ev_hdr_err,
    input logic                   commit_drained,
    input logic                   ev_llr_drop,
    input logic                   rs_stop,
    input logic                   dm_valid,
    input logic [`PVL_STAG_W-1:0] dm_tag,
    input logic [            2:0] in_use_count,
    input logic [            3:0] record_active,
    input logic [            3:0] record_hdr_good
);

  wire [1:0] dm_id = dm_tag[`PVL_STAG_FRAME];
  wire dm_data = dm_valid && dm_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Header decisions and deadlines
  a_frame_end_follows :
  assert property ((hdr_done || timeout) && decided_newest && !flush && !accept ##1 !flush && !accept
                   ##1 !flush && !accept |=> frame_end);
  a_frame_end_newest :
  assert property ((hdr_done || timeout) && !decided_newest |-> ##3 !frame_end);
  a_frame_end_cause :
  assert property (frame_end |-> $past(hdr_done || timeout, 3));
  a_header_events :
  assert property ((ev_frame_ok || ev_hdr_err) |-> (hdr_done || timeout) &&
                                    (ev_frame_ok != ev_hdr_err) && (ev_frame_ok == (hdr_done && hdr_ok)));
  a_timeout_alone :
  assert property (timeout |-> !hdr_done && !flush);

  // A candidate either starts a frame, is dropped for want of a record, or leaves no trace
  a_cand_drop_alone :
  assert property (cand_drop |-> !frame_start);

  // The header is decoded before the first data symbol reaches the demapper
  a_header_before_data :
  assert property (dm_data && record_active[dm_id] |-> record_hdr_good[dm_id]);

  // Table and pulses
  a_two_in_flight :
  assert property (in_use_count <= 3'd2);
  a_stop_follows_drop :
  assert property (rs_stop == $past(ev_llr_drop));
  a_drained_pulse :
  assert property (commit_drained |=> !commit_drained);

endmodule

bind pvl_seq pvl_seq_checker u_seq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .hdr_done(hdr_done),
    .hdr_ok(hdr_ok),
    .timeout(timeout_fire),
    .cand_drop(ev_cand_drop),
    .frame_start(frame_start),
    .accept(accept),
    .decided_newest(span_set_reg && header_target == span_id_reg),
    .frame_end(frame_end),
    .ev_frame_ok(ev_frame_ok),
    .ev_hdr_err(ev_hdr_err),
    .commit_drained(commit_drained),
    .ev_llr_drop(ev_llr_drop),
    .rs_stop(rs_stop),
    .dm_valid(dm_valid),
    .dm_tag(dm_tag),
    .in_use_count(in_use_count),
    .record_active({
      rec_state_reg[3] == 2'd1,
      rec_state_reg[2] == 2'd1,
      rec_state_reg[1] == 2'd1,
      rec_state_reg[0] == 2'd1
    }),
    .record_hdr_good({
      rec_hdr_good_reg[3], rec_hdr_good_reg[2], rec_hdr_good_reg[1], rec_hdr_good_reg[0]
    })
);
