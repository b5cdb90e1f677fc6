// Statistics and report generator
`include "pvl_defs.vh"

module pvl_stats_report #(
    parameter ACO_BUILD = 0
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        hdr_done,
    input  wire                        hdr_ok,
    // The bank is claimed on hdr_ok alone, the header travels with fr_header.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `PVL_HDR_BITS-1:0] hdr_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        err_valid,
    input  wire [        `PVL_K_W-1:0] err_k,
    input  wire [                37:0] err_energy,
    // Only the type and symbol fields of the tags are needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `PVL_STAG_W-1:0] err_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        eq_valid,
    input  wire [        `PVL_K_W-1:0] eq_k,
    input  wire [                15:0] eq_snr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `PVL_STAG_W-1:0] eq_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        fr_valid,
    // Status bits 15:6 are reserved.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                15:0] fr_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `PVL_TIMEBASE_W-1:0] fr_timestamp,
    input  wire [    `PVL_INDEX_W-1:0] fr_boundary,
    input  wire [                15:0] fr_fine,
    input  wire [                15:0] fr_rate,
    input  wire [   `PVL_HDR_BITS-1:0] fr_header,
    input  wire [     `PVL_GAIN_W-1:0] gain_code,
    input  wire [                15:0] ambient,
    input  wire [                15:0] sat_frame,
    input  wire [                23:0] sco_rate,
    input  wire                        ev_slip,
    input  wire                        ev_insert,
    output wire [                63:0] m_rpt_tdata,
    output wire [`PVL_RPT_TUSER_W-1:0] m_rpt_tuser,
    output wire                        m_rpt_tlast,
    output wire                        m_rpt_tvalid,
    input  wire                        m_rpt_tready,
    output wire                        ev_rpt_discard,
    output wire                        ev_no_stats,
    output wire                        rpt_idle
);

  localparam integer BEAT_W = 64;
  localparam integer BEAT_INDEX_W = 8;
  localparam integer LANE_W = 2;
  localparam [LANE_W-1:0] LAST_LANE = 2'd3;
  localparam integer SYMBOL_W = `PVL_SYMNUM_W;
  localparam integer COUNT_W = 16;
  localparam [BEAT_INDEX_W-1:0] FIXED_BEATS = `PVL_RPT_FIXED_BEATS;
  localparam [BEAT_INDEX_W-1:0] LAST_BEAT = `PVL_RPT_BEATS - 1;
  localparam integer RESULT_LAT = 7;
  localparam [BEAT_INDEX_W-1:0] MEAN_BEAT = 8'd5;
  localparam integer ZERO_TAP = 2;

  // Quarter-dB offset of the SNR float in Q.8 log2 units
  localparam signed [15:0] SNR_OFFSET = -16'sd2048;
  // 32 octaves of the error energy unit and the rounding half of the Q.8
  // step, in Q.14 log2 units
  localparam [20:0] EVM_REFERENCE_OFFSET = 21'd524320;
  localparam integer FLOAT_W = 29;

  // Bank states
  localparam [1:0] BANK_SCRUB = 2'd0;
  localparam [1:0] BANK_FREE = 2'd1;
  localparam [1:0] BANK_COLLECT = 2'd2;
  localparam [1:0] BANK_HELD = 2'd3;

  // Status bits
  localparam integer STATUS_W = 7;
  localparam [STATUS_W-1:0] ST_NO_STATS = 7'b0000001 << `PVL_ST_NO_STATS;

  // Report descriptor fields
  localparam integer D_STATUS = 0;
  localparam integer D_STAMP = D_STATUS + STATUS_W;
  localparam integer D_FINE = D_STAMP + 64;
  localparam integer D_RATE = D_FINE + 16;
  localparam integer D_BOUNDARY = D_RATE + 16;
  localparam integer D_GAIN = D_BOUNDARY + 32;
  localparam integer D_HEADER = D_GAIN + `PVL_GAIN_W;
  localparam integer D_AMBIENT = D_HEADER + 64;
  localparam integer D_SAT = D_AMBIENT + 16;
  localparam integer D_SLIPS = D_SAT + 16;
  localparam integer D_INSERTS = D_SLIPS + COUNT_W;
  localparam integer D_SCO = D_INSERTS + COUNT_W;
  localparam integer D_HAS_BANK = D_SCO + 24;
  localparam integer D_BANK = D_HAS_BANK + 1;
  localparam integer D_SYMBOLS = D_BANK + 1;
  localparam integer D_COUNT_LOW = D_SYMBOLS + SYMBOL_W;
  localparam integer D_COUNT_HIGH = D_COUNT_LOW + COUNT_W;
  localparam integer D_COUNT_CARRY = D_COUNT_HIGH + COUNT_W;
  localparam integer DESC_W = D_COUNT_CARRY + 1;
  localparam integer CAP_W = D_COUNT_LOW;

  integer i;

  // Saturating event counters
  function [COUNT_W-1:0] count_up;
    input [COUNT_W-1:0] value;
    input event_pulse;
    begin
      count_up = (event_pulse && value != {COUNT_W{1'b1}}) ? value + 1'b1 : value;
    end
  endfunction

  reg [1:0] bank_state_reg[0:1];
  reg collect_valid_reg;
  reg collect_bank_reg;
  reg no_stats_reg;
  reg [SYMBOL_W-1:0] collect_symbols_reg;
  reg [COUNT_W-1:0] slip_count_reg;
  reg [COUNT_W-1:0] insert_count_reg;
  reg [COUNT_W-1:0] frame_count_low_reg;
  reg [COUNT_W-1:0] frame_count_high_reg;
  reg frame_count_carry_reg;
  reg ev_no_stats_reg;
  reg ev_rpt_discard_reg;

  // Accepted error and SNR samples
  wire err_data = err_valid && err_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA && collect_valid_reg && !flush;
  wire snr_data = eq_valid && eq_tag[`PVL_STAG_TYPE] == `PVL_TYPE_DATA && collect_valid_reg && !flush;
  wire [SYMBOL_W:0] err_symbols = {1'b0, err_tag[`PVL_STAG_SYMBOL]} + 1'b1;

  wire any_free = bank_state_reg[0] == BANK_FREE || bank_state_reg[1] == BANK_FREE;
  wire free_bank = bank_state_reg[0] == BANK_FREE ? 1'b0 : 1'b1;
  wire claim = hdr_done && hdr_ok && !flush;
  wire report_holds_bank = fr_status[`PVL_ST_HDR_OK] && !fr_status[`PVL_ST_ABORTED] && collect_valid_reg;

  // Capture the report in the clock of fr_valid
  reg cap_valid_reg;
  reg [CAP_W-1:0] cap_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_reg <= 1'b0;
    end else begin
      cap_valid_reg <= fr_valid;
    end
  end

  // Hold the gain code of the frame whose header was just decoded, because the
  // AGC may issue the next frame's code once that header has given the frame's end
  reg [`PVL_GAIN_W-1:0] frame_gain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_gain_reg <= {`PVL_GAIN_W{1'b0}};
    end else if (hdr_done) begin
      frame_gain_reg <= gain_code;
    end
  end

  always @(posedge clk) begin
    if (fr_valid) begin
      cap_desc_reg[D_STATUS+:STATUS_W] <= fr_status[STATUS_W-1:0] |
          ((fr_status[`PVL_ST_HDR_OK] && no_stats_reg) ? ST_NO_STATS : {STATUS_W{1'b0}});
      cap_desc_reg[D_STAMP+:64] <= fr_timestamp;
      cap_desc_reg[D_FINE+:16] <= fr_fine;
      cap_desc_reg[D_RATE+:16] <= fr_rate;
      cap_desc_reg[D_BOUNDARY+:32] <= fr_boundary;
      cap_desc_reg[D_GAIN+:`PVL_GAIN_W] <= hdr_done ? gain_code : frame_gain_reg;
      cap_desc_reg[D_HEADER+:64] <= fr_header;
      cap_desc_reg[D_AMBIENT+:16] <= ambient;
      cap_desc_reg[D_SAT+:16] <= sat_frame;
      cap_desc_reg[D_SLIPS+:COUNT_W] <= count_up(slip_count_reg, ev_slip);
      cap_desc_reg[D_INSERTS+:COUNT_W] <= count_up(insert_count_reg, ev_insert);
      cap_desc_reg[D_SCO+:24] <= sco_rate;
      cap_desc_reg[D_HAS_BANK] <= report_holds_bank && !flush;
      cap_desc_reg[D_BANK] <= collect_bank_reg;
      cap_desc_reg[D_SYMBOLS+:SYMBOL_W] <= collect_symbols_reg;
    end
  end

  wire [DESC_W-1:0] cap_desc = {
    frame_count_carry_reg, frame_count_high_reg, frame_count_low_reg, cap_desc_reg
  };

  // Frame and event counters, the high count half a clock behind
  always @(posedge clk) begin
    if (!rst_n) begin
      slip_count_reg        <= {COUNT_W{1'b0}};
      insert_count_reg      <= {COUNT_W{1'b0}};
      frame_count_low_reg   <= {COUNT_W{1'b0}};
      frame_count_high_reg  <= {COUNT_W{1'b0}};
      frame_count_carry_reg <= 1'b0;
    end else begin
      slip_count_reg   <= fr_valid ? {COUNT_W{1'b0}} : count_up(slip_count_reg, ev_slip);
      insert_count_reg <= fr_valid ? {COUNT_W{1'b0}} : count_up(insert_count_reg, ev_insert);
      if (fr_valid) begin
        frame_count_low_reg <= frame_count_low_reg + 1'b1;
      end
      frame_count_carry_reg <= fr_valid && frame_count_low_reg == {COUNT_W{1'b1}};
      if (frame_count_carry_reg) begin
        frame_count_high_reg <= frame_count_high_reg + 1'b1;
      end
    end
  end

  // Report slots: one being sent, one waiting
  reg send_valid_reg;
  reg [DESC_W-1:0] send_desc_reg;
  reg queue_valid_reg;
  reg [DESC_W-1:0] queue_desc_reg;
  reg [BEAT_INDEX_W-1:0] beat_reg;
  reg build_busy_reg;
  reg [2:0] issue_lane_reg;
  reg next_valid_reg;
  reg [BEAT_W-1:0] next_data_reg;
  reg next_last_reg;
  reg next_release_reg;
  reg next_bank_reg;
  reg out_valid_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg out_last_reg;
  reg out_abort_reg;
  reg out_release_reg;
  reg out_bank_reg;
  reg open_reg;
  reg abort_pending_reg;

  wire scan_busy;
  wire scan_issue;
  wire [`PVL_K_W-1:0] scan_k;
  wire mean_load;
  wire [15:0] evm_mean;
  wire [15:0] snr_mean;

  wire take = out_valid_reg && m_rpt_tready;
  wire out_free = !out_valid_reg || take;
  wire load_abort = abort_pending_reg && out_free;
  wire load_next = next_valid_reg && out_free && !abort_pending_reg;
  wire release_bank = take && out_last_reg && out_release_reg;
  wire cap_discard = cap_valid_reg && !flush && send_valid_reg && queue_valid_reg;

  // Fixed beats
  wire [COUNT_W-1:0] count_high = send_desc_reg[D_COUNT_HIGH+:COUNT_W] +
      {{(COUNT_W - 1) {1'b0}}, send_desc_reg[D_COUNT_CARRY]};
  wire [23:0] send_sco = send_desc_reg[D_SCO+:24];
  reg [BEAT_W-1:0] fixed_beat;

  always @(*) begin
    case (beat_reg[2:0])
      3'd0:
      fixed_beat = {
        count_high,
        send_desc_reg[D_COUNT_LOW+:COUNT_W],
        send_desc_reg[D_RATE+:16],
        {(16 - STATUS_W) {1'b0}},
        send_desc_reg[D_STATUS+:STATUS_W]
      };
      3'd1: fixed_beat = send_desc_reg[D_STAMP+:64];
      3'd2:
      fixed_beat = {
        10'd0,
        send_desc_reg[D_GAIN+:`PVL_GAIN_W],
        send_desc_reg[D_BOUNDARY+:32],
        send_desc_reg[D_FINE+:16]
      };
      3'd3: fixed_beat = send_desc_reg[D_HEADER+:64];
      3'd4:
      fixed_beat = {
        send_desc_reg[D_INSERTS+:COUNT_W],
        send_desc_reg[D_SLIPS+:COUNT_W],
        send_desc_reg[D_SAT+:16],
        send_desc_reg[D_AMBIENT+:16]
      };
      default: fixed_beat = {32'd0, {8{send_sco[23]}}, send_sco};
    endcase
  end

  // Subcarrier reads, four lanes a beat, even lanes empty in the ACO build
  wire issue = build_busy_reg && !issue_lane_reg[2];
  wire send_has_bank = send_desc_reg[D_HAS_BANK];
  // The read address is kept in a register, because the copy table of the
  // bank RAMs is looked up from it in the same clock. It is reset, because
  // that table also picks the copy of every write from it.
  reg [`PVL_K_W-1:0] issue_k_reg;
  reg [RESULT_LAT:1] pipe_valid_reg;
  reg [LANE_W-1:0] pipe_lane_reg[1:RESULT_LAT];
  reg [RESULT_LAT:1] pipe_no_bank_reg;

  wire [1:0] scrub_done;
  wire read_touched;
  wire [FLOAT_W-1:0] read_sum;
  wire [15:0] read_snr;
  wire [7:0] snr_qdb;
  wire [7:0] evm_qdb;
  wire lane_zero = pipe_no_bank_reg[ZERO_TAP] || !read_touched;

  pvl_stats_bank u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .s_acc_valid  (err_data),
      .s_acc_bank   (collect_bank_reg),
      .s_acc_k      (err_k),
      .s_acc_energy (err_energy),
      .s_snr_valid  (snr_data),
      .s_snr_bank   (collect_bank_reg),
      .s_snr_k      (eq_k),
      .s_snr_value  (eq_snr),
      .s_rd_valid   ((issue && send_has_bank) || scan_issue),
      .s_rd_bank    (send_desc_reg[D_BANK]),
      .s_rd_k       (scan_busy ? scan_k : issue_k_reg),
      .m_rd_touched (read_touched),
      .m_rd_sum     (read_sum),
      .m_rd_snr     (read_snr),
      .scrub_request({bank_state_reg[1] == BANK_SCRUB, bank_state_reg[0] == BANK_SCRUB}),
      .scrub_done   (scrub_done)
  );

  pvl_stats_qdb #(
      .NUM_W (16),
      .DEN_W (1),
      .OFFSET(SNR_OFFSET),
      .FLOAT (1)
  ) u_snr_qdb (
      .clk   (clk),
      .s_num (read_snr),
      .s_den (1'b1),
      .s_zero(lane_zero || read_snr[`PVL_SNR_EXP] == 5'd0),
      .m_qdb (snr_qdb)
  );

  // Hold the reference of the report's symbol count
  // The count stays put for the whole report and the first lane is read
  // after the mean scan, so the three clocks of this path have settled.
  wire [19:0] symbols_base;
  wire [ 8:0] symbols_step;
  reg  [20:0] evm_reference_reg;

  pvl_stats_log_fine u_symbols_log (
      .clk    (clk),
      .s_value({{(FLOAT_W - SYMBOL_W) {1'b0}}, send_desc_reg[D_SYMBOLS+:SYMBOL_W]}),
      .m_base (symbols_base),
      .m_step (symbols_step)
  );

  always @(posedge clk) begin
    evm_reference_reg <= {1'b0, symbols_base} + {12'd0, symbols_step} + EVM_REFERENCE_OFFSET;
  end

  pvl_stats_evm_qdb u_evm_qdb (
      .clk        (clk),
      .s_reference(evm_reference_reg),
      .s_sum      (read_sum),
      .s_zero     (lane_zero),
      .m_qdb      (evm_qdb)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pipe_valid_reg <= {RESULT_LAT{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[RESULT_LAT-1:1], issue};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_no_bank_reg <= {RESULT_LAT{1'b0}};
      for (i = 1; i <= RESULT_LAT; i = i + 1) begin
        pipe_lane_reg[i] <= {LANE_W{1'b0}};
      end
    end else begin
      pipe_lane_reg[1]    <= issue_lane_reg[LANE_W-1:0];
      pipe_no_bank_reg[1] <= !send_has_bank || (ACO_BUILD != 0 && !issue_lane_reg[0]);
      for (i = 2; i <= RESULT_LAT; i = i + 1) begin
        pipe_lane_reg[i]    <= pipe_lane_reg[i-1];
        pipe_no_bank_reg[i] <= pipe_no_bank_reg[i-1];
      end
    end
  end

  wire lane_done = pipe_valid_reg[RESULT_LAT];
  wire [LANE_W-1:0] done_lane = pipe_lane_reg[RESULT_LAT];
  wire beat_complete = lane_done && done_lane == LAST_LANE;
  wire builder_free = send_valid_reg && !next_valid_reg && !build_busy_reg && !scan_busy;
  wire scan_start = builder_free && beat_reg == MEAN_BEAT && send_has_bank;
  wire fixed_load = builder_free && beat_reg < FIXED_BEATS && !scan_start;
  wire build_start = builder_free && beat_reg >= FIXED_BEATS;
  wire report_built = beat_complete && beat_reg == LAST_BEAT;

  // Scan the bank for the mean fields before beat 5
  pvl_stats_scan #(
      .ACO_BUILD(ACO_BUILD)
  ) u_scan (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (scan_start),
      .busy        (scan_busy),
      .m_rd_valid  (scan_issue),
      .m_rd_k      (scan_k),
      .s_rd_touched(read_touched),
      .s_rd_sum    (read_sum),
      .s_rd_snr    (read_snr),
      .symbols     (send_desc_reg[D_SYMBOLS+:SYMBOL_W]),
      .mean_valid  (mean_load),
      .evm_mean    (evm_mean),
      .snr_mean    (snr_mean)
  );

  // Build the next beat
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      next_valid_reg   <= 1'b0;
      build_busy_reg   <= 1'b0;
      issue_lane_reg   <= 3'd0;
      issue_k_reg      <= {`PVL_K_W{1'b0}};
      beat_reg         <= {BEAT_INDEX_W{1'b0}};
      next_last_reg    <= 1'b0;
      next_release_reg <= 1'b0;
      next_bank_reg    <= 1'b0;
    end else begin
      if (load_next) begin
        next_valid_reg <= 1'b0;
      end
      if (fixed_load) begin
        next_valid_reg   <= 1'b1;
        next_data_reg    <= fixed_beat;
        next_last_reg    <= 1'b0;
        next_release_reg <= 1'b0;
        beat_reg         <= beat_reg + 1'b1;
      end
      if (mean_load) begin
        next_valid_reg   <= 1'b1;
        next_data_reg    <= {snr_mean, evm_mean, {8{send_sco[23]}}, send_sco};
        next_last_reg    <= 1'b0;
        next_release_reg <= 1'b0;
        beat_reg         <= beat_reg + 1'b1;
      end
      if (build_start) begin
        build_busy_reg <= 1'b1;
        issue_lane_reg <= 3'd0;
        issue_k_reg    <= {beat_reg[6:0] - FIXED_BEATS[6:0], {LANE_W{1'b0}}};
      end
      if (issue) begin
        issue_lane_reg          <= issue_lane_reg + 1'b1;
        issue_k_reg[LANE_W-1:0] <= issue_k_reg[LANE_W-1:0] + 1'b1;
      end
      if (lane_done) begin
        next_data_reg[16*done_lane+:16] <= {evm_qdb, snr_qdb};
      end
      if (beat_complete) begin
        next_valid_reg   <= 1'b1;
        next_last_reg    <= beat_reg == LAST_BEAT;
        next_release_reg <= beat_reg == LAST_BEAT && send_has_bank;
        next_bank_reg    <= send_desc_reg[D_BANK];
        build_busy_reg   <= 1'b0;
        beat_reg         <= (beat_reg == LAST_BEAT) ? {BEAT_INDEX_W{1'b0}} : beat_reg + 1'b1;
      end
    end
  end

  // Place built reports in the slots
  always @(posedge clk) begin
    if (!rst_n) begin
      send_valid_reg     <= 1'b0;
      queue_valid_reg    <= 1'b0;
      ev_rpt_discard_reg <= 1'b0;
    end else if (flush) begin
      send_valid_reg            <= cap_valid_reg;
      queue_valid_reg           <= 1'b0;
      ev_rpt_discard_reg        <= queue_valid_reg;
      send_desc_reg             <= cap_desc;
      send_desc_reg[D_HAS_BANK] <= 1'b0;
    end else begin
      ev_rpt_discard_reg <= cap_discard;
      if (report_built) begin
        send_valid_reg <= 1'b0;
      end
      if (!send_valid_reg && queue_valid_reg) begin
        send_valid_reg  <= 1'b1;
        send_desc_reg   <= queue_desc_reg;
        queue_valid_reg <= cap_valid_reg;
        queue_desc_reg  <= cap_desc;
      end else if (cap_valid_reg && !send_valid_reg) begin
        send_valid_reg <= 1'b1;
        send_desc_reg  <= cap_desc;
      end else if (cap_valid_reg && !queue_valid_reg) begin
        queue_valid_reg <= 1'b1;
        queue_desc_reg  <= cap_desc;
      end
    end
  end

  // Output beat and abort
  // The bank to release travels with the last beat, because the waiting
  // report can take the send slot before that beat is presented.
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg     <= 1'b0;
      out_last_reg      <= 1'b0;
      out_abort_reg     <= 1'b0;
      out_release_reg   <= 1'b0;
      out_bank_reg      <= 1'b0;
      open_reg          <= 1'b0;
      abort_pending_reg <= 1'b0;
    end else if (flush) begin
      out_release_reg <= 1'b0;
      if (open_reg && out_valid_reg && !take) begin
        abort_pending_reg <= 1'b1;
      end else if (open_reg) begin
        out_valid_reg <= 1'b1;
        out_data_reg  <= {BEAT_W{1'b0}};
        out_last_reg  <= 1'b1;
        out_abort_reg <= 1'b1;
        open_reg      <= 1'b0;
      end else if (take) begin
        out_valid_reg <= 1'b0;
      end
    end else if (load_abort) begin
      out_valid_reg     <= 1'b1;
      out_data_reg      <= {BEAT_W{1'b0}};
      out_last_reg      <= 1'b1;
      out_abort_reg     <= 1'b1;
      out_release_reg   <= 1'b0;
      open_reg          <= 1'b0;
      abort_pending_reg <= 1'b0;
    end else if (load_next) begin
      out_valid_reg   <= 1'b1;
      out_data_reg    <= next_data_reg;
      out_last_reg    <= next_last_reg;
      out_abort_reg   <= 1'b0;
      out_release_reg <= next_release_reg;
      out_bank_reg    <= next_bank_reg;
      open_reg        <= !next_last_reg;
    end else if (take) begin
      out_valid_reg <= 1'b0;
    end
  end

  // Collection and bank states
  always @(posedge clk) begin
    if (!rst_n) begin
      collect_valid_reg   <= 1'b0;
      collect_bank_reg    <= 1'b0;
      no_stats_reg        <= 1'b0;
      collect_symbols_reg <= {SYMBOL_W{1'b0}};
      ev_no_stats_reg     <= 1'b0;
      bank_state_reg[0]   <= BANK_SCRUB;
      bank_state_reg[1]   <= BANK_SCRUB;
    end else begin
      ev_no_stats_reg <= claim && !any_free;

      // Release scrubbed banks
      for (i = 0; i < 2; i = i + 1) begin
        if (scrub_done[i] && bank_state_reg[i] == BANK_SCRUB) begin
          bank_state_reg[i] <= BANK_FREE;
        end
      end

      // Count the symbols collected
      if (err_data && err_symbols > {1'b0, collect_symbols_reg}) begin
        collect_symbols_reg <= err_symbols[SYMBOL_W-1:0];
      end

      // Bind the collecting bank to the report
      if (fr_valid) begin
        collect_valid_reg <= 1'b0;
        no_stats_reg      <= 1'b0;
        if (collect_valid_reg) begin
          bank_state_reg[collect_bank_reg] <= report_holds_bank ? BANK_HELD : BANK_SCRUB;
        end
      end

      // Claim a bank for a new frame
      if (claim) begin
        collect_symbols_reg <= {SYMBOL_W{1'b0}};
        if (collect_valid_reg && !fr_valid) begin
          bank_state_reg[collect_bank_reg] <= BANK_SCRUB;
        end
        if (any_free) begin
          collect_valid_reg         <= 1'b1;
          collect_bank_reg          <= free_bank;
          no_stats_reg              <= 1'b0;
          bank_state_reg[free_bank] <= BANK_COLLECT;
        end else begin
          collect_valid_reg <= 1'b0;
          no_stats_reg      <= 1'b1;
        end
      end

      // Drop the bank of a discarded report
      if (cap_discard && cap_desc_reg[D_HAS_BANK]) begin
        bank_state_reg[cap_desc_reg[D_BANK]] <= BANK_SCRUB;
      end

      // Release the bank once its last beat is taken
      if (release_bank) begin
        bank_state_reg[out_bank_reg] <= BANK_SCRUB;
      end

      // Flush scrubs every bank in use
      if (flush) begin
        collect_valid_reg <= 1'b0;
        no_stats_reg      <= 1'b0;
        for (i = 0; i < 2; i = i + 1) begin
          if (bank_state_reg[i] == BANK_COLLECT || bank_state_reg[i] == BANK_HELD) begin
            bank_state_reg[i] <= BANK_SCRUB;
          end
        end
      end
    end
  end

  assign m_rpt_tdata = out_data_reg;
  assign m_rpt_tuser = out_abort_reg;
  assign m_rpt_tlast = out_last_reg;
  // Drop the beat as soon as rst_n falls, ahead of the synchronous reset
  assign m_rpt_tvalid = out_valid_reg && rst_n;
  assign ev_rpt_discard = ev_rpt_discard_reg;
  assign ev_no_stats = ev_no_stats_reg;
  assign rpt_idle       = !cap_valid_reg && !send_valid_reg && !queue_valid_reg && !next_valid_reg &&
      !out_valid_reg && !abort_pending_reg;

endmodule
