// Resampler invariants
`include "pvl_defs.vh"

module pvl_resampler_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       in_valid,
    input logic       begin_body,
    input logic       body_sample,
    input logic       end_sample,
    input logic       frame_missed,
    input logic       watching,
    input logic       frame_start,
    input logic       queue_full,
    input logic       frame_active,
    input logic [2:0] kind,
    input logic       pending_slip,
    input logic       pending_insert,
    input logic       m_valid,
    input logic       m_first,
    input logic       m_last,
    input logic [2:0] m_type,
    input logic       ev_slip,
    input logic       ev_insert
);

  localparam logic [2:0] TYPE_TRAIN1 = 3'd0;
  localparam logic [2:0] TYPE_TRAIN2 = 3'd1;
  localparam logic [2:0] TYPE_HEADER = 3'd2;
  localparam logic [2:0] TYPE_FLUSH = 3'd4;

  logic              in_frame;
  logic              in_gap;
  int unsigned       gap_samples;
  int unsigned       body_samples;
  int unsigned       out_samples;
  logic              out_open;
  logic        [2:0] out_type;

  // Count raw samples in each CP and body
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_frame     <= 1'b0;
      in_gap       <= 1'b0;
      gap_samples  <= 0;
      body_samples <= 0;
    end else begin
      if (begin_body) begin
        in_frame     <= 1'b1;
        in_gap       <= 1'b0;
        body_samples <= 1;
      end else if (body_sample) begin
        body_samples <= body_samples + 1;
      end
      if (end_sample) begin
        in_gap      <= 1'b1;
        gap_samples <= 0;
      end else if (in_gap && in_valid && !begin_body) begin
        gap_samples <= gap_samples + 1;
      end
      if (frame_missed) begin
        in_frame <= 1'b0;
      end
    end
  end

  // Every body takes exactly 1024 raw samples
  a_body_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_sample |-> body_samples == 1023);

  // A CP is 64, 65 or 63 samples, and the header extension holds a FLUSH body
  a_cp_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      begin_body && in_gap && kind != TYPE_TRAIN1 |->
      (gap_samples == 64 && !pending_slip && !pending_insert) ||
      (gap_samples == 65 && pending_slip && !pending_insert) ||
      (gap_samples == 63 && pending_insert && !pending_slip));

  // Note whether the watch of the next frame has seen a sample yet
  logic watch_looked;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !watching) begin
      watch_looked <= 1'b0;
    end else if (in_valid) begin
      watch_looked <= 1'b1;
    end
  end

  // No frame misses a start that was still ahead when its watch began
  // A frame whose start went by while the frame before it was still being
  // resampled is missed at the first sample of its watch, and the sequencer
  // ends it at its header deadline. A miss after that sample is a fault.
  a_no_missed_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_missed |-> !watch_looked);

  // At most two frames in flight
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start |-> !(queue_full && frame_active));

  // Output bodies are complete and ordered
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_samples <= 0;
      out_open    <= 1'b0;
      out_type    <= TYPE_FLUSH;
    end else if (m_valid) begin
      if (m_first) begin
        out_samples <= 1;
        out_open    <= !m_last;
        out_type    <= m_type;
      end else begin
        out_samples <= out_samples + 1;
        if (m_last) begin
          out_open <= 1'b0;
        end
      end
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_first |-> !out_open);

  a_output_in_body :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_first |-> out_open);

  a_output_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_last |-> out_samples == 1023);

  // TRAIN2 leaves the FFT before the header body arrives
  a_train2_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_first && out_type == TYPE_TRAIN2 |-> m_type == TYPE_FLUSH);

  a_header_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_first && m_type == TYPE_HEADER |-> out_type == TYPE_FLUSH);

  // Raw samples from the first body sample of a symbol to that of the next
  // symbol of the frame: the body, its CP and the reported slip or insert
  int unsigned span_count;
  int unsigned span;
  logic        span_counting;
  logic        span_known;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      span_count    <= 0;
      span_counting <= 1'b0;
      span_known    <= 1'b0;
    end else if (begin_body) begin
      span_count    <= 1;
      span_counting <= 1'b1;
      span_known    <= span_counting && in_gap && kind != TYPE_TRAIN1;
      span          <= span_count;
    end else if (span_counting && in_valid) begin
      span_count <= span_count + 1;
    end
  end

  a_span_matches_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_first && span_known |->
      span == 1088 + (ev_slip ? 1 : 0) - (ev_insert ? 1 : 0));

  a_events_with_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_slip || ev_insert) |-> m_valid && m_first && !(ev_slip && ev_insert));

endmodule

bind pvl_resampler pvl_resampler_checker u_resampler_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .in_valid      (in_valid_reg),
    .begin_body    (begin_body),
    .body_sample   (body_sample),
    .end_sample    (end_sample),
    .frame_missed  (frame_missed),
    .watching      (state_reg == STATE_WATCH),
    .frame_start   (frame_start),
    .queue_full    (queue_valid_reg),
    .frame_active  (state_reg != 3'd0),
    .kind          (kind_reg),
    .pending_slip  (pending_slip_reg),
    .pending_insert(pending_insert_reg),
    .m_valid       (m_valid),
    .m_first       (m_first),
    .m_last        (m_last),
    .m_type        (m_tag[`PVL_STAG_TYPE]),
    .ev_slip       (ev_slip),
    .ev_insert     (ev_insert)
);
