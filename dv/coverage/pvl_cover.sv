// Functional cover points of the test plan
// Every covergroup is sampled by an explicit sample() call with its values as
// arguments, from a block clocked like the design. The Verilator build
// evaluates a covergroup's own clocking event after the design's nonblocking
// updates of that edge, so a one-clock pulse or a register cleared in the
// sampled clock was seen with its new value there.
`include "pvl_defs.vh"

// Modulation codes and loading tables of decoded headers
module pvl_demapper_cover #(
    parameter ACO_BUILD = 0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      hdr_done,
    input logic                      hdr_ok,
    input logic [`PVL_HDR_BITS-1:0] hdr_bits
);

  localparam int Build = (ACO_BUILD != 0) ? 1 : 0;

  logic [3:0] modulation;
  logic [1:0] table_index;
  int build = Build;

  assign modulation  = hdr_bits[59:56];
  assign table_index = hdr_bits[55:54];

  covergroup cg_modulation with function sample (logic [3:0] code, int kind);
    cp_modulation: coverpoint code {bins code[] = {[0:10]};}
    cp_build: coverpoint kind {bins dco = {0}; bins aco = {1};}
    modulation_build: cross cp_modulation, cp_build;
  endgroup

  covergroup cg_table with function sample (logic [1:0] table_number, int kind);
    cp_table: coverpoint table_number {bins index[] = {[0:3]};}
    cp_build: coverpoint kind {bins dco = {0}; bins aco = {1};}
    table_build: cross cp_table, cp_build;
  endgroup

  cg_modulation modulation_cover = new;
  cg_table table_cover = new;

  always @(posedge clk) begin
    if (rst_n && hdr_done && hdr_ok) begin
      modulation_cover.sample(modulation, build);
      if (modulation == 4'd0) table_cover.sample(table_index, build);
    end
  end

endmodule

// Slips and inserts decided near the half-sample boundary
module pvl_resampler_cover (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      end_sample,
    input logic [`PVL_TYPE_W-1:0]    symbol_type,
    input logic                      next_slip,
    input logic                      next_insert,
    input logic signed [10:0]        bulk_high,
    input logic [13:0]               bulk_low,
    input logic [23:0]               loop_rate
);

  localparam int CpLen = `PVL_CP_LEN;

  logic decide;
  longint excess;
  longint samples;
  int place;

  assign decide = rst_n && end_sample && (next_slip || next_insert) &&
      (symbol_type == `PVL_TYPE_HEADER || symbol_type == `PVL_TYPE_DATA);

  // Estimate how many samples before the next body the drift crossed half a
  // sample, from the excess phase (Q14) over the drift per sample (rate in
  // 2^-30, so 2^-16 of a Q14 step)
  always_comb begin
    longint phase;
    longint rate;
    phase = longint'(bulk_high) * 16384 + longint'(bulk_low);
    excess = next_slip ? phase - 8192 : -phase - 8192;
    rate = longint'(signed'(loop_rate));
    if (rate < 0) rate = -rate;
    samples = (rate == 0) ? -1 : (excess * 65536) / rate;
    if (samples >= 0 && samples < CpLen) place = 1;
    else if (samples >= CpLen && samples < 2 * CpLen) place = 0;
    else place = 2;
  end

  covergroup cg_slip with function sample (logic is_slip, int where);
    cp_kind: coverpoint is_slip {bins insert = {0}; bins slip = {1};}
    cp_place: coverpoint where {bins cp_first = {0}; bins cp_last = {1};}
    kind_place: cross cp_kind, cp_place;
  endgroup

  cg_slip slip_cover = new;

  always @(posedge clk) begin
    if (decide) slip_cover.sample(next_slip, place);
    if (decide && $test$plusargs("cover_debug")) begin
      $display("cover: %s excess %0d, %0d samples of drift, place %0d", next_slip ? "slip" : "insert", excess,
               samples, place);
    end
  end

endmodule

// LLR stalls and drops during a 1024-QAM symbol
module pvl_llr_out_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       s_valid,
    input logic [3:0] s_count,
    input logic       s_first,
    input logic       m_llr_tvalid,
    input logic       m_llr_tready,
    input logic       ev_llr_drop
);

  logic qam1024_reg;
  logic qam1024;

  // Mark a symbol that carries 10 bits on any subcarrier
  assign qam1024 = (s_valid && !s_first && s_count == 4'd10) || qam1024_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) qam1024_reg <= 1'b0;
    else if (s_valid && s_first) qam1024_reg <= (s_count == 4'd10);
    else if (s_valid && s_count == 4'd10) qam1024_reg <= 1'b1;
  end

  covergroup cg_llr_stall with function sample (logic is_stalled, logic is_dropped);
    cp_stall: coverpoint is_stalled {bins stalled = {1};}
    cp_drop: coverpoint is_dropped {bins dropped = {1};}
  endgroup

  cg_llr_stall llr_stall_cover = new;

  always @(posedge clk) begin
    if (rst_n && qam1024_reg) llr_stall_cover.sample(m_llr_tvalid && !m_llr_tready, ev_llr_drop);
  end

endmodule

// False alarm just before a real preamble
module pvl_detect_cover (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic cand_valid,
    input logic ev_false_alarm
);

  localparam int Window = 8192;

  int since_alarm;

  always_ff @(posedge clk) begin
    if (!rst_n) since_alarm <= Window;
    else if (ev_false_alarm) since_alarm <= 0;
    else if (s_valid && since_alarm < Window) since_alarm <= since_alarm + 1;
  end

  covergroup cg_false_alarm with function sample (int samples);
    cp_before: coverpoint samples {bins alarm_before_preamble = {[0:Window-1]};}
  endgroup

  cg_false_alarm false_alarm_cover = new;

  always @(posedge clk) begin
    if (rst_n && cand_valid) false_alarm_cover.sample(since_alarm);
    if (rst_n && cand_valid && $test$plusargs("cover_debug")) $display("cover: candidate %0d samples after a false alarm", since_alarm);
  end

endmodule

// Gain changes between frames, ambient steps and commits by frame phase
module pvl_afe_front_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        rx_enable,
    input logic        s_adc_valid,
    input logic        m_gain_apply,
    input logic        agc_enable,
    input logic        agc_drop,
    input logic        commit_req,
    input logic        gap_open,
    input logic        frame_start,
    input logic        frame_end,
    input logic        lutp_valid,
    input logic [15:0] lutp_background
);

  localparam int BackToBack = 16384;
  // A change of 1/128 of full scale from the frame's first background, far
  // above the few LSBs by which the symbol means of a steady background differ
  localparam int StepLimit = 256;

  logic in_frame_reg;
  logic gain_between_reg;
  int since_end;
  logic commit_req_reg;
  logic agc_enable_reg;
  logic [15:0] background_reg;
  logic background_seen_reg;
  int phase;
  int step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_reg     <= 1'b0;
      gain_between_reg <= 1'b0;
      since_end        <= BackToBack;
      commit_req_reg   <= 1'b0;
      agc_enable_reg   <= 1'b0;
    end else begin
      commit_req_reg <= commit_req;
      agc_enable_reg <= agc_enable;
      if (frame_start) begin
        in_frame_reg     <= 1'b1;
        gain_between_reg <= 1'b0;
      end else if (frame_end) begin
        in_frame_reg <= 1'b0;
        since_end    <= 0;
      end else begin
        if (m_gain_apply && !in_frame_reg) gain_between_reg <= 1'b1;
        if (s_adc_valid && since_end < BackToBack) since_end <= since_end + 1;
      end
    end
  end

  // Keep the frame's first background, the training and header entry. Every
  // later entry until the next frame_start belongs to a data symbol of the
  // frame, even after frame_end, which comes with the header decision.
  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) background_seen_reg <= 1'b0;
    else if (lutp_valid) background_seen_reg <= 1'b1;
    if (lutp_valid && !background_seen_reg) background_reg <= lutp_background;
  end

  // Classify the link when a commit is requested
  always_comb begin
    if (!rx_enable) phase = 0;
    else if (in_frame_reg && !gap_open) phase = 3;
    else if (in_frame_reg) phase = 4;
    else if (!gap_open) phase = 2;
    else phase = 1;
    step = int'(signed'(lutp_background)) - int'(signed'(background_reg));
    if (step < 0) step = -step;
  end

  covergroup cg_gain with function sample (logic between);
    cp_between: coverpoint between {bins back_to_back_gain = {1};}
  endgroup

  covergroup cg_ambient with function sample (logic stepped);
    cp_step: coverpoint stepped {bins step_in_frame = {1};}
  endgroup

  covergroup cg_commit with function sample (int where);
    cp_phase: coverpoint where {
      bins disabled = {0};
      bins idle = {1};
      bins preamble = {2};
      bins frame = {3};
      bins frame_tail = {4};
    }
  endgroup

  covergroup cg_agc with function sample (logic dropped);
    cp_step: coverpoint dropped {
      bins step_in_slot = {0};
      bins step_dropped = {1};
    }
  endgroup

  cg_gain gain_cover = new;
  cg_agc agc_cover = new;
  cg_ambient ambient_cover = new;
  cg_commit commit_cover = new;

  always @(posedge clk) begin
    if (rst_n && frame_start) gain_cover.sample(gain_between_reg && since_end < BackToBack);
    if (rst_n && agc_drop) agc_cover.sample(1'b1);
    else if (rst_n && m_gain_apply && agc_enable_reg) agc_cover.sample(1'b0);
    if (rst_n && lutp_valid && background_seen_reg) ambient_cover.sample(step >= StepLimit);
    if (rst_n && commit_req && !commit_req_reg) commit_cover.sample(phase);
  end

  always @(posedge clk) begin
    if (rst_n && $test$plusargs("cover_debug")) begin
      if (frame_start) $display("cover: frame start, gain between %0d, %0d samples after the last end", gain_between_reg, since_end);
      if (agc_drop) $display("cover: AGC step dropped");
      else if (m_gain_apply && agc_enable_reg) $display("cover: AGC step in its slot");
      if (lutp_valid && background_seen_reg) $display("cover: background step %0d in frame", step);
      if (commit_req && !commit_req_reg) $display("cover: commit in phase %0d", phase);
    end
  end

endmodule

// Header errors, timeouts and candidate drops
module pvl_seq_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        fr_valid,
    input logic [15:0] fr_status,
    input logic        ev_cand_drop
);

  covergroup cg_header with function sample (logic [15:0] status);
    cp_crc: coverpoint status[`PVL_ST_CRC_ERR] {bins crc_error = {1};}
    cp_field: coverpoint status[`PVL_ST_FIELD_ERR] {bins field_error = {1};}
    cp_timeout: coverpoint status[`PVL_ST_HDR_TIMEOUT] {bins timeout = {1};}
  endgroup

  covergroup cg_drop with function sample (logic is_dropped);
    cp_drop: coverpoint is_dropped {bins candidate_drop = {1};}
  endgroup

  cg_header header_cover = new;
  cg_drop drop_cover = new;

  always @(posedge clk) begin
    if (rst_n && fr_valid) header_cover.sample(fr_status);
    if (rst_n && ev_cand_drop) drop_cover.sample(ev_cand_drop);
    if (rst_n && ev_cand_drop && $test$plusargs("cover_debug")) $display("cover: candidate dropped");
  end

  always @(posedge clk) begin
    if (rst_n && ev_cand_drop && $test$plusargs("cover_debug")) $display("cover: candidate dropped");
  end

endmodule

// LUT bank swaps
module pvl_led_lut_cover (
    input logic clk,
    input logic rst_n,
    input logic bank
);

  logic bank_reg;

  always_ff @(posedge clk) bank_reg <= bank;

  covergroup cg_swap with function sample (logic to_bank);
    cp_bank: coverpoint to_bank {bins to_bank0 = {0}; bins to_bank1 = {1};}
  endgroup

  cg_swap swap_cover = new;

  always @(posedge clk) begin
    if (rst_n && bank != bank_reg) swap_cover.sample(bank);
  end

endmodule

// Report stream stalled when the next frame's record arrives
module pvl_stats_report_cover (
    input logic clk,
    input logic rst_n,
    input logic fr_valid,
    input logic m_rpt_tvalid,
    input logic m_rpt_tready
);

  covergroup cg_report_stall with function sample (logic is_stalled);
    cp_stall: coverpoint is_stalled {bins stalled_across_frames = {1};}
  endgroup

  cg_report_stall report_stall_cover = new;

  always @(posedge clk) begin
    if (rst_n && fr_valid) report_stall_cover.sample(m_rpt_tvalid && !m_rpt_tready);
  end

endmodule

bind pvl_demapper pvl_demapper_cover #(
    .ACO_BUILD(ACO_BUILD)
) u_demapper_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .hdr_done(hdr_done),
    .hdr_ok  (hdr_ok),
    .hdr_bits(hdr_bits)
);

bind pvl_resampler pvl_resampler_cover u_resampler_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .end_sample (end_sample),
    .symbol_type(symbol_type_reg),
    .next_slip  (next_slip_reg),
    .next_insert(next_insert_reg),
    .bulk_high  (bulk_high_reg),
    .bulk_low   (bulk_low_reg),
    .loop_rate  (loop_rate_reg)
);

bind pvl_llr_out pvl_llr_out_cover u_llr_out_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .s_valid     (s_valid),
    .s_count     (s_count),
    .s_first     (s_first),
    .m_llr_tvalid(m_llr_tvalid),
    .m_llr_tready(m_llr_tready),
    .ev_llr_drop (ev_llr_drop)
);

bind pvl_detect pvl_detect_cover u_detect_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .cand_valid    (cand_valid),
    .ev_false_alarm(ev_false_alarm)
);

bind pvl_afe_front pvl_afe_front_cover u_afe_front_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .rx_enable   (rx_enable),
    .s_adc_valid (s_adc_valid),
    .m_gain_apply(m_gain_apply),
    .agc_enable  (cfg_new[`PVL_CFG_AGC_EN]),
    .agc_drop    (cfg_new[`PVL_CFG_AGC_EN] && u_gain.agc_wanted && !u_gain.slot_ok && !flush && !frame_start),
    .commit_req  (commit_req),
    .gap_open    (gap_open),
    .frame_start (frame_start),
    .frame_end      (frame_end),
    .lutp_valid     (lutp_valid),
    .lutp_background(lutp_background)
);

bind pvl_seq pvl_seq_cover u_seq_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .fr_valid    (fr_valid),
    .fr_status   (fr_status),
    .ev_cand_drop(ev_cand_drop)
);

bind pvl_led_lut pvl_led_lut_cover u_led_lut_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .bank (bank_reg[5])
);

bind pvl_stats_report pvl_stats_report_cover u_stats_report_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .fr_valid    (fr_valid),
    .m_rpt_tvalid(m_rpt_tvalid),
    .m_rpt_tready(m_rpt_tready)
);
