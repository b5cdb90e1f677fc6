// LLR buffer order, hold and drop proof harness
`include "pvl_defs.vh"

`ifdef LLR_ORDER
// Release entries cut out: the order proof lets an entry fall due, and the
// entries run full, at any time
module pvl_llr_release #(
    parameter DEPTH = 16
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire [ `PVL_CYCLE_W-1:0] cycle_count,
    input  wire                     push,
    input  wire [`PVL_SYMNUM_W-1:0] push_symbol,
    input  wire [ `PVL_CYCLE_W-1:0] push_release,
    input  wire                     pop,
    output wire                     head_valid,
    output wire [`PVL_SYMNUM_W-1:0] head_symbol,
    output wire                     head_due,
    output wire                     full
);

  // Drive no output, so every output is a free input of the proof
  wire                     free_valid;
  wire [`PVL_SYMNUM_W-1:0] free_symbol;
  wire                     free_due;
  wire                     free_full;

  assign head_valid  = free_valid;
  assign head_symbol = free_symbol;
  assign head_due    = free_due;
  assign full        = free_full;

endmodule
`endif

`ifdef LLR_ORDER_READ
// Packing ring cut out: the read-side proof takes any beat sequence
module pvl_llr_pack (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                clear,
    input  wire                                s_valid,
    input  wire [                         3:0] s_count,
    input  wire [`PVL_MAX_BITS*`PVL_LLR_W-1:0] s_llrs,
    input  wire                                s_first,
    input  wire                                s_last,
    input  wire                                s_final,
    input  wire [           `PVL_SYMNUM_W-1:0] s_symbol,
    input  wire [            `PVL_CYCLE_W-1:0] s_release,
    output wire                                m_valid,
    input  wire                                m_take,
    output wire [                        63:0] m_data,
    output wire [                         7:0] m_keep,
    output wire                                m_sos,
    output wire                                m_eos,
    output wire                                m_final,
    output wire [           `PVL_SYMNUM_W-1:0] m_symbol,
    output wire [            `PVL_CYCLE_W-1:0] m_release,
    output wire                                m_empty,
    output wire                                m_no_room,
    output wire                                m_overflow
);

  // Drive no output, so every output is a free input of the proof
  wire                       free_valid;
  wire [               63:0] free_data;
  wire [                7:0] free_keep;
  wire                       free_sos;
  wire                       free_eos;
  wire                       free_final;
  wire [`PVL_SYMNUM_W-1:0]   free_symbol;
  wire [ `PVL_CYCLE_W-1:0]   free_release;
  wire                       free_empty;
  wire                       free_no_room;
  wire                       free_overflow;

  assign m_valid    = free_valid;
  assign m_data     = free_data;
  assign m_keep     = free_keep;
  assign m_sos      = free_sos;
  assign m_eos      = free_eos;
  assign m_final    = free_final;
  assign m_symbol   = free_symbol;
  assign m_release  = free_release;
  assign m_empty    = free_empty;
  assign m_no_room  = free_no_room;
  assign m_overflow = free_overflow;

endmodule
`endif

module pvl_llr_formal (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                flush,
    input wire [            `PVL_CYCLE_W-1:0] cycle_count,
    input wire                                hdr_done,
    input wire                                hdr_ok,
    input wire [           `PVL_HDR_BITS-1:0] hdr_bits,
    input wire                                s_valid,
    input wire [                         3:0] s_count,
    input wire [`PVL_MAX_BITS*`PVL_LLR_W-1:0] s_llrs,
    input wire                                s_first,
    input wire                                s_last,
    input wire [             `PVL_STAG_W-1:0] s_tag,
    input wire                                m_llr_tready
);

  localparam GROUP = `PVL_MAX_BITS;
`ifdef LLR_ORDER
  localparam DEPTH = 4;
`else
  localparam DEPTH = 6;
`endif
  localparam [1:0] MARK_A = 2'd1;
  localparam [1:0] MARK_B = 2'd2;

  wire [                63:0] m_llr_tdata;
  wire [                 7:0] m_llr_tkeep;
  wire [`PVL_LLR_TUSER_W-1:0] m_llr_tuser;
  wire                        m_llr_tlast;
  wire                        m_llr_tvalid;
  wire                        ev_llr_drop;
  wire                        llr_idle;

  // Cut the order proof's data to the two low bits of each LLR, the only
  // bits that carry a mark, and its symbol numbers to one bit, which still
  // gives every final-symbol decision
  wire [GROUP*`PVL_LLR_W-1:0] dut_llrs;
  wire [   `PVL_HDR_BITS-1:0] dut_hdr_bits;
  wire [     `PVL_STAG_W-1:0] dut_tag;
  genvar narrow;

`ifdef LLR_ORDER
  for (narrow = 0; narrow < GROUP; narrow = narrow + 1) begin : g_narrow
    assign dut_llrs[8*narrow+:8] = {6'd0, s_llrs[8*narrow+:2]};
  end
  assign dut_hdr_bits = {20'd0, hdr_bits[43], 43'd0};
  assign dut_tag      = {32'd0, s_tag[6], 6'd0};
`else
  assign dut_llrs     = s_llrs;
  assign dut_hdr_bits = hdr_bits;
  assign dut_tag      = s_tag;
`endif

  pvl_llr_out #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .cycle_count (cycle_count),
      .hdr_done    (hdr_done),
      .hdr_ok      (hdr_ok),
      .hdr_bits    (dut_hdr_bits),
      .s_valid     (s_valid),
      .s_count     (s_count),
      .s_llrs      (dut_llrs),
      .s_first     (s_first),
      .s_last      (s_last),
      .s_tag       (dut_tag),
      .m_llr_tdata (m_llr_tdata),
      .m_llr_tkeep (m_llr_tkeep),
      .m_llr_tuser (m_llr_tuser),
      .m_llr_tlast (m_llr_tlast),
      .m_llr_tvalid(m_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .ev_llr_drop (ev_llr_drop),
      .llr_idle    (llr_idle)
  );

  // Start in reset, then run
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Demapper rules: up to ten LLRs a group and 40 in any five clocks, and
  // symbols that start with s_first and end with s_last
  reg [5:0] recent_reg[0:3];
  reg       symbol_open_reg = 1'b0;
  wire [3:0] count = s_valid ? s_count : 4'd0;

  always @(posedge clk) begin
    recent_reg[0] <= {2'b00, count};
    recent_reg[1] <= recent_reg[0];
    recent_reg[2] <= recent_reg[1];
    recent_reg[3] <= recent_reg[2];
    if (!rst_n || flush) begin
      symbol_open_reg <= 1'b0;
    end else if (s_valid) begin
      symbol_open_reg <= !s_last;
    end
  end

  always @(*) begin
    if (!started_reg) begin
      assume (recent_reg[0] == 6'd0 && recent_reg[1] == 6'd0);
      assume (recent_reg[2] == 6'd0 && recent_reg[3] == 6'd0);
    end
    assume (s_count <= GROUP);
`ifndef LLR_ORDER
    assume (recent_reg[0] + recent_reg[1] + recent_reg[2] + recent_reg[3] + {2'b00, count} <= 6'd40);
`endif
    if (s_valid) assume (s_first == !symbol_open_reg);
  end

`ifdef LLR_HOLD
  // The first data symbol of a frame follows its header symbol by a whole
  // symbol, so no group arrives within 32 clocks of hdr_done. The drop and
  // order proofs take the unit's own rule instead, which allows a group from
  // the clock after hdr_done.
  reg [5:0] since_header_reg = 6'd63;

  always @(posedge clk) begin
    if (hdr_done) begin
      since_header_reg <= 6'd0;
    end else if (since_header_reg != 6'd63) begin
      since_header_reg <= since_header_reg + 6'd1;
    end
  end

  always @(*) begin
    if (since_header_reg < 6'd32 || hdr_done) assume (!s_valid);
  end
`endif

  wire take = m_llr_tvalid && m_llr_tready;
  wire data_beat = !m_llr_tuser[`PVL_TUSER_HEADER] && !m_llr_tuser[`PVL_TUSER_ABORT];

`ifdef LLR_ORDER
  // Marked LLRs in the data beats written to the buffer, and in the data
  // beats taken from the stream
  reg  [7:0] write_a;
  reg  [7:0] write_b;
  reg  [7:0] out_a;
  reg  [7:0] out_b;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      write_a[lane] = u_dut.ring_write && u_dut.write_word[64+lane] && u_dut.write_word[8*lane+:2] == MARK_A;
      write_b[lane] = u_dut.ring_write && u_dut.write_word[64+lane] && u_dut.write_word[8*lane+:2] == MARK_B;
      out_a[lane]   = take && data_beat && m_llr_tkeep[lane] && m_llr_tdata[8*lane+:2] == MARK_A;
      out_b[lane]   = take && data_beat && m_llr_tkeep[lane] && m_llr_tdata[8*lane+:2] == MARK_B;
    end
  end

  reg a_written_reg = 1'b0;
  reg b_written_reg = 1'b0;
  reg cut_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_written_reg <= 1'b0;
      b_written_reg <= 1'b0;
    end else begin
      if (write_a != 8'd0) a_written_reg <= 1'b1;
      if (write_b != 8'd0) b_written_reg <= 1'b1;
    end
  end
`endif

`ifdef LLR_ORDER_WRITE
  // Two marked LLRs by their two low bits, A first, then B in a later lane or
  // group of the same frame; any other LLR carries neither mark
  reg a_in_reg = 1'b0;
  reg b_in_reg = 1'b0;

  wire       accept = u_dut.group_accept && !u_dut.pack_clear;
  reg  [GROUP-1:0] in_a;
  reg  [GROUP-1:0] in_b;
  reg  [      4:0] lane_a;
  reg  [      4:0] lane_b;

  always @(*) begin
    lane_a = 5'd0;
    lane_b = 5'd0;
    for (lane = 0; lane < GROUP; lane = lane + 1) begin
      in_a[lane] = accept && lane < s_count && s_llrs[8*lane+:2] == MARK_A;
      in_b[lane] = accept && lane < s_count && s_llrs[8*lane+:2] == MARK_B;
      if (in_a[lane]) lane_a = lane;
      if (in_b[lane]) lane_b = lane;
    end
    if (in_a != 0) assume (!a_in_reg && (in_a & (in_a - 1'b1)) == 0);
    if (in_b != 0) begin
      assume (!b_in_reg && !cut_reg && (in_b & (in_b - 1'b1)) == 0);
      assume (a_in_reg || (in_a != 0 && in_b > in_a));
    end
  end

  // Follow each mark's byte in the packing ring, from its group until its
  // beat is written or a clear empties the ring
  reg       a_live_reg = 1'b0;
  reg       b_live_reg = 1'b0;
  reg [4:0] a_byte_reg;
  reg [4:0] b_byte_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_in_reg   <= 1'b0;
      b_in_reg   <= 1'b0;
      cut_reg    <= 1'b0;
      a_live_reg <= 1'b0;
      b_live_reg <= 1'b0;
    end else begin
      if (in_a != 0) begin
        a_in_reg   <= 1'b1;
        a_live_reg <= 1'b1;
        a_byte_reg <= u_dut.u_pack.write_reg[4:0] + lane_a;
      end else if (write_a != 0 || u_dut.pack_clear) begin
        a_live_reg <= 1'b0;
      end
      if (in_b != 0) begin
        b_in_reg   <= 1'b1;
        b_live_reg <= 1'b1;
        b_byte_reg <= u_dut.u_pack.write_reg[4:0] + lane_b;
      end else if (write_b != 0 || u_dut.pack_clear) begin
        b_live_reg <= 1'b0;
      end
      if (a_in_reg && (flush || u_dut.pack_clear)) cut_reg <= 1'b1;
    end
  end

  // Each mark is written to the buffer once, after it came, and B never
  // before A nor after a flush, drop or new header; once the ring is empty and
  // the frame closed, neither is lost unless one of them cut the frame short
  wire write_a_ok = write_a == 0 || (a_in_reg && !a_written_reg && (write_a & (write_a - 1'b1)) == 0);
  wire write_b_ok = write_b == 0 || (b_in_reg && !b_written_reg && !cut_reg && (write_b & (write_b - 1'b1)) == 0
      && (a_written_reg || (write_a != 0 && write_b > write_a)));
  wire write_all_ok = !(u_dut.pack_empty && u_dut.frame_reg != 2'd1 && !cut_reg)
      || (a_in_reg == a_written_reg && b_in_reg == b_written_reg);

  always @(*) begin
    if (rst_n && started_reg) assert (write_a_ok && write_b_ok && write_all_ok);
  end

  // Ring invariants that make the order inductive: the filled bytes run from
  // the read slot to the write pointer, end markers sit only on complete
  // slots, a live mark's byte is filled, holds the mark and is kept, and no
  // other kept byte holds a mark
  wire [5:0] ring_start = {u_dut.u_pack.read_reg, 3'd0};
  wire [5:0] ring_fill = u_dut.u_pack.write_reg - ring_start;
  wire [2:0] ring_complete = u_dut.u_pack.complete;
  wire [4:0] a_offset = a_byte_reg - ring_start[4:0];
  wire [4:0] b_offset = b_byte_reg - ring_start[4:0];
  reg  [7:0] slot_keep   [0:3];
  reg  [1:0] slot_offset;
  reg  [4:0] byte_offset;
  reg        byte_filled;
  reg        byte_kept;
  reg        ring_ok;
  integer    slot;
  integer    position;

  always @(*) begin
    ring_ok = ring_fill <= 6'd32 && ring_complete <= 3'd4;
    for (slot = 0; slot < 4; slot = slot + 1) begin
      slot_keep[slot] = !u_dut.u_pack.eos_reg[slot] ? 8'hFF
          : (u_dut.u_pack.keep_count_reg[slot] == 4'd8) ? 8'hFF
          : ((8'd1 << u_dut.u_pack.keep_count_reg[slot][2:0]) - 8'd1);
      if (u_dut.u_pack.eos_reg[slot]) begin
        slot_offset = slot[1:0] - u_dut.u_pack.read_reg[1:0];
        ring_ok = ring_ok && {1'b0, slot_offset} < ring_complete;
        ring_ok = ring_ok && u_dut.u_pack.keep_count_reg[slot] <= 4'd8;
      end
    end
    if (u_dut.u_pack.has_bytes_reg) ring_ok = ring_ok && u_dut.u_pack.open_reg;
    if (u_dut.u_pack.open_reg && u_dut.u_pack.has_bytes_reg && u_dut.u_pack.write_reg[2:0] == 3'd0) begin
      ring_ok = ring_ok && ring_complete != 3'd0 && !u_dut.u_pack.eos_reg[u_dut.u_pack.write_reg[4:3] - 2'd1];
    end
    for (position = 0; position < 32; position = position + 1) begin
      byte_offset = position[4:0] - ring_start[4:0];
      byte_filled = {1'b0, byte_offset} < ring_fill;
      byte_kept   = byte_filled && slot_keep[position/8][position%8];
      if (byte_kept && !(a_live_reg && a_byte_reg == position[4:0])) begin
        ring_ok = ring_ok && u_dut.u_pack.byte_reg[position][1:0] != MARK_A;
      end
      if (byte_kept && !(b_live_reg && b_byte_reg == position[4:0])) begin
        ring_ok = ring_ok && u_dut.u_pack.byte_reg[position][1:0] != MARK_B;
      end
    end
    if (a_live_reg) begin
      ring_ok = ring_ok && a_in_reg && !a_written_reg && {1'b0, a_offset} < ring_fill;
      ring_ok = ring_ok && u_dut.u_pack.byte_reg[a_byte_reg][1:0] == MARK_A && slot_keep[a_byte_reg[4:3]][a_byte_reg[2:0]];
    end
    if (b_live_reg) begin
      ring_ok = ring_ok && b_in_reg && !b_written_reg && {1'b0, b_offset} < ring_fill;
      ring_ok = ring_ok && u_dut.u_pack.byte_reg[b_byte_reg][1:0] == MARK_B && slot_keep[b_byte_reg[4:3]][b_byte_reg[2:0]];
    end
    if (a_live_reg && b_live_reg) ring_ok = ring_ok && a_offset < b_offset;
    if (a_in_reg && !a_written_reg && !cut_reg) ring_ok = ring_ok && a_live_reg;
    if (b_in_reg && !b_written_reg && !cut_reg) ring_ok = ring_ok && b_live_reg;
    if (b_live_reg) ring_ok = ring_ok && (a_live_reg || a_written_reg) && !cut_reg;
    if (a_written_reg) ring_ok = ring_ok && a_in_reg;
    if (b_written_reg) ring_ok = ring_ok && b_in_reg;
  end

  always @(*) begin
    if (rst_n && started_reg) assert (ring_ok);
  end
`endif

`ifdef LLR_ORDER_READ
  // Two marked LLRs in the beats written to the buffer, A first, then B in a
  // later lane or beat with no flush between; no other LLR carries a mark
  always @(*) begin
    if (write_a != 0) assume (!a_written_reg && (write_a & (write_a - 1'b1)) == 0);
    if (write_b != 0) begin
      assume (!b_written_reg && !cut_reg && (write_b & (write_b - 1'b1)) == 0);
      assume (a_written_reg || (write_a != 0 && write_b > write_a));
    end
  end

  reg a_out_reg = 1'b0;
  reg b_out_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_out_reg <= 1'b0;
      b_out_reg <= 1'b0;
      cut_reg   <= 1'b0;
    end else begin
      if (out_a != 0) a_out_reg <= 1'b1;
      if (out_b != 0) b_out_reg <= 1'b1;
      if (a_written_reg && flush) cut_reg <= 1'b1;
    end
  end

  // Each mark leaves once, after it was written, and B never before A; once
  // the buffer is empty neither is lost unless a flush discarded it
  wire buffer_empty = u_dut.level_reg == 0 && !u_dut.read_flight_reg && !u_dut.head_valid && !u_dut.out_valid_reg;

  wire out_a_ok = out_a == 0 || (a_written_reg && !a_out_reg && (out_a & (out_a - 1'b1)) == 0);
  wire out_b_ok = out_b == 0 || (b_written_reg && !b_out_reg && (out_b & (out_b - 1'b1)) == 0
      && (a_out_reg || (out_a != 0 && out_b > out_a)));
  wire out_all_ok = !(buffer_empty && !cut_reg) || (a_written_reg == a_out_reg && b_written_reg == b_out_reg);

  always @(*) begin
    if (rst_n && started_reg) assert (out_a_ok && out_b_ok && out_all_ok);
  end

  // Buffer invariants that make the order inductive: the level and the queue
  // count against their pointers, and the marks over the beats in the
  // buffer, oldest first (output register, read queue, RAM read in flight,
  // RAM words from the read address), where A and B each sit at most once,
  // exactly once while written and not yet taken, and A ahead of B
  localparam SEATS = 10;
  localparam W_KIND = 74;

  // A kept LLR of the beat carries the mark
  function word_marked;
    input [71:0] keep_data;
    input [1:0] mark;
    integer byte_lane;
    begin
      word_marked = 1'b0;
      for (byte_lane = 0; byte_lane < 8; byte_lane = byte_lane + 1) begin
        if (keep_data[64+byte_lane] && keep_data[8*byte_lane+:2] == mark) word_marked = 1'b1;
      end
    end
  endfunction

  // Word last written at an address of the stream RAM: the even word that
  // waits for its partner, then the pending pair, then the pair macro
  function [75:0] ram_word;
    input [1:0] address;
    reg [151:0] pair;
    begin
      pair = u_dut.u_ram.u_pairs.g_flops.memory[address[1]];
      if (u_dut.u_ram.pending_valid_reg && u_dut.u_ram.pending_pair_reg == address[1]) begin
        pair = u_dut.u_ram.pending_data_reg;
      end
      ram_word = address[0] ? pair[151:76] : pair[75:0];
      if (!address[0] && u_dut.u_ram.even_valid_reg && u_dut.u_ram.even_pair_reg == address[1]) begin
        ram_word = u_dut.u_ram.even_data_reg;
      end
    end
  endfunction

  // The even word waits for the next write, the odd word of the same pair,
  // and the held odd word is the one last written there
  wire ram_ok = u_dut.u_ram.even_valid_reg == u_dut.write_addr_reg[0]
      && (!u_dut.u_ram.even_valid_reg || u_dut.u_ram.even_pair_reg == u_dut.write_addr_reg[1])
      && (!u_dut.u_ram.held_valid_reg || u_dut.u_ram.held_upper == ram_word({u_dut.u_ram.held_pair_reg, 1'b1}));

  // At most one kept LLR of the beat carries each mark, and none with mark B
  // comes before one with mark A
  function word_ordered;
    input [71:0] keep_data;
    integer first_lane;
    integer second_lane;
    reg [1:0] first_mark;
    reg [1:0] second_mark;
    begin
      word_ordered = 1'b1;
      for (first_lane = 0; first_lane < 8; first_lane = first_lane + 1) begin
        for (second_lane = first_lane + 1; second_lane < 8; second_lane = second_lane + 1) begin
          if (keep_data[64+first_lane] && keep_data[64+second_lane]) begin
            first_mark  = keep_data[8*first_lane+:2];
            second_mark = keep_data[8*second_lane+:2];
            if ((first_mark == MARK_A || first_mark == MARK_B) && (second_mark == MARK_A || second_mark == MARK_B)
                && !(first_mark == MARK_A && second_mark == MARK_B)) begin
              word_ordered = 1'b0;
            end
          end
        end
      end
    end
  endfunction

  reg     [SEATS-1:0] seat_live;
  reg     [SEATS-1:0] seat_ordered;
  reg     [SEATS-1:0] seat_a;
  reg     [SEATS-1:0] seat_b;
  reg     [     75:0] seat_word;
  reg     [      1:0] seat_index;
  reg     [      3:0] count_a;
  reg     [      3:0] count_b;
  reg                 buffer_ok;
  integer             seat;
  integer             later;

  always @(*) begin
    seat_live[0] = u_dut.out_valid_reg;
    seat_a[0] = data_beat && word_marked({m_llr_tkeep, m_llr_tdata}, MARK_A);
    seat_b[0] = data_beat && word_marked({m_llr_tkeep, m_llr_tdata}, MARK_B);
    seat_ordered[0] = !data_beat || word_ordered({m_llr_tkeep, m_llr_tdata});
    for (seat = 0; seat < 4; seat = seat + 1) begin
      seat_index = u_dut.queue_read_reg + seat[1:0];
      seat_word = u_dut.queue_reg[seat_index];
      seat_live[1+seat] = seat < u_dut.queue_level_reg;
      seat_a[1+seat] = !seat_word[W_KIND] && word_marked(seat_word[71:0], MARK_A);
      seat_b[1+seat] = !seat_word[W_KIND] && word_marked(seat_word[71:0], MARK_B);
      seat_ordered[1+seat] = seat_word[W_KIND] || word_ordered(seat_word[71:0]);
    end
    seat_word = u_dut.read_word;
    seat_live[5] = u_dut.read_flight_reg;
    seat_a[5] = !seat_word[W_KIND] && word_marked(seat_word[71:0], MARK_A);
    seat_b[5] = !seat_word[W_KIND] && word_marked(seat_word[71:0], MARK_B);
    seat_ordered[5] = seat_word[W_KIND] || word_ordered(seat_word[71:0]);
    for (seat = 0; seat < 4; seat = seat + 1) begin
      seat_index = u_dut.read_addr_reg + seat[1:0];
      seat_word = ram_word(seat_index);
      seat_live[6+seat] = seat < u_dut.level_reg;
      seat_a[6+seat] = !seat_word[W_KIND] && word_marked(seat_word[71:0], MARK_A);
      seat_b[6+seat] = !seat_word[W_KIND] && word_marked(seat_word[71:0], MARK_B);
      seat_ordered[6+seat] = seat_word[W_KIND] || word_ordered(seat_word[71:0]);
    end

    count_a = 4'd0;
    count_b = 4'd0;
    for (seat = 0; seat < SEATS; seat = seat + 1) begin
      count_a = count_a + {3'd0, seat_live[seat] && seat_a[seat]};
      count_b = count_b + {3'd0, seat_live[seat] && seat_b[seat]};
    end

    buffer_ok = ram_ok && u_dut.level_reg <= 3'd4 && u_dut.level_reg[1:0] == u_dut.write_addr_reg - u_dut.read_addr_reg;
    buffer_ok = buffer_ok && {1'b0, u_dut.queue_level_reg} + {3'd0, u_dut.read_flight_reg} <= 4'd3;
    buffer_ok = buffer_ok && u_dut.queue_level_reg[1:0] == u_dut.queue_write_reg - u_dut.queue_read_reg;
    buffer_ok = buffer_ok && count_a <= 4'd1 && count_b <= 4'd1;
    if (!a_written_reg || a_out_reg) buffer_ok = buffer_ok && count_a == 4'd0;
    if (!b_written_reg || b_out_reg) buffer_ok = buffer_ok && count_b == 4'd0;
    if (a_written_reg && !a_out_reg && !cut_reg) buffer_ok = buffer_ok && count_a == 4'd1;
    if (b_written_reg && !b_out_reg && !cut_reg) buffer_ok = buffer_ok && count_b == 4'd1;
    if (count_b != 4'd0) buffer_ok = buffer_ok && (count_a != 4'd0 || a_out_reg);
    if (b_written_reg) buffer_ok = buffer_ok && a_written_reg;
    if (a_out_reg) buffer_ok = buffer_ok && a_written_reg;
    if (b_out_reg) buffer_ok = buffer_ok && b_written_reg && a_out_reg;
    for (seat = 0; seat < SEATS; seat = seat + 1) begin
      if (seat_live[seat]) buffer_ok = buffer_ok && seat_ordered[seat];
      for (later = seat + 1; later < SEATS; later = later + 1) begin
        if (seat_live[seat] && seat_b[seat] && seat_live[later] && seat_a[later]) buffer_ok = 1'b0;
      end
    end
  end

  always @(*) begin
    if (rst_n && started_reg) assert (buffer_ok);
  end
`endif

  // A presented beat stays, unchanged, until it is taken
  reg                        held_reg = 1'b0;
  reg [                63:0] held_data_reg;
  reg [                 7:0] held_keep_reg;
  reg [`PVL_LLR_TUSER_W-1:0] held_user_reg;
  reg                        held_last_reg;

  always @(posedge clk) begin
    held_reg      <= rst_n && m_llr_tvalid && !m_llr_tready;
    held_data_reg <= m_llr_tdata;
    held_keep_reg <= m_llr_tkeep;
    held_user_reg <= m_llr_tuser;
    held_last_reg <= m_llr_tlast;
  end

`ifdef LLR_HOLD
  always @(*) begin
    if (rst_n && started_reg && held_reg) begin
      assert (m_llr_tvalid);
      assert (m_llr_tdata == held_data_reg && m_llr_tkeep == held_keep_reg);
      assert (m_llr_tuser == held_user_reg && m_llr_tlast == held_last_reg);
    end
  end
`endif

  // Number the frames by their header beats, written and taken, and end a
  // dropped frame whose header went out with an abort beat that has tlast
  reg [3:0] header_in_reg = 4'd0;
  reg [3:0] header_out_reg = 4'd0;
  reg       dropped_reg = 1'b0;
  reg [3:0] dropped_frame_reg;
  reg       out_frame_reg = 1'b0;
  reg       out_dropped_reg = 1'b0;
  wire      header_taken = take && m_llr_tuser[`PVL_TUSER_HEADER];
  wire      drop_open = u_dut.frame_drop && u_dut.frame_reg == 2'd1 && !u_dut.hdr_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      header_in_reg   <= 4'd0;
      header_out_reg  <= 4'd0;
      dropped_reg     <= 1'b0;
      out_frame_reg   <= 1'b0;
      out_dropped_reg <= 1'b0;
    end else begin
      if (u_dut.header_write) header_in_reg <= header_in_reg + 4'd1;
      if (header_taken) header_out_reg <= header_out_reg + 4'd1;
      if (drop_open && !flush) begin
        dropped_reg       <= 1'b1;
        dropped_frame_reg <= header_in_reg;
      end
      if (header_taken) begin
        out_frame_reg   <= 1'b1;
        out_dropped_reg <= dropped_reg && dropped_frame_reg == header_out_reg + 4'd1;
      end else if (take && m_llr_tlast) begin
        out_frame_reg   <= 1'b0;
        out_dropped_reg <= 1'b0;
        if (out_dropped_reg) dropped_reg <= 1'b0;
      end
      if (flush) dropped_reg <= 1'b0;
    end
  end

`ifdef LLR_DROP
  // A drop or a new header owes the abort beat of the open frame, and no data
  // or header beat enters the buffer ahead of an owed abort beat; abort beats
  // carry tlast
  reg owe_reg = 1'b0;

  always @(posedge clk) begin
    owe_reg <= rst_n && !flush && (u_dut.frame_drop || u_dut.close_open) && u_dut.frame_reg == 2'd1;
  end

  always @(*) begin
    if (rst_n && started_reg) begin
`ifdef LLR_ABORT_COUNT
      if (owe_reg && !u_dut.abort_turn) assert (u_dut.abort_count_reg != 2'd0);
`else
      if (u_dut.ring_write || u_dut.header_write) assert (u_dut.abort_count_reg == 2'd0);
      if (u_dut.abort_turn) assert (u_dut.write_word[u_dut.W_LAST]);
      if (m_llr_tvalid && m_llr_tuser[`PVL_TUSER_ABORT]) assert (m_llr_tlast);
`endif
    end
  end
`endif

endmodule
