// LLR output assertions
`include "pvl_defs.vh"

module pvl_llr_out_checker #(
    parameter ABORT_W = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic [            `PVL_CYCLE_W-1:0] cycle_count,
    input logic                                s_valid,
    input logic [                         3:0] s_count,
    input logic [`PVL_MAX_BITS*`PVL_LLR_W-1:0] s_llrs,
    input logic                                s_last,
    input logic [             `PVL_STAG_W-1:0] s_tag,
    input logic                                group_accept,
    input logic [                        63:0] m_llr_tdata,
    input logic [                         7:0] m_llr_tkeep,
    input logic [        `PVL_LLR_TUSER_W-1:0] m_llr_tuser,
    input logic                                m_llr_tlast,
    input logic                                m_llr_tvalid,
    input logic                                m_llr_tready,
    input logic                                ev_llr_drop,
    input logic                                buffer_write,
    input logic [                        75:0] write_word,
    input logic                                pack_clear,
    input logic                                pack_empty,
    input logic                                read_flight,
    input logic                                out_valid,
    input logic                                ring_write,
    input logic                                abort_turn,
    input logic                                header_write,
    input logic [$clog2(`PVL_LLR_BUF_BEATS):0] level,
    input logic [                 ABORT_W-1:0] abort_count,
    input logic                                pack_overflow,
    input logic                                release_push,
    input logic                                release_full,
    input logic                                release_pop,
    input logic                                release_valid,
    input logic                                header_pending,
    input logic                                head_valid,
    input logic                                head_eos,
    input logic                                read_issue,
    input logic                                frame_drop,
    input logic                                close_open,
    input logic                                frame_open
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // AXI4-Stream rules
  a_valid_held :
  assert property (m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid);
  a_data_held :
  assert property (m_llr_tvalid && !m_llr_tready |=> $stable(
      m_llr_tdata
  ) && $stable(
      m_llr_tkeep
  ) && $stable(
      m_llr_tuser
  ) && $stable(
      m_llr_tlast
  ));
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !m_llr_tvalid);
  a_one_marker :
  assert property (m_llr_tvalid |-> !(m_llr_tuser[`PVL_TUSER_HEADER] && m_llr_tuser[`PVL_TUSER_ABORT]));
  a_abort_ends :
  assert property (m_llr_tvalid && m_llr_tuser[`PVL_TUSER_ABORT] |-> m_llr_tlast);
  a_keep_low :
  assert property (m_llr_tvalid |-> ((m_llr_tkeep + 8'd1) & m_llr_tkeep) == 8'd0);
  a_reserved_zero :
  assert property (m_llr_tvalid |-> m_llr_tuser[15] == 1'b0);

  // Buffer rules: one write a clock and no overrun
  a_one_write :
  assert property ($onehot0({ring_write, abort_turn, header_write}));
  a_write_room :
  assert property (buffer_write |-> level < `PVL_LLR_BUF_BEATS);
  a_level_range :
  assert property (level <= `PVL_LLR_BUF_BEATS);
  a_ring_room :
  assert property (!pack_overflow);
  // Every frame end owes one abort beat until the count saturates
  a_abort_count :
  assert property ((frame_drop || close_open) && !flush && !abort_turn && !(&abort_count)
                   |=> abort_count == $past(
      abort_count
  ) + 1'b1);

  // Owed abort beats go first, then the header beat, then the ring
  a_abort_first :
  assert property (ring_write || header_write |-> abort_count == 0);
  a_header_first :
  assert property (ring_write |-> !header_pending);
  a_release_room :
  assert property (release_push |-> !release_full);
  a_release_pop :
  assert property (release_pop |-> release_valid);

  // An EOS beat at the head always has its release entry
  a_eos_entry :
  assert property (head_valid && head_eos |-> release_valid);

  // The last group of a symbol leaves time for its release while the ADC port takes a
  // sample in every clock (see pvl_release_checker in pvl_top_checker.sv)

  // Buffer level counts every beat written and read, so none is lost or
  // doubled. The flush clock still shows the level before the flush.
  a_level_count :
  assert property ($past(
      rst_n && !flush
  ) |-> level == $past(
      level
  ) + $past(
      buffer_write
  ) - $past(
      read_issue
  ));

  // Number the frames by their header beats, written and taken, so that the
  // frame of a drop is known at the output
  logic       out_frame;
  logic       out_dropped;
  logic       dropped;
  logic [3:0] dropped_frame;
  logic [3:0] header_in;
  logic [3:0] header_out;
  logic       take;
  logic       header_taken;

  assign take = m_llr_tvalid && m_llr_tready;
  assign header_taken = take && m_llr_tuser[`PVL_TUSER_HEADER];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_frame   <= 1'b0;
      out_dropped <= 1'b0;
      dropped     <= 1'b0;
      header_in   <= 4'd0;
      header_out  <= 4'd0;
    end else begin
      if (header_write) header_in <= header_in + 4'd1;
      if (header_taken) header_out <= header_out + 4'd1;
      if (frame_drop && frame_open && !header_pending && !flush) begin
        dropped       <= 1'b1;
        dropped_frame <= header_in;
      end
      if (header_taken) begin
        out_frame   <= 1'b1;
        out_dropped <= dropped && dropped_frame == header_out + 4'd1;
      end else if (take && m_llr_tlast) begin
        out_frame   <= 1'b0;
        out_dropped <= 1'b0;
        if (out_dropped) dropped <= 1'b0;
      end
      if (flush) dropped <= 1'b0;
    end
  end

  // A header beat never lands inside a frame, and a dropped frame whose
  // header went out ends with its abort beat
  a_header_outside_frame :
  assert property (m_llr_tvalid && m_llr_tuser[`PVL_TUSER_HEADER] |-> !out_frame);
  a_dropped_frame_aborts :
  assert property (m_llr_tvalid && m_llr_tlast && out_dropped |-> m_llr_tuser[`PVL_TUSER_ABORT]);

  // A flush discards every beat but the presented one, and owes one abort
  // beat when a frame is open or the stream is inside a frame after the
  // presented beat, never more than one
  logic inside_after;

  assign inside_after = m_llr_tvalid ? (out_frame || m_llr_tuser[`PVL_TUSER_HEADER]) && !m_llr_tlast : out_frame;

  // Seen at the port, the stream inside a frame after the beat presented at a
  // flush takes the abort beat next
  logic abort_owed_reg;
  logic held_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_owed_reg <= 1'b0;
      held_reg       <= 1'b0;
    end else if (flush) begin
      abort_owed_reg <= inside_after;
      held_reg       <= m_llr_tvalid && !m_llr_tready;
    end else if (take) begin
      if (held_reg) held_reg <= 1'b0;
      else abort_owed_reg <= 1'b0;
    end
  end

  a_flush_abort_next :
  assert property (take && !flush && abort_owed_reg && !held_reg |-> m_llr_tuser[`PVL_TUSER_ABORT] && m_llr_tlast);

  a_flush_discards :
  assert property (flush |=> level == 0 && !read_flight && !head_valid);
  a_flush_abort_owed :
  assert property (flush && (frame_open || inside_after) |=> abort_count == 1);
  a_flush_one_abort :
  assert property (flush |=> abort_count <= 1);

  // LLRs go into the buffer's data beats in the order they came, none lost
  // or doubled, up to a flush, drop or new header that empties the ring
  logic [7:0] ring_expected[$];
  logic       ring_match;

  always_comb begin
    ring_match = 1'b1;
    for (int lane = 0; lane < 8; lane++) begin
      if (write_word[64+lane]) begin
        if (lane >= ring_expected.size()) ring_match = 1'b0;
        else if (write_word[8*lane+:8] !== ring_expected[lane]) ring_match = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_expected.delete();
    end else begin
      if (ring_write) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (write_word[64+lane] && ring_expected.size() != 0) void'(ring_expected.pop_front());
        end
      end
      if (pack_clear) begin
        ring_expected.delete();
      end else if (group_accept) begin
        for (int lane = 0; lane < int'(s_count); lane++) ring_expected.push_back(s_llrs[8*lane+:8]);
      end
    end
  end

  a_ring_order :
  assert property (ring_write |-> ring_match);
  a_ring_drained :
  assert property (pack_empty |-> ring_expected.size() == 0);

  // Beats leave the buffer in the order they were written, none lost or
  // doubled; a flush empties the buffer but keeps the beat on the stream
  logic [75:0] beats_expected[$];
  logic [75:0] beat_head;
  logic        beat_match;

  assign beat_head = (beats_expected.size() != 0) ? beats_expected[0] : '0;

  always_comb begin
    beat_match = beats_expected.size() != 0 && m_llr_tdata === beat_head[63:0]
        && m_llr_tkeep === beat_head[71:64] && m_llr_tlast === beat_head[75]
        && m_llr_tuser[`PVL_TUSER_HEADER] == (beat_head[74:72] == 3'b100)
        && m_llr_tuser[`PVL_TUSER_ABORT] == (beat_head[74] && beat_head[74:72] != 3'b100);
    if (!beat_head[74]) begin
      beat_match = beat_match && m_llr_tuser[`PVL_TUSER_SOS] == beat_head[72]
          && m_llr_tuser[`PVL_TUSER_EOS] == beat_head[73];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_expected.delete();
    end else begin
      if (take && beats_expected.size() != 0) void'(beats_expected.pop_front());
      if (flush) begin
        while (beats_expected.size() > ((out_valid && !m_llr_tready) ? 1 : 0)) begin
          void'(beats_expected.pop_back());
        end
      end else if (buffer_write) begin
        beats_expected.push_back(write_word);
      end
    end
  end

  a_beat_order :
  assert property (take |-> beat_match);
  a_beats_drained :
  assert property (level == 0 && !read_flight && !head_valid && !out_valid |-> beats_expected.size() == 0);

  // No drop unless the stream was held back
  logic stalled_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stalled_reg <= 1'b0;
    end else if (m_llr_tvalid && !m_llr_tready) begin
      stalled_reg <= 1'b1;
    end
  end

  a_drop_needs_stall :
  assert property (ev_llr_drop |-> stalled_reg);

  // Pulse ev_llr_drop in the clock after the write clock of the beat that found
  // no room, which is the drop clock of the interface specification
  a_drop_clock :
  assert property (frame_drop |=> ev_llr_drop);
  a_drop_source :
  assert property (ev_llr_drop |-> $past(frame_drop));

endmodule

bind pvl_llr_out pvl_llr_out_checker #(
    .ABORT_W(ABORT_W)
) u_llr_out_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .cycle_count   (cycle_count),
    .s_valid       (s_valid),
    .s_count       (s_count),
    .s_llrs        (s_llrs),
    .s_last        (s_last),
    .s_tag         (s_tag),
    .group_accept  (group_accept),
    .m_llr_tdata   (m_llr_tdata),
    .m_llr_tkeep   (m_llr_tkeep),
    .m_llr_tuser   (m_llr_tuser),
    .m_llr_tlast   (m_llr_tlast),
    .m_llr_tvalid  (m_llr_tvalid),
    .m_llr_tready  (m_llr_tready),
    .ev_llr_drop   (ev_llr_drop),
    .buffer_write  (buffer_write),
    .write_word    (write_word),
    .pack_clear    (pack_clear),
    .pack_empty    (pack_empty),
    .read_flight   (read_flight_reg),
    .out_valid     (out_valid_reg),
    .ring_write    (ring_write),
    .abort_turn    (abort_turn),
    .header_write  (header_write),
    .level         (level_reg),
    .abort_count   (abort_count_reg),
    .pack_overflow (pack_overflow),
    .release_push  (release_push),
    .release_full  (release_full),
    .release_pop   (release_pop),
    .release_valid (release_valid),
    .header_pending(hdr_pending_reg),
    .head_valid    (head_valid),
    .head_eos      (head_eos),
    .read_issue    (read_issue),
    .frame_drop    (frame_drop),
    .close_open    (close_open),
    .frame_open    (frame_reg == 2'd1)
);
