// Channel estimation
`include "pvl_defs.vh"

module pvl_chest #(
    parameter ACO_BUILD = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    // Only the channel-estimation fields and SCO_EN are used.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [   `PVL_CFG_W-1:0] cfg_new,
    input  wire [   `PVL_CFG_W-1:0] cfg_old,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                     cfg_epoch,
    input  wire [`PVL_CAL_BUS_W-1:0] cal_new,
    input  wire [`PVL_CAL_BUS_W-1:0] cal_old,
    input  wire                     hdr_done,
    input  wire                     hdr_ok,
    input  wire [`PVL_HDR_BITS-1:0] hdr_bits,
    input  wire [             23:0] sco_rate,
    input  wire                     clip_valid,
    input  wire [             15:0] clip_ratio,
    input  wire [  `PVL_STAG_W-1:0] clip_tag,
    input  wire                     s_valid,
    input  wire [     `PVL_K_W-1:0] s_k,
    input  wire [   `PVL_BIN_W-1:0] s_re,
    input  wire [   `PVL_BIN_W-1:0] s_im,
    input  wire                     s_pilot,
    input  wire                     s_first,
    input  wire                     s_last,
    input  wire [  `PVL_STAG_W-1:0] s_tag,
    output wire                     m_valid,
    output wire [     `PVL_K_W-1:0] m_k,
    output wire [   `PVL_BIN_W-1:0] m_y_re,
    output wire [   `PVL_BIN_W-1:0] m_y_im,
    output wire [   `PVL_BIN_W-1:0] m_h_re,
    output wire [   `PVL_BIN_W-1:0] m_h_im,
    output wire [             15:0] m_noise,
    output wire                     m_first,
    output wire                     m_last,
    output wire [  `PVL_STAG_W-1:0] m_tag,
    output wire                     pg_valid,
    output wire [             15:0] pg_gain_re,
    output wire [             15:0] pg_gain_im,
    output wire [             15:0] pg_slope,
    output reg  [  `PVL_STAG_W-1:0] pg_tag,
    output wire                     ps_valid,
    output wire [             15:0] ps_slope,
    output wire                     sco_err_valid,
    output wire [             15:0] sco_err,
    output wire                     sco_init_valid,
    output wire [             23:0] sco_init_rate,
    output wire                     fine_valid,
    output wire [             15:0] fine_offset,
    output wire [             15:0] fine_rate,
    output reg  [              1:0] fine_frame
);

  localparam DEPTH = `PVL_NHALF;
  localparam ADDR_W = `PVL_K_W;
  localparam Y_W = 2 * `PVL_BIN_W;
  localparam [8:0] TRAIN_SEED = 9'h0B5;
  localparam [8:0] PILOT_SEED = 9'h155;
  localparam [`PVL_K_W-1:0] K_LAST = {`PVL_K_W{1'b1}};
  localparam HEADER_KNOWN = 64 * ((ACO_BUILD != 0) ? `PVL_HDR_COPIES_ACO : `PVL_HDR_COPIES_DCO);
  localparam READ_LAT = 2;
  localparam [`PVL_K_W-1:0] SPAN_START = 9'd257;
  localparam [`PVL_K_W-1:0] PILOT_LAST_K = `PVL_PILOT_FIRST + (`PVL_NUM_PILOTS - 1) * `PVL_PILOT_SPACING;
  localparam [8:0] SCRAMBLE_SEED = `PVL_HDR_SCRAMBLE_SEED;
  localparam WEIGHT_ENTRIES = 64;
  localparam [15:0] WEIGHT_ONE = 16'd32768;
  localparam NSYM_W = `PVL_SYMNUM_W;
  localparam NSYM_LOW = 43;

`include "pvl_chest_weights.vh"

  // Slope sources
  localparam [1:0] SOURCE_TRAIN1 = 2'd0;
  localparam [1:0] SOURCE_TRAIN2 = 2'd1;
  localparam [1:0] SOURCE_HEADER = 2'd2;

  // PN helpers
  function [8:0] pn_step;
    input [8:0] state;
    begin
      pn_step = {state[7:0], state[8] ^ state[4]};
    end
  endfunction

  function [15:0] pn_bits16;
    input [8:0] state;
    integer step;
    reg [8:0] current;
    begin
      pn_bits16 = 16'd0;
      current = state;
      for (step = 0; step < 16; step = step + 1) begin
        pn_bits16[step] = current[8];
        current = pn_step(current);
      end
    end
  endfunction

  function [8:0] pn_advance16;
    input [8:0] state;
    integer step;
    reg [8:0] current;
    begin
      current = state;
      for (step = 0; step < 16; step = step + 1) current = pn_step(current);
      pn_advance16 = current;
    end
  endfunction

  localparam [15:0] HEADER_PILOT_BITS = pn_bits16(PILOT_SEED);

  // Frame control
  reg pass_open_reg;
  reg pilot_open_reg;
  reg frame_epoch_reg;
  reg [1:0] source_reg;
  reg [8:0] stream_pn_reg;
  reg trained_reg;
  reg channel_ready_reg;
  reg header_stored_reg;
  reg fit_reg;
  reg [8:0] next_pilot_pn_reg;
  reg [15:0] pilot_bits_reg;
  reg [15:0] pilot_bulk_reg;

  // Input decode
  wire [`PVL_TYPE_W-1:0] in_type = s_tag[`PVL_STAG_TYPE];
  wire in_train1 = (in_type == `PVL_TYPE_TRAIN1);
  wire in_train2 = (in_type == `PVL_TYPE_TRAIN2);
  wire in_header = (in_type == `PVL_TYPE_HEADER);
  wire in_data = (in_type == `PVL_TYPE_DATA);
  // Ignore a bin presented with flush. It belongs to the pass being
  // abandoned, and the flushed pipeline would drop it after its RAM accesses.
  wire in_valid = s_valid && !flush;
  wire data_bin = in_valid && !s_pilot && (pass_open_reg || s_k == 9'd1);
  wire pilot_bin = in_valid && s_pilot && (in_header || in_data) && (pilot_open_reg || s_first);
  wire forward_bin = data_bin && (in_header || in_data);
  wire train_bin = data_bin && (in_train1 || in_train2);
  wire active_k = (ACO_BUILD != 0) ? s_k[0] : (s_k != {`PVL_K_W{1'b0}});

  // Header replay
  reg replay_busy_reg;
  reg replay_pending_reg;
  wire replay_start;
  reg [`PVL_K_W-1:0] replay_k_reg;
  reg [8:0] replay_index_reg;
  reg [READ_LAT-1:0] replay_valid_reg;
  reg [8:0] scramble_reg;
  reg [READ_LAT-1:0] replay_known_reg;
  reg [READ_LAT-1:0] replay_negative_reg;
  reg [READ_LAT-1:0] replay_last_reg;
  reg [`PVL_K_W-1:0] replay_k_pipe_reg[0:READ_LAT-1];
  reg [Y_W-1:0] replay_y_reg;

  wire epoch_new = (frame_epoch_reg == cfg_epoch);
  wire [2:0] smooth_width = epoch_new ? cfg_new[`PVL_CFG_SMOOTH] : cfg_old[`PVL_CFG_SMOOTH];
  wire [5:0] backoff = epoch_new ? cfg_new[`PVL_CFG_BACKOFF] : cfg_old[`PVL_CFG_BACKOFF];
  wire sco_enable = epoch_new ? cfg_new[`PVL_CFG_SCO_EN] : cfg_old[`PVL_CFG_SCO_EN];
  wire [NSYM_W-1:0] header_nsym = hdr_bits[NSYM_LOW+:NSYM_W];
  wire [5:0] weight_index = (header_nsym >= WEIGHT_ENTRIES - 1) ? 6'd63 : header_nsym[5:0];
  wire frame_first_bin = train_bin && in_train1 && (s_k == 9'd1);
  reg header_passed_reg;
  reg [NSYM_W-1:0] data_count_reg;
  reg [NSYM_W-1:0] nsym_reg;
  reg frame_end_reg;
  reg [15:0] rate_weight_reg;
  reg loop_off_reg;
  reg [1:0] frame_id_reg;
  // Calibrate the first TRAIN1 bin by the epoch of its own tag, because
  // frame_epoch_reg takes that epoch only in the clock after it
  wire cal_epoch_new = frame_first_bin ? (s_tag[`PVL_STAG_EPOCH] == cfg_epoch) : epoch_new;
  wire cal_enable = cal_epoch_new ? cfg_new[`PVL_CFG_CAL_EN] : cfg_old[`PVL_CFG_CAL_EN];
  wire cal_valid;
  wire cal_span;
  wire [`PVL_K_W-1:0] cal_k;
  wire [15:0] cal_re;
  wire [15:0] cal_im;
  wire [15:0] cal_span_re;
  wire [15:0] cal_span_im;
  wire cal_known;
  wire cal_negative;
  wire cal_old_negative;
  wire cal_last;
  wire cal_train1;
  wire cal_train2;
  wire stream_bit;
  wire [8:0] stream_state;
  wire replay_issue;
  wire replay_pilot;
  wire replay_active;
  wire replay_data;
  wire slope_in_valid;
  wire [`PVL_K_W-1:0] slope_in_k;
  wire [15:0] slope_in_re;
  wire [15:0] slope_in_im;
  wire slope_in_known;
  wire slope_in_negative;
  wire slope_in_last;
  wire slope_valid;
  wire [39:0] slope_re;
  wire [39:0] slope_im;
  wire angles_valid;
  wire [15:0] angle1;
  wire [15:0] delta;
  wire [8:0] lag_state;
  wire lag_bit;
  wire span_rd_en;
  wire [ADDR_W-1:0] span_rd_addr;
  wire span_valid;
  wire [39:0] span_re;
  wire [39:0] span_im;
  reg [8:0] lag_pn_reg;
  reg span_from_y2_reg;
  wire pass_rd_en;
  wire [ADDR_W-1:0] pass_rd_addr;
  wire pass_wr_en;
  wire [ADDR_W-1:0] pass_wr_addr;
  wire [Y_W-1:0] pass_wr_h;
  wire [15:0] pass_wr_noise;
  wire pass_done;
  wire [5:0] pilot_scale;
  wire y1_we;
  wire y1_re;
  wire [ADDR_W-1:0] y1_addr;
  wire [Y_W-1:0] y1_rdata;
  wire y2_we;
  wire y2_re;
  wire [ADDR_W-1:0] y2_addr;
  wire [Y_W-1:0] y2_rdata;

  // Training values along the stream
  assign stream_state = (s_k == 9'd1) ? TRAIN_SEED : stream_pn_reg;
  assign stream_bit   = stream_state[8];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      stream_pn_reg <= TRAIN_SEED;
    end else if (train_bin && active_k) begin
      stream_pn_reg <= pn_step(stream_state);
    end
  end

  // Training values 256 subcarriers back
  assign lag_state = (s_k == SPAN_START) ? TRAIN_SEED : lag_pn_reg;
  assign lag_bit   = lag_state[8];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lag_pn_reg <= TRAIN_SEED;
    end else if (train_bin && active_k && s_k >= SPAN_START) begin
      lag_pn_reg <= pn_step(lag_state);
    end
  end

  // Lag-256 correlation of the training symbols
  pvl_chest_span u_span (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .s_valid       (cal_span),
      .s_k           (cal_k),
      .s_re          (cal_span_re),
      .s_im          (cal_span_im),
      .s_known       (cal_known),
      .s_negative    (cal_negative),
      .s_old_negative(cal_old_negative),
      .s_last        (cal_last),
      .ram_rd_en     (span_rd_en),
      .ram_rd_addr   (span_rd_addr),
      .ram_rd_data   (span_from_y2_reg ? y2_rdata : y1_rdata),
      .m_valid       (span_valid),
      .m_re          (span_re),
      .m_im          (span_im)
  );

  always @(posedge clk) begin
    span_from_y2_reg <= cal_train2;
  end

  // Accept only passes that started after a flush
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pass_open_reg  <= 1'b0;
      pilot_open_reg <= 1'b0;
    end else begin
      if (data_bin) pass_open_reg <= !s_last;
      if (pilot_bin) pilot_open_reg <= (s_k != PILOT_LAST_K);
    end
  end

  // Frame state
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      frame_epoch_reg   <= 1'b0;
      source_reg        <= SOURCE_TRAIN1;
      trained_reg       <= 1'b0;
      header_stored_reg <= 1'b0;
      fit_reg           <= 1'b0;
      channel_ready_reg <= 1'b0;
    end else begin
      fit_reg <= 1'b0;
      if (train_bin && in_train1 && s_k == 9'd1) begin
        frame_epoch_reg   <= s_tag[`PVL_STAG_EPOCH];
        trained_reg       <= 1'b0;
        header_stored_reg <= 1'b0;
        channel_ready_reg <= 1'b0;
      end
      if (angles_valid) channel_ready_reg <= 1'b1;
      if (train_bin) source_reg <= in_train1 ? SOURCE_TRAIN1 : SOURCE_TRAIN2;
      if (replay_issue) source_reg <= SOURCE_HEADER;
      if (angles_valid) trained_reg <= 1'b1;
      if (forward_bin && in_header && s_last) header_stored_reg <= 1'b1;
      if (hdr_done && trained_reg) begin
        trained_reg <= 1'b0;
        if (!hdr_ok) fit_reg <= 1'b1;
      end
    end
  end

  // Replay the header for the fine offset
  assign replay_issue  = replay_busy_reg;
  assign replay_pilot  = (replay_k_reg[4:0] == 5'd17);
  assign replay_active = (ACO_BUILD != 0) ? replay_k_reg[0] : 1'b1;
  assign replay_data   = replay_active && !replay_pilot;

  // Wait for the header's last bin when the header is decoded before it,
  // as the ACO build does, so the fit always uses the rate sampled at hdr_done
  assign replay_start = (hdr_done && trained_reg && hdr_ok && header_stored_reg)
      || (replay_pending_reg && header_stored_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      replay_pending_reg <= 1'b0;
    end else if (hdr_done && trained_reg && hdr_ok && !header_stored_reg) begin
      replay_pending_reg <= 1'b1;
    end else if (replay_start || (train_bin && in_train1 && s_k == 9'd1)) begin
      replay_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      replay_busy_reg  <= 1'b0;
      replay_k_reg     <= 9'd1;
      replay_index_reg <= 9'd0;
      replay_valid_reg <= {READ_LAT{1'b0}};
      scramble_reg     <= SCRAMBLE_SEED;
    end else begin
      replay_valid_reg <= {replay_valid_reg[READ_LAT-2:0], replay_issue};
      if (replay_start) begin
        replay_busy_reg  <= 1'b1;
        replay_k_reg     <= 9'd1;
        replay_index_reg <= 9'd0;
        scramble_reg     <= SCRAMBLE_SEED;
      end else if (replay_busy_reg) begin
        if (replay_data) begin
          replay_index_reg <= replay_index_reg + 9'd1;
          scramble_reg     <= pn_step(scramble_reg);
        end
        if (replay_k_reg == K_LAST) replay_busy_reg <= 1'b0;
        else replay_k_reg <= replay_k_reg + 9'd1;
      end
    end
  end

  always @(posedge clk) begin
    replay_known_reg[0] <= replay_pilot || (replay_data && replay_index_reg < HEADER_KNOWN);
    replay_negative_reg[0] <= replay_pilot ? HEADER_PILOT_BITS[replay_k_reg[8:5]]
                                           : hdr_bits[6'd63-replay_index_reg[5:0]] ^ scramble_reg[8];
    replay_last_reg[0] <= (replay_k_reg == K_LAST);
    replay_k_pipe_reg[0] <= replay_k_reg;
    replay_known_reg[1] <= replay_known_reg[0];
    replay_negative_reg[1] <= replay_negative_reg[0];
    replay_last_reg[1] <= replay_last_reg[0];
    replay_k_pipe_reg[1] <= replay_k_pipe_reg[0];
    replay_y_reg <= y1_rdata;
  end

  // Slope correlator input
  assign slope_in_valid = replay_valid_reg[READ_LAT-1] || train_bin;
  assign slope_in_k = replay_valid_reg[READ_LAT-1] ? replay_k_pipe_reg[READ_LAT-1] : s_k;
  assign slope_in_re = replay_valid_reg[READ_LAT-1] ? replay_y_reg[31:16] : s_re;
  assign slope_in_im = replay_valid_reg[READ_LAT-1] ? replay_y_reg[15:0] : s_im;
  assign slope_in_known = replay_valid_reg[READ_LAT-1] ? replay_known_reg[READ_LAT-1] : active_k;
  assign slope_in_negative = replay_valid_reg[READ_LAT-1] ? replay_negative_reg[READ_LAT-1] : stream_bit;
  assign slope_in_last = replay_valid_reg[READ_LAT-1] ? replay_last_reg[READ_LAT-1] : s_last;

  // Calibrate the correlator inputs
  pvl_chest_cal u_cal (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .s_enable      (cal_enable),
      .s_table       (cal_epoch_new ? cal_new : cal_old),
      .s_valid       (slope_in_valid),
      .s_span        (train_bin),
      .s_k           (slope_in_k),
      .s_re          (slope_in_re),
      .s_im          (slope_in_im),
      .s_known       (slope_in_known),
      .s_negative    (slope_in_negative),
      .s_old_negative(lag_bit),
      .s_last        (slope_in_last),
      .s_train1      (in_train1),
      .s_train2      (in_train2),
      .m_valid       (cal_valid),
      .m_span        (cal_span),
      .m_k           (cal_k),
      .m_re          (cal_re),
      .m_im          (cal_im),
      .m_span_re     (cal_span_re),
      .m_span_im     (cal_span_im),
      .m_known       (cal_known),
      .m_negative    (cal_negative),
      .m_old_negative(cal_old_negative),
      .m_last        (cal_last),
      .m_train1      (cal_train1),
      .m_train2      (cal_train2)
  );

  pvl_chest_slope u_slope (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .s_valid   (cal_valid),
      .s_k       (cal_k),
      .s_re      (cal_re),
      .s_im      (cal_im),
      .s_known   (cal_known),
      .s_negative(cal_negative),
      .s_last    (cal_last),
      .m_valid   (slope_valid),
      .m_re      (slope_re),
      .m_im      (slope_im)
  );

  // Find the frame's last DATA symbol for the loop's end-of-frame rate
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      header_passed_reg <= 1'b0;
      data_count_reg    <= {NSYM_W{1'b0}};
      nsym_reg          <= {NSYM_W{1'b0}};
      frame_end_reg     <= 1'b0;
      rate_weight_reg   <= 16'd0;
      loop_off_reg      <= 1'b0;
      frame_id_reg      <= 2'd0;
      fine_frame        <= 2'd0;
    end else begin
      frame_end_reg <= 1'b0;
      // Close a frame whose last DATA symbol never came, so that it still
      // gets its one fine offset before the next frame's
      if (frame_first_bin) begin
        header_passed_reg <= 1'b0;
        data_count_reg    <= {NSYM_W{1'b0}};
        frame_end_reg     <= header_passed_reg;
      end else if (pilot_bin && s_first && in_data && data_count_reg != {NSYM_W{1'b1}}) begin
        data_count_reg <= data_count_reg + 1'b1;
      end
      if (hdr_done && trained_reg) fine_frame <= frame_id_reg;
      if (frame_first_bin) frame_id_reg <= s_tag[`PVL_STAG_FRAME];
      if (hdr_done && trained_reg && hdr_ok) begin
        header_passed_reg <= 1'b1;
        nsym_reg          <= header_nsym;
        rate_weight_reg   <= sco_enable ? RATE_WEIGHTS[weight_index*16+:16] : WEIGHT_ONE;
        loop_off_reg      <= !sco_enable;
      end
      if (header_passed_reg && data_count_reg >= nsym_reg) begin
        header_passed_reg <= 1'b0;
        frame_end_reg     <= 1'b1;
      end
    end
  end

  pvl_chest_fine u_fine (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .s_slope_valid (slope_valid),
      .s_slope_source(source_reg),
      .s_slope_re    (slope_re),
      .s_slope_im    (slope_im),
      .s_span_valid  (span_valid),
      .s_span_re     (span_re),
      .s_span_im     (span_im),
      .s_fit         (fit_reg),
      .s_end         (frame_end_reg),
      .s_rate        (loop_off_reg ? 24'd0 : sco_rate),
      .s_weight      (rate_weight_reg),
      .s_train_weight(sco_enable ? 16'd0 : WEIGHT_ONE),
      .s_backoff     (backoff),
      .m_angles_valid(angles_valid),
      .m_angle1      (angle1),
      .m_delta       (delta),
      .m_init_valid  (sco_init_valid),
      .m_init_rate   (sco_init_rate),
      .m_fine_valid  (fine_valid),
      .m_fine_offset (fine_offset),
      .m_fine_rate   (fine_rate)
  );

  // Second pass in the header slot
  pvl_chest_pass #(
      .ACO_BUILD(ACO_BUILD)
  ) u_pass (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .s_start      (angles_valid),
      .s_width      (smooth_width),
      .s_angle1     (angle1),
      .s_delta      (delta),
      .s_rate       (sco_init_rate),
      .ram_rd_en    (pass_rd_en),
      .ram_rd_addr  (pass_rd_addr),
      .ram_y1_data  (y1_rdata),
      .ram_y2_data  (y2_rdata),
      .ram_wr_en    (pass_wr_en),
      .ram_wr_addr  (pass_wr_addr),
      .ram_wr_h     (pass_wr_h),
      .ram_wr_noise (pass_wr_noise),
      .m_done       (pass_done),
      .m_pilot_scale(pilot_scale)
  );

  // Training and header bins
  assign y1_we   = train_bin && in_train1 || forward_bin && in_header;
  assign y1_re   = pass_rd_en || replay_issue || span_rd_en && cal_train1;
  assign y1_addr = replay_issue ? replay_k_reg : (span_rd_en ? span_rd_addr : pass_rd_addr);
  assign y2_we   = train_bin && in_train2;
  assign y2_re   = pass_rd_en || span_rd_en && cal_train2;
  assign y2_addr = span_rd_en ? span_rd_addr : pass_rd_addr;

  pvl_ram_banked #(
      .DEPTH(DEPTH),
      .WIDTH(Y_W)
  ) u_y1_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (y1_we),
      .wr_addr(s_k),
      .wr_data({s_re, s_im}),
      .rd_en  (y1_re),
      .rd_addr(y1_addr),
      .rd_data(y1_rdata)
  );

  pvl_ram_banked #(
      .DEPTH(DEPTH),
      .WIDTH(Y_W)
  ) u_y2_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (y2_we),
      .wr_addr(s_k),
      .wr_data({s_re, s_im}),
      .rd_en  (y2_re),
      .rd_addr(y2_addr),
      .rd_data(y2_rdata)
  );

  // Pilot sequence of the symbol
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      next_pilot_pn_reg <= PILOT_SEED;
      pilot_bits_reg    <= 16'd0;
      pilot_bulk_reg    <= 16'd0;
      pg_tag            <= {`PVL_STAG_W{1'b0}};
    end else if (pilot_bin && s_first) begin
      pilot_bulk_reg <= s_tag[`PVL_STAG_BULK];
      pg_tag         <= s_tag;
      if (in_header) begin
        pilot_bits_reg    <= HEADER_PILOT_BITS;
        next_pilot_pn_reg <= pn_advance16(PILOT_SEED);
      end else begin
        pilot_bits_reg    <= pn_bits16(next_pilot_pn_reg);
        next_pilot_pn_reg <= pn_advance16(next_pilot_pn_reg);
      end
    end
  end

  // Forward the bins with the stored channel
  pvl_chest_forward #(
      .ACO_BUILD(ACO_BUILD)
  ) u_forward (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .forward_bin  (forward_bin),
      .pilot_bin    (pilot_bin),
      .in_header    (in_header),
      .in_type      (in_type),
      .frame_start  (frame_first_bin),
      .channel_ready(channel_ready_reg),
      .s_k          (s_k),
      .s_re         (s_re),
      .s_im         (s_im),
      .s_first      (s_first),
      .s_last       (s_last),
      .s_tag        (s_tag),
      .pass_wr_en   (pass_wr_en),
      .pass_wr_addr (pass_wr_addr),
      .pass_wr_h    (pass_wr_h),
      .pass_wr_noise(pass_wr_noise),
      .pass_done    (pass_done),
      .pilot_scale  (pilot_scale),
      .pilot_bits   (pilot_bits_reg),
      .pilot_bulk   (pilot_bulk_reg),
      .sco_init_rate(sco_init_rate),
      .clip_valid   (clip_valid),
      .clip_ratio   (clip_ratio),
      .clip_tag     (clip_tag),
      .m_valid      (m_valid),
      .m_k          (m_k),
      .m_y_re       (m_y_re),
      .m_y_im       (m_y_im),
      .m_h_re       (m_h_re),
      .m_h_im       (m_h_im),
      .m_noise      (m_noise),
      .m_first      (m_first),
      .m_last       (m_last),
      .m_tag        (m_tag),
      .pg_valid     (pg_valid),
      .pg_gain_re   (pg_gain_re),
      .pg_gain_im   (pg_gain_im),
      .pg_slope     (pg_slope),
      .ps_valid     (ps_valid),
      .ps_slope     (ps_slope)
  );

  assign sco_err_valid = pg_valid;
  assign sco_err       = pg_slope;

endmodule
