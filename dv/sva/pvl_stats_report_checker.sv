// Report stream assertions
module pvl_stats_report_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic [63:0] m_rpt_tdata,
    input logic        m_rpt_tuser,
    input logic        m_rpt_tlast,
    input logic        m_rpt_tvalid,
    input logic        m_rpt_tready,
    input logic        rpt_idle,
    input logic [ 1:0] bank0_state,
    input logic [ 1:0] bank1_state
);

  localparam logic [1:0] BANK_COLLECT = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // AXI4-Stream: a presented beat is held until taken
  a_valid_known :
  assert property (!$isunknown(m_rpt_tvalid));
  a_beat_known :
  assert property (m_rpt_tvalid |-> !$isunknown({m_rpt_tdata, m_rpt_tuser, m_rpt_tlast}));
  a_beat_held :
  assert property (m_rpt_tvalid && !m_rpt_tready |=> m_rpt_tvalid && $stable(
      m_rpt_tdata
  ) && $stable(
      m_rpt_tuser
  ) && $stable(
      m_rpt_tlast
  ));

  // A report open after the beat presented at a flush ends with an abort
  // beat, the next one taken after the presented beat
  logic take;
  logic inside_reg;
  logic abort_owed_reg;
  logic held_reg;

  assign take = m_rpt_tvalid && m_rpt_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inside_reg     <= 1'b0;
      abort_owed_reg <= 1'b0;
      held_reg       <= 1'b0;
    end else begin
      if (take) inside_reg <= !m_rpt_tlast;
      if (flush) begin
        abort_owed_reg <= m_rpt_tvalid ? !m_rpt_tlast : inside_reg;
        held_reg       <= m_rpt_tvalid && !m_rpt_tready;
      end else if (take) begin
        if (held_reg) held_reg <= 1'b0;
        else abort_owed_reg <= 1'b0;
      end
    end
  end

  a_flush_abort :
  assert property (take && !flush && abort_owed_reg && !held_reg |-> m_rpt_tuser && m_rpt_tlast);

  // Abort beat format
  a_abort_beat :
  assert property (m_rpt_tvalid && m_rpt_tuser |-> m_rpt_tlast && m_rpt_tdata == 64'd0);

  // Idle and bank ownership
  a_idle_quiet :
  assert property (rpt_idle |-> !m_rpt_tvalid);
  a_one_collector :
  assert property (!(bank0_state == BANK_COLLECT && bank1_state == BANK_COLLECT));

  c_abort_beat :
  cover property (m_rpt_tvalid && m_rpt_tready && m_rpt_tuser);
  c_stalled_last :
  cover property (m_rpt_tvalid && !m_rpt_tready && m_rpt_tlast && !m_rpt_tuser);

endmodule

bind pvl_stats_report pvl_stats_report_checker u_stats_report_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .m_rpt_tdata (m_rpt_tdata),
    .m_rpt_tuser (m_rpt_tuser[0]),
    .m_rpt_tlast (m_rpt_tlast),
    .m_rpt_tvalid(m_rpt_tvalid),
    .m_rpt_tready(m_rpt_tready),
    .rpt_idle    (rpt_idle),
    .bank0_state (bank_state_reg[0]),
    .bank1_state (bank_state_reg[1])
);

// Statistics bank checker
module pvl_stats_bank_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       s_acc_valid,
    input logic       s_acc_bank,
    input logic       s_snr_valid,
    input logic       s_snr_bank,
    input logic       s_rd_valid,
    input logic       s_rd_bank,
    input logic [1:0] scrub_request,
    input logic [1:0] scrub_write,
    input logic       sum_valid,
    input logic [5:0] sum_exponent,
    input logic       sum_top
);

  // The one-port SNR RAM of a bank is never written and read in one clock
  a_snr_one_access_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(((s_snr_valid && !s_snr_bank) || scrub_write[0]) && s_rd_valid && !s_rd_bank))
  else $error("statistics bank 0 SNR RAM written and read in the same clock");

  a_snr_one_access_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(((s_snr_valid && s_snr_bank) || scrub_write[1]) && s_rd_valid && s_rd_bank))
  else $error("statistics bank 1 SNR RAM written and read in the same clock");

  // A bank read for a report is neither scrubbed nor collecting a new frame
  a_read_not_scrubbed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_rd_valid |-> !scrub_request[s_rd_bank]);
  a_read_not_collecting :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_rd_valid |-> !(s_acc_valid && s_acc_bank == s_rd_bank) &&
                                  !(s_snr_valid && s_snr_bank == s_rd_bank));

  // Every written sum is a normalized float below 2^48 (2047 energies of at
  // most 2^37)
  a_sum_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_valid |-> sum_exponent == 6'd0 || sum_top);
  a_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_valid |-> sum_exponent <= 6'd25);

endmodule

bind pvl_stats_bank pvl_stats_bank_checker u_stats_bank_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_acc_valid  (s_acc_valid),
    .s_acc_bank   (s_acc_bank),
    .s_snr_valid  (s_snr_valid),
    .s_snr_bank   (s_snr_bank),
    .s_rd_valid   (s_rd_valid),
    .s_rd_bank    (s_rd_bank),
    .scrub_request(scrub_request),
    .scrub_write  (scrub_write),
    .sum_valid    (a3_valid_reg),
    .sum_exponent (a3_word_reg[28:23]),
    .sum_top      (a3_word_reg[22])
);
