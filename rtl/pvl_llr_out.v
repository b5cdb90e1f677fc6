// LLR output buffer and stream
`include "pvl_defs.vh"

module pvl_llr_out #(
    parameter DEPTH = `PVL_LLR_BUF_BEATS
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                flush,
    input  wire [            `PVL_CYCLE_W-1:0] cycle_count,
    input  wire                                hdr_done,
    input  wire                                hdr_ok,
    input  wire [           `PVL_HDR_BITS-1:0] hdr_bits,
    input  wire                                s_valid,
    input  wire [                         3:0] s_count,
    input  wire [`PVL_MAX_BITS*`PVL_LLR_W-1:0] s_llrs,
    input  wire                                s_first,
    input  wire                                s_last,
    // Only the symbol number and the release cycle of the tag are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `PVL_STAG_W-1:0] s_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                        63:0] m_llr_tdata,
    output wire [                         7:0] m_llr_tkeep,
    output wire [        `PVL_LLR_TUSER_W-1:0] m_llr_tuser,
    output wire                                m_llr_tlast,
    output wire                                m_llr_tvalid,
    input  wire                                m_llr_tready,
    output wire                                ev_llr_drop,
    output wire                                llr_idle
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam WORD_W = 64 + 8 + 3 + 1;
  localparam SYMBOL_W = `PVL_SYMNUM_W;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_W = 2;
  localparam ABORT_W = 8;
  localparam [ABORT_W-1:0] ABORT_NONE = {ABORT_W{1'b0}};
  localparam [ABORT_W-1:0] ABORT_ONE = {{(ABORT_W - 1) {1'b0}}, 1'b1};
  localparam [ABORT_W-1:0] ABORT_MAX = {ABORT_W{1'b1}};
  localparam [ADDR_W:0] DEPTH_FULL = DEPTH;
  localparam [ADDR_W:0] DEPTH_DATA = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH - 1;

  // Beat kinds stored beside the data
  localparam [2:0] KIND_HEADER = 3'b100;
  localparam [2:0] KIND_ABORT = 3'b101;
  localparam [2:0] KIND_ABORT_CLOSE = 3'b110;

  // Frame states of the write side
  localparam [1:0] FRAME_IDLE = 2'd0;
  localparam [1:0] FRAME_OPEN = 2'd1;
  localparam [1:0] FRAME_DROPPED = 2'd2;

  // Header field
  localparam HDR_NSYM_LSB = 43;

  // Word fields
  localparam W_LAST = WORD_W - 1;
  localparam W_KIND = W_LAST - 1;
  localparam W_KEEP = 71;

  reg  [             1:0] frame_reg;
  reg  [    SYMBOL_W-1:0] nsym_reg;
  reg                     hdr_pending_reg;
  reg  [            63:0] hdr_data_reg;
  reg  [     ABORT_W-1:0] abort_count_reg;
  reg                     entry_open_reg;
  reg                     drop_reg;
  reg                     out_open_reg;

  // ---------------------------------------------------------------------------
  // Packing ring

  wire                    pack_valid;
  wire                    pack_take;
  wire [            63:0] pack_data;
  wire [             7:0] pack_keep;
  wire                    pack_sos;
  wire                    pack_eos;
  wire                    pack_final;
  wire [    SYMBOL_W-1:0] pack_symbol;
  wire [`PVL_CYCLE_W-1:0] pack_release;
  wire                    pack_empty;
  wire                    pack_no_room;
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    pack_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    pack_clear;
  wire                    group_accept;
  wire [    SYMBOL_W-1:0] group_symbol;

  assign group_symbol = s_tag[`PVL_STAG_SYMBOL];
  assign group_accept = s_valid && (frame_reg == FRAME_OPEN) && !hdr_done;

  pvl_llr_pack u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (pack_clear),
      .s_valid   (group_accept),
      .s_count   (s_count),
      .s_llrs    (s_llrs),
      .s_first   (s_first),
      .s_last    (s_last),
      .s_final   (group_symbol == nsym_reg - {{(SYMBOL_W - 1) {1'b0}}, 1'b1}),
      .s_symbol  (group_symbol),
      .s_release (s_tag[`PVL_STAG_RELEASE]),
      .m_valid   (pack_valid),
      .m_take    (pack_take),
      .m_data    (pack_data),
      .m_keep    (pack_keep),
      .m_sos     (pack_sos),
      .m_eos     (pack_eos),
      .m_final   (pack_final),
      .m_symbol  (pack_symbol),
      .m_release (pack_release),
      .m_empty   (pack_empty),
      .m_no_room (pack_no_room),
      .m_overflow(pack_overflow)
  );

  // ---------------------------------------------------------------------------
  // Buffer occupancy and release entries

  reg  [    ADDR_W:0] level_reg;
  reg  [  ADDR_W-1:0] write_addr_reg;
  reg  [  ADDR_W-1:0] read_addr_reg;
  wire                release_full;
  wire                release_push;
  wire                release_pop;
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                release_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SYMBOL_W-1:0] release_symbol;
  wire                release_due;

  // ---------------------------------------------------------------------------
  // Write arbitration, one beat a clock

  wire                data_room;
  wire                ring_turn;
  wire                ring_wait;
  wire                ring_drop;
  wire                ring_write;
  wire                abort_turn;
  wire                header_turn;
  wire                header_drop;
  wire                header_write;
  wire                buffer_write;
  reg  [  WORD_W-1:0] write_word;
  wire                ring_overrun;
  wire                frame_drop;
  wire                close_open;

  // Write owed abort beats first, then a pending header beat, then the ring.
  // A ring beat that waits behind them is still dropped when the buffer has
  // no room for it, so the ring cannot overrun during a stall.
  assign data_room = (level_reg < DEPTH_DATA);
  assign ring_turn = pack_valid && !flush;
  assign ring_wait = (abort_count_reg != ABORT_NONE) || hdr_pending_reg;
  assign ring_drop = ring_turn && (!data_room || (!ring_wait && pack_sos && release_full));
  assign ring_write = ring_turn && !ring_wait && !ring_drop;
  assign abort_turn = !flush && (abort_count_reg != ABORT_NONE) && (level_reg < DEPTH_FULL);
  assign header_turn = !flush && (abort_count_reg == ABORT_NONE) && hdr_pending_reg;
  assign header_drop = header_turn && !data_room;
  assign header_write = header_turn && data_room;
  assign buffer_write = ring_write || abort_turn || header_write;
  // Drop the frame when a group finds the waiting ring full
  assign ring_overrun = pack_no_room && !flush;
  assign frame_drop = ring_drop || header_drop || ring_overrun;
  assign pack_take = ring_write;

  // End the open frame at a drop or a new header, and empty the ring with it
  assign close_open = hdr_done && !flush && (frame_reg == FRAME_OPEN);
  assign pack_clear = flush || frame_drop || close_open;

  always @(*) begin
    if (ring_write) begin
      write_word = {pack_final && pack_eos, 1'b0, pack_eos, pack_sos, pack_keep, pack_data};
    end else if (abort_turn) begin
      write_word = {1'b1, entry_open_reg ? KIND_ABORT_CLOSE : KIND_ABORT, 8'h00, 64'd0};
    end else begin
      write_word = {1'b0, KIND_HEADER, 8'hFF, hdr_data_reg};
    end
  end

  assign release_push = ring_write && pack_sos;

  // Frame state
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_reg       <= FRAME_IDLE;
      nsym_reg        <= {SYMBOL_W{1'b0}};
      hdr_pending_reg <= 1'b0;
      abort_count_reg <= ABORT_NONE;
      entry_open_reg  <= 1'b0;
      drop_reg        <= 1'b0;
    end else if (flush) begin
      frame_reg <= FRAME_IDLE;
      hdr_pending_reg <= 1'b0;
      entry_open_reg <= 1'b0;
      drop_reg <= 1'b0;
      abort_count_reg <= ((frame_reg == FRAME_OPEN) || (abort_count_reg != ABORT_NONE) || out_open_reg) ? ABORT_ONE : ABORT_NONE;
    end else begin
      drop_reg <= frame_drop;

      // Count the abort beats still owed. Only the oldest of them can end a
      // frame whose header beat was written, so the count saturates and the
      // beats lost past ABORT_MAX are those of frames that sent no beat.
      if (abort_turn && !(frame_drop || close_open)) begin
        abort_count_reg <= abort_count_reg - ABORT_ONE;
      end else if ((frame_drop || close_open) && !abort_turn && (abort_count_reg != ABORT_MAX)) begin
        abort_count_reg <= abort_count_reg + ABORT_ONE;
      end

      // Track the symbol whose release entry is open
      if (ring_write && pack_sos) begin
        entry_open_reg <= !pack_eos;
      end else if (ring_write && pack_eos) begin
        entry_open_reg <= 1'b0;
      end else if (abort_turn) begin
        entry_open_reg <= 1'b0;
      end

      if (header_write || frame_drop) begin
        hdr_pending_reg <= 1'b0;
      end

      if (hdr_done) begin
        if (hdr_ok) begin
          frame_reg       <= FRAME_OPEN;
          nsym_reg        <= hdr_bits[HDR_NSYM_LSB+:SYMBOL_W];
          hdr_pending_reg <= 1'b1;
        end else begin
          frame_reg       <= FRAME_IDLE;
          hdr_pending_reg <= 1'b0;
        end
      end else if (frame_drop) begin
        frame_reg <= FRAME_DROPPED;
      end else if (ring_write && pack_eos && pack_final) begin
        frame_reg <= FRAME_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (hdr_done) begin
      hdr_data_reg <= hdr_bits;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat buffer

  wire [WORD_W-1:0] read_word;
  wire              read_issue;
  reg               read_flight_reg;
  reg  [ QUEUE_W:0] queue_level_reg;

  pvl_ram_stream #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(flush),
      .wr_en  (buffer_write),
      .wr_addr(write_addr_reg),
      .wr_data(write_word),
      .rd_en  (read_issue),
      .rd_addr(read_addr_reg),
      .rd_data(read_word)
  );

  // Read ahead while the queue has room
  assign read_issue = !flush && (level_reg != {(ADDR_W + 1) {1'b0}})
                      && ({1'b0, queue_level_reg} + {2'b00, read_flight_reg} < QUEUE_DEPTH - 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg       <= {(ADDR_W + 1) {1'b0}};
      write_addr_reg  <= {ADDR_W{1'b0}};
      read_addr_reg   <= {ADDR_W{1'b0}};
      read_flight_reg <= 1'b0;
    end else if (flush) begin
      level_reg       <= {(ADDR_W + 1) {1'b0}};
      read_addr_reg   <= write_addr_reg;
      read_flight_reg <= 1'b0;
    end else begin
      read_flight_reg <= read_issue;
      if (buffer_write && !read_issue) begin
        level_reg <= level_reg + {{ADDR_W{1'b0}}, 1'b1};
      end else if (!buffer_write && read_issue) begin
        level_reg <= level_reg - {{ADDR_W{1'b0}}, 1'b1};
      end
      if (buffer_write) begin
        write_addr_reg <= (write_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : write_addr_reg + {{(ADDR_W - 1) {1'b0}}, 1'b1};
      end
      if (read_issue) begin
        read_addr_reg <= (read_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : read_addr_reg + {{(ADDR_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read queue, which also registers the RAM output

  reg  [ WORD_W-1:0] queue_reg       [0:QUEUE_DEPTH-1];
  reg  [QUEUE_W-1:0] queue_write_reg;
  reg  [QUEUE_W-1:0] queue_read_reg;
  wire [ WORD_W-1:0] head;
  wire               head_valid;
  wire               head_eos;
  wire               head_data;
  wire               head_ready;
  wire               out_load;
  reg                out_valid_reg;

  assign head       = queue_reg[queue_read_reg];
  assign head_valid = (queue_level_reg != {(QUEUE_W + 1) {1'b0}});
  assign head_data  = !head[W_KIND];
  assign head_eos   = head_data && head[W_KIND-1];
  assign head_ready = head_valid && (!head_eos || release_due);
  assign out_load   = head_ready && (!out_valid_reg || m_llr_tready) && !flush;

  always @(posedge clk) begin
    if (read_flight_reg) begin
      queue_reg[queue_write_reg] <= read_word;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      queue_write_reg <= {QUEUE_W{1'b0}};
      queue_read_reg  <= {QUEUE_W{1'b0}};
      queue_level_reg <= {(QUEUE_W + 1) {1'b0}};
    end else begin
      if (read_flight_reg) begin
        queue_write_reg <= queue_write_reg + {{(QUEUE_W - 1) {1'b0}}, 1'b1};
      end
      if (out_load) begin
        queue_read_reg <= queue_read_reg + {{(QUEUE_W - 1) {1'b0}}, 1'b1};
      end
      if (read_flight_reg && !out_load) begin
        queue_level_reg <= queue_level_reg + {{QUEUE_W{1'b0}}, 1'b1};
      end else if (!read_flight_reg && out_load) begin
        queue_level_reg <= queue_level_reg - {{QUEUE_W{1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Release entries

  assign release_pop = out_load && (head_eos || (head[W_KIND-:3] == KIND_ABORT_CLOSE));

  pvl_llr_release #(
      .DEPTH(16)
  ) u_release (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (flush),
      .cycle_count (cycle_count),
      .push        (release_push),
      .push_symbol (pack_symbol),
      .push_release(pack_release),
      .pop         (release_pop),
      .head_valid  (release_valid),
      .head_symbol (release_symbol),
      .head_due    (release_due),
      .full        (release_full)
  );

  // ---------------------------------------------------------------------------
  // Output register

  reg [63:0] out_data_reg;
  reg [7:0] out_keep_reg;
  reg [`PVL_LLR_TUSER_W-1:0] out_user_reg;
  reg out_last_reg;
  reg [`PVL_LLR_TUSER_W-1:0] user_next;

  always @(*) begin
    user_next = {`PVL_LLR_TUSER_W{1'b0}};
    if (head_data) begin
      user_next[`PVL_TUSER_SOS]    = head[W_KIND-2];
      user_next[`PVL_TUSER_EOS]    = head[W_KIND-1];
      user_next[`PVL_TUSER_SYMBOL] = release_symbol;
    end else if (head[W_KIND-:3] == KIND_HEADER) begin
      user_next[`PVL_TUSER_HEADER] = 1'b1;
    end else begin
      user_next[`PVL_TUSER_ABORT] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_open_reg  <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_reg <= 1'b1;
        if (head[W_LAST]) begin
          out_open_reg <= 1'b0;
        end else if (!head_data && (head[W_KIND-:3] == KIND_HEADER)) begin
          out_open_reg <= 1'b1;
        end
      end else if (m_llr_tready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_data_reg <= head[63:0];
      out_keep_reg <= head[W_KEEP-:8];
    end
  end

  // Reset the beat's sidebands, so tlast and tuser are known from reset
  always @(posedge clk) begin
    if (!rst_n) begin
      out_user_reg <= {`PVL_LLR_TUSER_W{1'b0}};
      out_last_reg <= 1'b0;
    end else if (out_load) begin
      out_user_reg <= user_next;
      out_last_reg <= head[W_LAST];
    end
  end

  assign m_llr_tdata = out_data_reg;
  assign m_llr_tkeep = out_keep_reg;
  assign m_llr_tuser = out_user_reg;
  assign m_llr_tlast = out_last_reg;
  // Drop the beat as soon as rst_n falls, ahead of the synchronous reset
  assign m_llr_tvalid = out_valid_reg && rst_n;
  assign ev_llr_drop = drop_reg;
  assign llr_idle     = (level_reg == {(ADDR_W + 1) {1'b0}}) && !read_flight_reg && !head_valid
                        && !out_valid_reg && pack_empty && (frame_reg != FRAME_OPEN)
                        && (abort_count_reg == ABORT_NONE) && !hdr_pending_reg;

endmodule
