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
    input logic                   cfg_epoch,
    input logic                   ev_llr_drop,
    input logic                   rs_stop,
    input logic                   dm_valid,
    input logic [`PVL_STAG_W-1:0] dm_tag,
    input logic [            2:0] in_use_count,
    input logic [            3:0] record_active,
    input logic [            3:0] record_hdr_good,
    input logic [            1:0] open_id,
    input logic                   open_free,
    input logic                   report_valid,
    input logic [            1:0] report_id,
    input logic                   deadline_hit,
    input logic                   both_wait,
    input logic [           31:0] deadline_step,
    input logic                   frame_last,
    input logic [            1:0] frame_last_id,
    input logic                   cand_valid,
    input logic                   gap_open,
    input logic                   flight_fail,
    input logic [            1:0] flight_fail_id,
    input logic                   end_valid,
    input logic [           31:0] end_index,
    input logic                   afe_valid,
    input logic [           31:0] afe_index,
    input logic                   rx_enable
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

  // A drain is owed only for a commit taken with the receiver enabled and no
  // flush, as the register file waits for it. Any other pulse must follow a
  // flush within two clocks, where the register file has completed the commit.
  logic drain_owed;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !rx_enable || commit_drained) begin
      drain_owed <= 1'b0;
    end else if (cfg_epoch != $past(cfg_epoch) && $past(rx_enable) && !$past(flush)) begin
      drain_owed <= 1'b1;
    end
  end

  a_drained_owed :
  assert property (commit_drained |-> drain_owed || $past(flush, 1) || $past(flush, 2));

  // A record is opened free and released once, by the frame that opened it
  logic [3:0] owned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= 4'd0;
    end else begin
      if (report_valid) owned[report_id] <= 1'b0;
      if (accept) owned[open_id] <= 1'b1;
    end
  end

  a_open_free :
  assert property (accept |-> open_free && !owned[open_id]);
  a_release_once :
  assert property (report_valid |-> owned[report_id] && !(accept && open_id == report_id));

  // A frame ends within two clocks of the sample at its header deadline, and
  // within 33 clocks of its last data symbol
  a_deadline_bound :
  assert property (deadline_hit |-> ##[1:2] (timeout || hdr_done || flush));

  // Of two frames that wait for their headers, the younger one's deadline
  // lies at least the header body end after the older one's, so the oldest
  // waiting frame reaches its deadline first
  logic [31:0] deadline_margin;

  assign deadline_margin = deadline_step - 32'd4288;

  a_deadline_order :
  assert property (both_wait |-> !deadline_margin[31]);

  logic [5:0] after_last[4];

  always_ff @(posedge clk) begin
    for (int r = 0; r < 4; r++) begin
      if (!rst_n || flush || !record_active[r]) begin
        after_last[r] <= 6'd0;
      end else if (after_last[r] != 6'd0 && after_last[r] != 6'd63) begin
        after_last[r] <= after_last[r] + 6'd1;
      end else if (frame_last && frame_last_id == r) begin
        after_last[r] <= 6'd1;
      end
    end
  end

  a_last_symbol_bound :
  assert property (after_last[0] <= 6'd33 && after_last[1] <= 6'd33 &&
                   after_last[2] <= 6'd33 && after_last[3] <= 6'd33);

  // The gap stays closed while a candidate is checked and while the newest
  // frame is in flight at the ADC, so no epoch swap lands inside a frame
  logic [1:0] cand_age;
  logic       in_flight;
  logic [1:0] flight_id;
  logic       end_known;
  logic [31:0] end_at;
  logic [31:0] end_lead;

  assign end_lead = afe_index - end_at;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cand_age  <= 2'd0;
      in_flight <= 1'b0;
      end_known <= 1'b0;
    end else begin
      cand_age <= cand_valid ? 2'd3 : (cand_age != 2'd0 ? cand_age - 2'd1 : 2'd0);
      if (accept) begin
        in_flight <= 1'b1;
        flight_id <= open_id;
        end_known <= 1'b0;
      end else begin
        if (end_valid) begin
          end_known <= 1'b1;
          end_at    <= end_index;
        end
        if (flight_fail && flight_fail_id == flight_id) in_flight <= 1'b0;
        if (end_known && afe_valid && !end_lead[31]) in_flight <= 1'b0;
      end
    end
  end

  a_gap_closed :
  assert property ((cand_age != 2'd0 || in_flight) && !flush && $past(
      rx_enable
  ) |-> !gap_open);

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
    .cfg_epoch(cfg_epoch),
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
    }),
    .open_id(next_id_reg),
    .open_free(rec_state_reg[next_id_reg] == 2'd0),
    .report_valid(report_pick_valid),
    .report_id(report_pick),
    .deadline_hit(afe_valid && header_target_valid && deadline_valid_reg &&
                  deadline_id_reg == header_target && !rec_hdr_known_reg[header_target] &&
                  afe_index == rec_deadline_reg[header_target]),
    .both_wait(rec_state_reg[next_id_reg-2'd1] == 2'd1 && !rec_hdr_known_reg[next_id_reg-2'd1] &&
               rec_state_reg[next_id_reg-2'd2] == 2'd1 && !rec_hdr_known_reg[next_id_reg-2'd2]),
    .deadline_step(rec_deadline_reg[next_id_reg-2'd1] - rec_deadline_reg[next_id_reg-2'd2]),
    .frame_last(dm_frame_last),
    .frame_last_id(dm_id),
    .cand_valid(cand_valid),
    .gap_open(gap_open),
    .flight_fail(header_fail || drop_hit),
    .flight_fail_id(drop_hit ? drop_target : header_target),
    .end_valid(e2_valid_reg && e2_newest && e2_ok_reg),
    .end_index(e2_end_index),
    .afe_valid(afe_valid),
    .afe_index(afe_index),
    .rx_enable(rx_enable)
);
