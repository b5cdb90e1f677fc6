// LLR buffer order, hold and drop proof harness
`include "pvl_defs.vh"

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

  localparam DEPTH = 6;
  localparam GROUP = `PVL_MAX_BITS;
  localparam [1:0] MARK_A = 2'd1;
  localparam [1:0] MARK_B = 2'd2;

  wire [                63:0] m_llr_tdata;
  wire [                 7:0] m_llr_tkeep;
  wire [`PVL_LLR_TUSER_W-1:0] m_llr_tuser;
  wire                        m_llr_tlast;
  wire                        m_llr_tvalid;
  wire                        ev_llr_drop;
  wire                        llr_idle;

  pvl_llr_out #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .cycle_count (cycle_count),
      .hdr_done    (hdr_done),
      .hdr_ok      (hdr_ok),
      .hdr_bits    (hdr_bits),
      .s_valid     (s_valid),
      .s_count     (s_count),
      .s_llrs      (s_llrs),
      .s_first     (s_first),
      .s_last      (s_last),
      .s_tag       (s_tag),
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
    assume (recent_reg[0] + recent_reg[1] + recent_reg[2] + recent_reg[3] + {2'b00, count} <= 6'd40);
    if (s_valid) assume (s_first == !symbol_open_reg);
  end

`ifndef LLR_DROP
  // The first data symbol of a frame follows its header symbol by a whole
  // symbol, so no group arrives within 32 clocks of hdr_done. The drop
  // proofs take the unit's own rule instead, which allows a group from the
  // clock after hdr_done.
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

  // Two marked LLRs, by their two low bits, in two different symbols
  reg a_in_reg = 1'b0;
  reg b_in_reg = 1'b0;
  reg a_out_reg = 1'b0;
  reg b_out_reg = 1'b0;
  reg a_symbol_reg = 1'b0;
  reg may_lose_reg = 1'b0;

  wire       accept = u_dut.group_accept && !flush;
  reg  [GROUP-1:0] in_a;
  reg  [GROUP-1:0] in_b;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < GROUP; lane = lane + 1) begin
      in_a[lane] = accept && lane < s_count && s_llrs[8*lane+:2] == MARK_A;
      in_b[lane] = accept && lane < s_count && s_llrs[8*lane+:2] == MARK_B;
      if (accept && lane < s_count) assume (s_llrs[8*lane+:2] != 2'd3);
    end
    if (in_a != 0) assume (!a_in_reg && (in_a & (in_a - 1'b1)) == 0);
    if (in_b != 0) assume (a_in_reg && !a_symbol_reg && !b_in_reg && (in_b & (in_b - 1'b1)) == 0);
  end

  // Marked LLRs seen on taken data beats
  wire       take = m_llr_tvalid && m_llr_tready;
  wire       data_beat = !m_llr_tuser[`PVL_TUSER_HEADER] && !m_llr_tuser[`PVL_TUSER_ABORT];
  reg  [7:0] out_a;
  reg  [7:0] out_b;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      out_a[lane] = take && data_beat && m_llr_tkeep[lane] && m_llr_tdata[8*lane+:2] == MARK_A;
      out_b[lane] = take && data_beat && m_llr_tkeep[lane] && m_llr_tdata[8*lane+:2] == MARK_B;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_in_reg     <= 1'b0;
      b_in_reg     <= 1'b0;
      a_out_reg    <= 1'b0;
      b_out_reg    <= 1'b0;
      a_symbol_reg <= 1'b0;
      may_lose_reg <= 1'b0;
    end else begin
      if (in_a != 0) begin
        a_in_reg     <= 1'b1;
        a_symbol_reg <= !s_last;
      end else if (accept && s_last) begin
        a_symbol_reg <= 1'b0;
      end
      if (in_b != 0) b_in_reg <= 1'b1;
      if (out_a != 0) a_out_reg <= 1'b1;
      if (out_b != 0) b_out_reg <= 1'b1;
      if (flush || u_dut.pack_clear) may_lose_reg <= 1'b1;
    end
  end

  // Each marked LLR leaves once, after it came, A before B, and neither is
  // lost unless a flush, drop or new header discarded it
`ifdef LLR_ORDER
  always @(*) begin
    if (rst_n && started_reg) begin
      if (out_a != 0) assert (a_in_reg && !a_out_reg && (out_a & (out_a - 1'b1)) == 0);
      if (out_b != 0) assert (b_in_reg && !b_out_reg && a_out_reg && (out_b & (out_b - 1'b1)) == 0);
      if (llr_idle && !may_lose_reg) assert (a_in_reg == a_out_reg && b_in_reg == b_out_reg);
    end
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
