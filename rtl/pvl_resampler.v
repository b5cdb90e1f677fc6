// Resampler and CP removal
`include "pvl_defs.vh"

module pvl_resampler (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    // Shared buses of which this unit reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `PVL_CFG_W-1:0] cfg_new,
    input  wire [   `PVL_CFG_W-1:0] cfg_old,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     cfg_epoch,
    input  wire                     s_valid,
    input  wire [`PVL_SAMPLE_W-1:0] s_sample,
    input  wire [ `PVL_INDEX_W-1:0] s_index,
    input  wire                     s_epoch,
    input  wire [ `PVL_CYCLE_W-1:0] cycle_count,
    input  wire                     frame_start,
    input  wire [ `PVL_INDEX_W-1:0] frame_boundary,
    input  wire [              1:0] frame_id,
    input  wire                     hdr_done,
    input  wire                     hdr_ok,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PVL_HDR_BITS-1:0] hdr_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     rs_stop,
    input  wire                     sco_valid,
    input  wire [             23:0] sco_phase,
    input  wire [             23:0] sco_rate,
    output wire                     m_valid,
    output wire [`PVL_SAMPLE_W-1:0] m_sample,
    output wire                     m_first,
    output wire                     m_last,
    output wire [  `PVL_STAG_W-1:0] m_tag,
    output wire                     ev_slip,
    output wire                     ev_insert
);

  localparam integer FARROW_LATENCY = 16;
  localparam integer TAPS = 9;
  localparam integer GAP_W = 11;
  localparam integer POSITION_W = 10;
  localparam integer NET_W = 10;
  localparam integer BACKOFF_W = 6;
  localparam [POSITION_W-1:0] LAST_POSITION = 10'd1023;
  localparam [GAP_W-1:0] CP_NORMAL = 11'd64;
  localparam [GAP_W-1:0] CP_SLIP = 11'd65;
  localparam [GAP_W-1:0] CP_INSERT = 11'd63;
  // First body sample is 64 - BACKOFF after the watch sample, plus the
  // interpolator look-ahead of 4, less the trigger sample itself.
  localparam [GAP_W-1:0] WATCH_GAP = 11'd67;
  localparam [`PVL_INDEX_W-1:0] WATCH_OFFSET = 32'd64;
  localparam integer LEAD_W = 24;
  localparam signed [LEAD_W-1:0] WATCH_LEAD = 24'sd64;
  localparam [`PVL_CYCLE_W-1:0] RELEASE_OFFSET =
      1023 + `PVL_L_FIX - (`PVL_LAT_AFE + 2048 + `PVL_LAT_BUF + `PVL_LAT_LUT);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_PREPARE_LOW = 3'd1;
  localparam [2:0] STATE_PREPARE_HIGH = 3'd2;
  localparam [2:0] STATE_WATCH = 3'd3;
  localparam [2:0] STATE_GAP = 3'd4;
  localparam [2:0] STATE_BODY = 3'd5;

  integer                     k;

  // Register the input
  reg                         in_valid_reg;
  reg     [`PVL_SAMPLE_W-1:0] in_sample_reg;
  reg     [ `PVL_INDEX_W-1:0] in_index_reg;
  reg                         in_epoch_reg;
  reg     [ `PVL_CYCLE_W-1:0] in_cycle_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
    end
    in_sample_reg <= s_sample;
    in_index_reg  <= s_index;
    in_cycle_reg  <= cycle_count;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_epoch_reg <= 1'b0;
    end else begin
      in_epoch_reg <= s_epoch;
    end
  end

  // Index of the latest input sample
  reg [LEAD_W-1:0] last_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_index_reg <= {LEAD_W{1'b0}};
    end else if (in_valid_reg) begin
      last_index_reg <= in_index_reg[LEAD_W-1:0];
    end
  end

  // Tap window, newest sample first
  reg [`PVL_SAMPLE_W-1:0] tap_reg[0:TAPS-1];

  always @(posedge clk) begin
    if (in_valid_reg) begin
      tap_reg[0] <= in_sample_reg;
      for (k = 1; k < TAPS; k = k + 1) begin
        tap_reg[k] <= tap_reg[k-1];
      end
    end
  end

  // Configuration of the watch sample
  wire [BACKOFF_W-1:0] backoff_new = cfg_new[`PVL_CFG_BACKOFF];
  wire [BACKOFF_W-1:0] backoff_old = cfg_old[`PVL_CFG_BACKOFF];
  wire [BACKOFF_W-1:0] in_backoff = (in_epoch_reg == cfg_epoch) ? backoff_new : backoff_old;

  // Frame and schedule state
  reg [2:0] state_reg;
  reg [`PVL_INDEX_W-1:0] boundary_reg;
  reg [1:0] frame_reg;
  reg queue_valid_reg;
  reg [`PVL_INDEX_W-1:0] queue_boundary_reg;
  reg [1:0] queue_frame_reg;
  reg [15:0] watch_low_reg;
  reg watch_borrow_reg;
  reg [`PVL_INDEX_W-1:0] watch_index_reg;
  reg signed [LEAD_W-1:0] watch_lead_reg;
  reg watch_late_reg;
  reg [GAP_W-1:0] gap_count_reg;
  reg [POSITION_W-1:0] position_reg;
  reg [`PVL_TYPE_W-1:0] kind_reg;
  reg [`PVL_SYMNUM_W-1:0] data_number_reg;
  reg signed [NET_W-1:0] net_slip_reg;
  reg pending_slip_reg;
  reg pending_insert_reg;
  reg stop_reg;
  reg final_reg;
  reg header_seen_reg;
  reg header_ok_reg;
  reg [`PVL_SYMNUM_W-1:0] symbol_limit_reg;
  reg [23:0] loop_phase_reg;
  reg [23:0] loop_rate_reg;
  reg [15:0] upcoming_bulk_reg;
  reg [23:0] upcoming_rate_reg;

  // Symbol in progress
  reg [`PVL_TYPE_W-1:0] symbol_type_reg;
  reg [1:0] symbol_frame_reg;
  reg [`PVL_SYMNUM_W-1:0] symbol_number_reg;
  reg [15:0] symbol_bulk_reg;
  reg [23:0] symbol_rate_reg;
  reg symbol_epoch_reg;
  reg [`PVL_CYCLE_W-1:0] symbol_release_reg;

  // Bulk fraction and slip decision
  reg signed [NET_W:0] bulk_high_reg;
  reg [13:0] bulk_low_reg;
  reg next_slip_reg;
  reg next_insert_reg;
  reg [15:0] next_bulk_reg;

  wire signed [NET_W:0] bulk_high_minus = bulk_high_reg - 11'sd1;
  wire signed [NET_W:0] bulk_high_plus = bulk_high_reg + 11'sd1;
  wire bulk_slip = (bulk_high_reg > 11'sd0) || (bulk_high_reg == 11'sd0 && bulk_low_reg > 14'd8192);
  wire bulk_insert = (bulk_high_reg < -11'sd1) || (bulk_high_reg == -11'sd1 && bulk_low_reg < 14'd8192);
  wire signed [NET_W:0] bulk_high_next = bulk_slip ? bulk_high_minus : (bulk_insert ? bulk_high_plus : bulk_high_reg);
  wire signed [NET_W-1:0] phase_high = loop_phase_reg[23:14];

  always @(posedge clk) begin
    bulk_high_reg   <= {phase_high[NET_W-1], phase_high} - {net_slip_reg[NET_W-1], net_slip_reg};
    bulk_low_reg    <= loop_phase_reg[13:0];
    next_slip_reg   <= bulk_slip;
    next_insert_reg <= bulk_insert;
    if (bulk_high_next > 11'sd1) begin
      next_bulk_reg <= 16'h7FFF;
    end else if (bulk_high_next < -11'sd2) begin
      next_bulk_reg <= 16'h8000;
    end else begin
      next_bulk_reg <= {bulk_high_next[1:0], bulk_low_reg};
    end
  end

  // Schedule decisions for the input sample
  wire in_gap = (state_reg == STATE_GAP);
  wire in_body = (state_reg == STATE_BODY);
  wire start_sample = in_valid_reg && in_gap && (gap_count_reg == {GAP_W{1'b0}});
  wire body_sample = in_valid_reg && in_body;
  wire end_sample = body_sample && (position_reg == LAST_POSITION);
  wire stop_now = stop_reg || (header_seen_reg && !header_ok_reg);
  wire beyond_limit = (kind_reg == `PVL_TYPE_DATA) && header_seen_reg && header_ok_reg &&
      (data_number_reg >= symbol_limit_reg);
  wire begin_body = start_sample;
  wire frame_begun = in_body || (in_gap && kind_reg != `PVL_TYPE_TRAIN1);
  wire [`PVL_TYPE_W-1:0] begin_type = (stop_now || beyond_limit) ? `PVL_TYPE_FLUSH : kind_reg;
  wire begin_data = (begin_type == `PVL_TYPE_DATA);
  wire watch_hit = in_valid_reg && (state_reg == STATE_WATCH) && (in_index_reg == watch_index_reg);
  // A frame held behind a long one can become active more than 2^15 samples
  // after its watch sample, where the 16-bit test alone would wait for the
  // index to wrap. The lead of the watch sample over the last input, taken
  // over 24 bits while the frame is prepared, catches that case.
  wire watch_passed = ((watch_index_reg[15:0] - in_index_reg[15:0]) > 16'd32767) || watch_late_reg;
  wire frame_missed = in_valid_reg && (state_reg == STATE_WATCH) && !watch_hit && watch_passed;
  wire activate = (state_reg == STATE_IDLE) && queue_valid_reg;

  // Lead of the boundary over the latest input, read in STATE_PREPARE_HIGH
  always @(posedge clk) begin
    watch_lead_reg <= boundary_reg[LEAD_W-1:0] - last_index_reg;
  end
  wire trigger = begin_body || body_sample;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg          <= STATE_IDLE;
      queue_valid_reg    <= 1'b0;
      watch_late_reg     <= 1'b0;
      gap_count_reg      <= {GAP_W{1'b0}};
      position_reg       <= {POSITION_W{1'b0}};
      kind_reg           <= `PVL_TYPE_TRAIN1;
      data_number_reg    <= {`PVL_SYMNUM_W{1'b0}};
      net_slip_reg       <= {NET_W{1'b0}};
      pending_slip_reg   <= 1'b0;
      pending_insert_reg <= 1'b0;
      stop_reg           <= 1'b0;
      final_reg          <= 1'b0;
      header_seen_reg    <= 1'b0;
      header_ok_reg      <= 1'b0;
      symbol_limit_reg   <= {`PVL_SYMNUM_W{1'b0}};
      loop_phase_reg     <= 24'd0;
      loop_rate_reg      <= 24'd0;
      upcoming_bulk_reg  <= 16'd0;
      upcoming_rate_reg  <= 24'd0;
      symbol_type_reg    <= `PVL_TYPE_TRAIN1;
      symbol_frame_reg   <= 2'd0;
      symbol_number_reg  <= {`PVL_SYMNUM_W{1'b0}};
      symbol_bulk_reg    <= 16'd0;
      symbol_rate_reg    <= 24'd0;
      symbol_epoch_reg   <= 1'b0;
      symbol_release_reg <= {`PVL_CYCLE_W{1'b0}};
    end else begin
      // Hold a frame that arrives while another is active
      if (frame_start && (state_reg != STATE_IDLE || queue_valid_reg)) begin
        queue_valid_reg    <= 1'b1;
        queue_boundary_reg <= frame_boundary;
        queue_frame_reg    <= frame_id;
      end else if (activate) begin
        queue_valid_reg <= 1'b0;
      end

      // Frame control inputs
      if (state_reg != STATE_IDLE) begin
        // Take a stop only once the frame has a body, because an earlier one
        // can belong to the frame before.
        if (rs_stop && frame_begun) begin
          stop_reg <= 1'b1;
        end
        if (hdr_done) begin
          header_seen_reg  <= 1'b1;
          header_ok_reg    <= hdr_ok;
          symbol_limit_reg <= hdr_bits[53:43];
        end
        if (sco_valid) begin
          loop_phase_reg <= sco_phase;
          loop_rate_reg  <= sco_rate;
        end
      end

      case (state_reg)
        STATE_IDLE: begin
          if (frame_start && !queue_valid_reg) begin
            boundary_reg <= frame_boundary;
            frame_reg    <= frame_id;
            state_reg    <= STATE_PREPARE_LOW;
          end else if (activate) begin
            boundary_reg <= queue_boundary_reg;
            frame_reg    <= queue_frame_reg;
            state_reg    <= STATE_PREPARE_LOW;
          end
          stop_reg           <= 1'b0;
          header_seen_reg    <= 1'b0;
          header_ok_reg      <= 1'b0;
          net_slip_reg       <= {NET_W{1'b0}};
          pending_slip_reg   <= 1'b0;
          pending_insert_reg <= 1'b0;
          loop_phase_reg     <= 24'd0;
          loop_rate_reg      <= 24'd0;
        end

        STATE_PREPARE_LOW: begin
          {watch_borrow_reg, watch_low_reg} <= {1'b0, boundary_reg[15:0]} - {1'b0, WATCH_OFFSET[15:0]};
          state_reg <= STATE_PREPARE_HIGH;
        end

        STATE_PREPARE_HIGH: begin
          watch_index_reg <= {boundary_reg[31:16] - {15'd0, watch_borrow_reg}, watch_low_reg};
          watch_late_reg <= (watch_lead_reg < WATCH_LEAD);
          state_reg <= STATE_WATCH;
        end

        STATE_WATCH: begin
          if (watch_hit) begin
            gap_count_reg <= WATCH_GAP - {{(GAP_W - BACKOFF_W) {1'b0}}, in_backoff};
            kind_reg      <= `PVL_TYPE_TRAIN1;
            state_reg     <= STATE_GAP;
          end else if (frame_missed) begin
            state_reg <= STATE_IDLE;
          end
        end

        STATE_GAP: begin
          if (begin_body) begin
            position_reg       <= 10'd1;
            symbol_type_reg    <= begin_type;
            symbol_frame_reg   <= frame_reg;
            symbol_number_reg  <= begin_data ? data_number_reg : {`PVL_SYMNUM_W{1'b0}};
            symbol_bulk_reg    <= begin_data ? upcoming_bulk_reg : 16'd0;
            symbol_rate_reg    <= begin_data ? upcoming_rate_reg : 24'd0;
            symbol_epoch_reg   <= in_epoch_reg;
            symbol_release_reg <= in_cycle_reg + RELEASE_OFFSET;
            final_reg          <= stop_now || beyond_limit;
            pending_slip_reg   <= 1'b0;
            pending_insert_reg <= 1'b0;
            state_reg          <= STATE_BODY;
          end else if (in_valid_reg) begin
            gap_count_reg <= gap_count_reg - 11'd1;
          end
        end

        STATE_BODY: begin
          if (body_sample) begin
            position_reg <= position_reg + 10'd1;
          end
          if (end_sample) begin
            state_reg <= STATE_GAP;
            case (symbol_type_reg)
              `PVL_TYPE_TRAIN1: begin
                kind_reg      <= `PVL_TYPE_TRAIN2;
                gap_count_reg <= CP_NORMAL;
              end
              // Push TRAIN2 out of the FFT inside the header extension
              `PVL_TYPE_TRAIN2: begin
                kind_reg      <= `PVL_TYPE_FLUSH;
                gap_count_reg <= CP_NORMAL;
              end
              `PVL_TYPE_FLUSH: begin
                if (final_reg) begin
                  state_reg <= STATE_IDLE;
                end else begin
                  kind_reg      <= `PVL_TYPE_HEADER;
                  gap_count_reg <= CP_NORMAL;
                end
              end
              `PVL_TYPE_HEADER, `PVL_TYPE_DATA: begin
                kind_reg <= `PVL_TYPE_DATA;
                data_number_reg    <= (symbol_type_reg == `PVL_TYPE_DATA) ?
                    symbol_number_reg + 11'd1 : {`PVL_SYMNUM_W{1'b0}};
                upcoming_bulk_reg <= next_bulk_reg;
                upcoming_rate_reg <= loop_rate_reg;
                pending_slip_reg <= next_slip_reg;
                pending_insert_reg <= next_insert_reg;
                if (next_slip_reg) begin
                  gap_count_reg <= CP_SLIP;
                  net_slip_reg  <= net_slip_reg + 10'sd1;
                end else if (next_insert_reg) begin
                  gap_count_reg <= CP_INSERT;
                  net_slip_reg  <= net_slip_reg - 10'sd1;
                end else begin
                  gap_count_reg <= CP_NORMAL;
                end
              end
              default: begin
                state_reg <= STATE_IDLE;
              end
            endcase
          end
        end

        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Interpolator input stage
  reg                           t1_valid_reg;
  reg                           t1_first_reg;
  reg                           t1_last_reg;
  reg                           t1_flush_reg;
  reg                           t1_slip_reg;
  reg                           t1_insert_reg;
  reg  [        POSITION_W-1:0] t1_position_reg;
  wire [TAPS*`PVL_SAMPLE_W-1:0] farrow_taps;

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_first_reg <= 1'b0;
      t1_last_reg  <= 1'b0;
    end else begin
      t1_first_reg <= begin_body;
      t1_last_reg  <= end_sample;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      t1_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= trigger;
    end
    t1_flush_reg    <= begin_body ? (begin_type == `PVL_TYPE_FLUSH) : (symbol_type_reg == `PVL_TYPE_FLUSH);
    t1_slip_reg <= begin_body && pending_slip_reg;
    t1_insert_reg <= begin_body && pending_insert_reg;
    t1_position_reg <= begin_body ? {POSITION_W{1'b0}} : position_reg;
  end

  genvar g;
  generate
    for (g = 0; g < TAPS; g = g + 1) begin : g_taps
      assign farrow_taps[g*`PVL_SAMPLE_W+:`PVL_SAMPLE_W] = tap_reg[g];
    end
  endgenerate

  // Drift interpolator
  wire                     farrow_valid;
  wire [`PVL_SAMPLE_W-1:0] farrow_sample;

  pvl_farrow u_farrow (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .s_valid   (t1_valid_reg),
      .s_taps    (farrow_taps),
      .s_rate    (symbol_rate_reg),
      .s_position(t1_position_reg),
      .m_valid   (farrow_valid),
      .m_sample  (farrow_sample)
  );

  // Delay the sideband with the interpolator
  reg [FARROW_LATENCY-1:0] first_delay_reg;
  reg [FARROW_LATENCY-1:0] last_delay_reg;
  reg [FARROW_LATENCY-1:0] flush_delay_reg;
  reg [FARROW_LATENCY-1:0] slip_delay_reg;
  reg [FARROW_LATENCY-1:0] insert_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_delay_reg  <= {FARROW_LATENCY{1'b0}};
      last_delay_reg   <= {FARROW_LATENCY{1'b0}};
      flush_delay_reg  <= {FARROW_LATENCY{1'b0}};
      slip_delay_reg   <= {FARROW_LATENCY{1'b0}};
      insert_delay_reg <= {FARROW_LATENCY{1'b0}};
    end else begin
      first_delay_reg  <= {first_delay_reg[FARROW_LATENCY-2:0], t1_first_reg};
      last_delay_reg   <= {last_delay_reg[FARROW_LATENCY-2:0], t1_last_reg};
      flush_delay_reg  <= {flush_delay_reg[FARROW_LATENCY-2:0], t1_flush_reg};
      slip_delay_reg   <= {slip_delay_reg[FARROW_LATENCY-2:0], t1_slip_reg};
      insert_delay_reg <= {insert_delay_reg[FARROW_LATENCY-2:0], t1_insert_reg};
    end
  end

  // Output stage
  reg                      out_valid_reg;
  reg  [`PVL_SAMPLE_W-1:0] out_sample_reg;
  reg                      out_first_reg;
  reg                      out_last_reg;
  reg  [  `PVL_STAG_W-1:0] out_tag_reg;
  reg                      out_slip_reg;
  reg                      out_insert_reg;
  wire                     delayed_first = first_delay_reg[FARROW_LATENCY-1];
  wire [  `PVL_STAG_W-1:0] symbol_tag;

  assign symbol_tag[`PVL_STAG_EPOCH]   = symbol_epoch_reg;
  assign symbol_tag[`PVL_STAG_FRAME]   = symbol_frame_reg;
  assign symbol_tag[`PVL_STAG_TYPE]    = symbol_type_reg;
  assign symbol_tag[`PVL_STAG_SYMBOL]  = symbol_number_reg;
  assign symbol_tag[`PVL_STAG_BULK]    = symbol_bulk_reg;
  assign symbol_tag[`PVL_STAG_RELEASE] = symbol_release_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg  <= 1'b0;
      out_slip_reg   <= 1'b0;
      out_insert_reg <= 1'b0;
      out_first_reg  <= 1'b0;
      out_last_reg   <= 1'b0;
    end else begin
      out_valid_reg  <= farrow_valid;
      out_slip_reg   <= farrow_valid && delayed_first && slip_delay_reg[FARROW_LATENCY-1];
      out_insert_reg <= farrow_valid && delayed_first && insert_delay_reg[FARROW_LATENCY-1];
      out_first_reg  <= delayed_first;
      out_last_reg   <= last_delay_reg[FARROW_LATENCY-1];
    end
    out_sample_reg <= flush_delay_reg[FARROW_LATENCY-1] ? {`PVL_SAMPLE_W{1'b0}} : farrow_sample;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_tag_reg <= {`PVL_STAG_W{1'b0}};
    end else begin
      out_tag_reg <= symbol_tag;
    end
  end

  assign m_valid   = out_valid_reg;
  assign m_sample  = out_sample_reg;
  assign m_first   = out_first_reg;
  assign m_last    = out_last_reg;
  assign m_tag     = out_tag_reg;
  assign ev_slip   = out_slip_reg;
  assign ev_insert = out_insert_reg;

endmodule
