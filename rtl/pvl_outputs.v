// Demapper and output streams
`include "pvl_defs.vh"

module pvl_outputs #(
    parameter ACO_BUILD = 0
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           flush,

    // Configuration
    input  wire [`PVL_CFG_W-1:0]          cfg_new,
    input  wire [`PVL_CFG_W-1:0]          cfg_old,
    input  wire                           cfg_epoch,
    input  wire [`PVL_CYCLE_W-1:0]        cycle_count,

    // Loading table window
    input  wire                           tbl_wr,
    input  wire                           tbl_rd,
    input  wire [`PVL_TABLE_ADDR_W-1:0]   tbl_addr,
    input  wire [31:0]                    tbl_wdata,
    output wire [31:0]                    tbl_rdata,

    // Header
    input  wire                           hdr_done,
    input  wire                           hdr_ok,
    input  wire [`PVL_HDR_BITS-1:0]       hdr_bits,

    // Equalized bins
    input  wire                           eq_valid,
    input  wire [`PVL_K_W-1:0]            eq_k,
    input  wire [15:0]                    eq_re,
    input  wire [15:0]                    eq_im,
    input  wire [15:0]                    eq_snr,
    input  wire                           eq_first,
    input  wire                           eq_last,
    input  wire [`PVL_STAG_W-1:0]         eq_tag,

    // Frame record
    input  wire                           fr_valid,
    input  wire [15:0]                    fr_status,
    input  wire [`PVL_TIMEBASE_W-1:0]     fr_timestamp,
    input  wire [`PVL_INDEX_W-1:0]        fr_boundary,
    input  wire [15:0]                    fr_fine,
    input  wire [15:0]                    fr_rate,
    input  wire [`PVL_HDR_BITS-1:0]       fr_header,

    // Report fields
    input  wire [`PVL_GAIN_W-1:0]         gain_code,
    input  wire [15:0]                    ambient,
    input  wire [15:0]                    sat_frame,
    input  wire [23:0]                    sco_rate,
    input  wire                           ev_slip,
    input  wire                           ev_insert,

    // Header LLRs and symbols to the sequencer
    output wire                           hdr_llr_valid,
    output wire [`PVL_LLR_W-1:0]          hdr_llr,
    output wire [5:0]                     hdr_llr_index,
    output wire                           hdr_llr_last,
    output wire                           dm_valid,
    output wire                           dm_last,
    output wire [`PVL_STAG_W-1:0]         dm_tag,

    // LLR stream
    output wire [63:0]                    m_llr_tdata,
    output wire [7:0]                     m_llr_tkeep,
    output wire [`PVL_LLR_TUSER_W-1:0]    m_llr_tuser,
    output wire                           m_llr_tlast,
    output wire                           m_llr_tvalid,
    input  wire                           m_llr_tready,

    // Report stream
    output wire [63:0]                    m_rpt_tdata,
    output wire [`PVL_RPT_TUSER_W-1:0]    m_rpt_tuser,
    output wire                           m_rpt_tlast,
    output wire                           m_rpt_tvalid,
    input  wire                           m_rpt_tready,

    // Status and events
    output wire                           ev_llr_drop,
    output wire                           llr_idle,
    output wire                           ev_rpt_discard,
    output wire                           ev_no_stats,
    output wire                           rpt_idle
);

  // Demapper
  wire [3:0]                     dm_count;
  wire [`PVL_MAX_BITS*`PVL_LLR_W-1:0] dm_llrs;
  wire                           dm_first;
  wire                           err_valid;
  wire [`PVL_K_W-1:0]            err_k;
  wire [37:0]                    err_energy;
  wire [`PVL_STAG_W-1:0]         err_tag;

  // Soft demapper
  pvl_demapper #(
      .ACO_BUILD(ACO_BUILD)
  ) u_demapper (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_new        (cfg_new),
      .cfg_old        (cfg_old),
      .cfg_epoch      (cfg_epoch),
      .hdr_done       (hdr_done),
      .hdr_ok         (hdr_ok),
      .hdr_bits       (hdr_bits),
      .tbl_wr         (tbl_wr),
      .tbl_rd         (tbl_rd),
      .tbl_addr       (tbl_addr),
      .tbl_wdata      (tbl_wdata),
      .tbl_rdata      (tbl_rdata),
      .s_valid        (eq_valid),
      .s_k            (eq_k),
      .s_re           (eq_re),
      .s_im           (eq_im),
      .s_snr          (eq_snr),
      .s_first        (eq_first),
      .s_last         (eq_last),
      .s_tag          (eq_tag),
      .m_valid        (dm_valid),
      .m_count        (dm_count),
      .m_llrs         (dm_llrs),
      .m_first        (dm_first),
      .m_last         (dm_last),
      .m_tag          (dm_tag),
      .hdr_llr_valid  (hdr_llr_valid),
      .hdr_llr        (hdr_llr),
      .hdr_llr_index  (hdr_llr_index),
      .hdr_llr_last   (hdr_llr_last),
      .err_valid      (err_valid),
      .err_k          (err_k),
      .err_energy     (err_energy),
      .err_tag        (err_tag)
  );

  // LLR output
  pvl_llr_out u_llr_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cycle_count    (cycle_count),
      .hdr_done       (hdr_done),
      .hdr_ok         (hdr_ok),
      .hdr_bits       (hdr_bits),
      .s_valid        (dm_valid),
      .s_count        (dm_count),
      .s_llrs         (dm_llrs),
      .s_first        (dm_first),
      .s_last         (dm_last),
      .s_tag          (dm_tag),
      .m_llr_tdata    (m_llr_tdata),
      .m_llr_tkeep    (m_llr_tkeep),
      .m_llr_tuser    (m_llr_tuser),
      .m_llr_tlast    (m_llr_tlast),
      .m_llr_tvalid   (m_llr_tvalid),
      .m_llr_tready   (m_llr_tready),
      .ev_llr_drop    (ev_llr_drop),
      .llr_idle       (llr_idle)
  );

  // Statistics and report
  pvl_stats_report #(
      .ACO_BUILD(ACO_BUILD)
  ) u_stats_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .hdr_done       (hdr_done),
      .hdr_ok         (hdr_ok),
      .hdr_bits       (hdr_bits),
      .err_valid      (err_valid),
      .err_k          (err_k),
      .err_energy     (err_energy),
      .err_tag        (err_tag),
      .eq_valid       (eq_valid),
      .eq_k           (eq_k),
      .eq_snr         (eq_snr),
      .eq_tag         (eq_tag),
      .fr_valid       (fr_valid),
      .fr_status      (fr_status),
      .fr_timestamp   (fr_timestamp),
      .fr_boundary    (fr_boundary),
      .fr_fine        (fr_fine),
      .fr_rate        (fr_rate),
      .fr_header      (fr_header),
      .gain_code      (gain_code),
      .ambient        (ambient),
      .sat_frame      (sat_frame),
      .sco_rate       (sco_rate),
      .ev_slip        (ev_slip),
      .ev_insert      (ev_insert),
      .m_rpt_tdata    (m_rpt_tdata),
      .m_rpt_tuser    (m_rpt_tuser),
      .m_rpt_tlast    (m_rpt_tlast),
      .m_rpt_tvalid   (m_rpt_tvalid),
      .m_rpt_tready   (m_rpt_tready),
      .ev_rpt_discard (ev_rpt_discard),
      .ev_no_stats    (ev_no_stats),
      .rpt_idle       (rpt_idle)
  );

endmodule
