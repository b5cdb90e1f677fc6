// Pamplona-VLC receive baseband
`include "pvl_defs.vh"

module pvl_top #(
    parameter ACO_BUILD = 0
) (
    input  wire                           clk,
    input  wire                           rst_n,

    // ADC
    input  wire [`PVL_ADC_W-1:0]          s_adc_data,
    input  wire                           s_adc_valid,

    // TIA gain
    output wire [`PVL_GAIN_W-1:0]         m_gain_code,
    output wire                           m_gain_apply,

    // Timebase
    input  wire [`PVL_TIMEBASE_W-1:0]     timebase,

    // APB4 slave
    input  wire                           s_apb_psel,
    input  wire                           s_apb_penable,
    input  wire                           s_apb_pwrite,
    input  wire [`PVL_APB_ADDR_W-1:0]     s_apb_paddr,
    input  wire [31:0]                    s_apb_pwdata,
    input  wire [3:0]                     s_apb_pstrb,
    input  wire [2:0]                     s_apb_pprot,
    output wire [31:0]                    s_apb_prdata,
    output wire                           s_apb_pready,
    output wire                           s_apb_pslverr,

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

    output wire                           irq
);

  // Configuration and control
  wire [`PVL_CFG_W-1:0]          cfg_new;
  wire [`PVL_CFG_W-1:0]          cfg_old;
  wire                           cfg_epoch;
  wire [`PVL_TIA_BUS_W-1:0]      tia_new;
  wire [`PVL_TIA_BUS_W-1:0]      tia_old;
  wire [`PVL_CAL_BUS_W-1:0]      cal_new;
  wire [`PVL_CAL_BUS_W-1:0]      cal_old;
  wire                           rx_enable;
  wire                           flush;
  wire                           commit_req;
  wire                           commit_take;
  wire                           commit_drained;

  // RAM windows
  wire                           lut_wr;
  wire                           lut_rd;
  wire                           lut_ready;
  wire [`PVL_LUT_ADDR_W-1:0]     lut_addr;
  wire [`PVL_LUT_DATA_W-1:0]     lut_wdata;
  wire [`PVL_LUT_DATA_W-1:0]     lut_rdata;
  wire                           tbl_wr;
  wire                           tbl_rd;
  wire [`PVL_TABLE_ADDR_W-1:0]   tbl_addr;
  wire [31:0]                    tbl_wdata;
  wire [31:0]                    tbl_rdata;

  // AFE state
  wire [`PVL_CYCLE_W-1:0]        cycle_count;
  wire [31:0]                    sat_total;
  wire [15:0]                    sat_frame;
  wire [15:0]                    background;
  wire [15:0]                    ambient;

  // Linearized samples
  wire                           lin_valid;
  wire [`PVL_SAMPLE_W-1:0]       lin_sample;
  wire [`PVL_INDEX_W-1:0]        lin_index;
  wire                           lin_epoch;

  // Sequencer schedule and header
  wire                           frame_start;
  wire [`PVL_INDEX_W-1:0]        frame_boundary;
  wire [1:0]                     frame_id;
  wire                           hdr_done;
  wire                           hdr_ok;
  wire [`PVL_HDR_BITS-1:0]       hdr_bits;
  wire                           rs_stop;
  wire                           fr_valid;
  wire [15:0]                    fr_status;
  wire [`PVL_TIMEBASE_W-1:0]     fr_timestamp;
  wire [`PVL_INDEX_W-1:0]        fr_boundary;
  wire [15:0]                    fr_fine;
  wire [15:0]                    fr_rate;
  wire [`PVL_HDR_BITS-1:0]       fr_header;
  wire                           seq_busy;
  wire                           ev_frame_ok;
  wire                           ev_hdr_err;
  wire                           ev_cand_drop;
  wire                           det_false_alarm;
  wire                           det_reject;

  // SCO loop and fine timing
  wire [23:0]                    sco_rate;
  wire                           ev_slip;
  wire                           ev_insert;
  wire                           fine_valid;
  wire [15:0]                    fine_offset;
  wire [15:0]                    fine_rate;
  wire [1:0]                     fine_frame;

  // Equalized bins
  wire                           eq_valid;
  wire [`PVL_K_W-1:0]            eq_k;
  wire [15:0]                    eq_re;
  wire [15:0]                    eq_im;
  wire [15:0]                    eq_snr;
  wire                           eq_first;
  wire                           eq_last;
  wire [`PVL_STAG_W-1:0]         eq_tag;

  // Demapper to sequencer
  wire                           dm_valid;
  wire                           dm_last;
  wire [`PVL_STAG_W-1:0]         dm_tag;
  wire                           hdr_llr_valid;
  wire [`PVL_LLR_W-1:0]          hdr_llr;
  wire [5:0]                     hdr_llr_index;
  wire                           hdr_llr_last;

  // Output units
  wire                           ev_llr_drop;
  wire                           llr_idle;
  wire                           ev_rpt_discard;
  wire                           ev_no_stats;
  wire                           rpt_idle;

  // Register file
  pvl_regs #(
      .ACO_BUILD(ACO_BUILD)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .cfg_new         (cfg_new),
      .cfg_old         (cfg_old),
      .cfg_epoch       (cfg_epoch),
      .tia_new         (tia_new),
      .tia_old         (tia_old),
      .cal_new         (cal_new),
      .cal_old         (cal_old),
      .rx_enable       (rx_enable),
      .flush           (flush),
      .commit_req      (commit_req),
      .commit_take     (commit_take),
      .commit_drained  (commit_drained),
      .lut_wr          (lut_wr),
      .lut_rd          (lut_rd),
      .lut_ready       (lut_ready),
      .lut_addr        (lut_addr),
      .lut_wdata       (lut_wdata),
      .lut_rdata       (lut_rdata),
      .tbl_wr          (tbl_wr),
      .tbl_rd          (tbl_rd),
      .tbl_addr        (tbl_addr),
      .tbl_wdata       (tbl_wdata),
      .tbl_rdata       (tbl_rdata),
      .seq_busy        (seq_busy),
      .ev_frame_ok     (ev_frame_ok),
      .ev_hdr_err      (ev_hdr_err),
      .ev_cand_drop    (ev_cand_drop),
      .ev_llr_drop     (ev_llr_drop),
      .ev_rpt_discard  (ev_rpt_discard),
      .ev_false_alarm  (det_false_alarm),
      .ev_reject       (det_reject),
      .ev_no_stats     (ev_no_stats),
      .ev_slip         (ev_slip),
      .ev_insert       (ev_insert),
      .sat_total       (sat_total),
      .sat_frame       (sat_frame),
      .gain_code       (m_gain_code),
      .background      (background),
      .ambient         (ambient),
      .sco_rate        (sco_rate),
      .fr_valid        (fr_valid),
      .fr_fine         (fr_fine),
      .fr_timestamp    (fr_timestamp),
      .irq             (irq)
  );

  // Acquisition front
  pvl_acquisition #(
      .ACO_BUILD(ACO_BUILD)
  ) u_acquisition (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .rx_enable       (rx_enable),
      .s_adc_data      (s_adc_data),
      .s_adc_valid     (s_adc_valid),
      .m_gain_code     (m_gain_code),
      .m_gain_apply    (m_gain_apply),
      .timebase        (timebase),
      .cfg_new         (cfg_new),
      .cfg_old         (cfg_old),
      .cfg_epoch       (cfg_epoch),
      .tia_new         (tia_new),
      .tia_old         (tia_old),
      .commit_req      (commit_req),
      .commit_take     (commit_take),
      .commit_drained  (commit_drained),
      .lut_wr          (lut_wr),
      .lut_rd          (lut_rd),
      .lut_ready       (lut_ready),
      .lut_addr        (lut_addr),
      .lut_wdata       (lut_wdata),
      .lut_rdata       (lut_rdata),
      .hdr_llr_valid   (hdr_llr_valid),
      .hdr_llr         (hdr_llr),
      .hdr_llr_index   (hdr_llr_index),
      .hdr_llr_last    (hdr_llr_last),
      .dm_valid        (dm_valid),
      .dm_last         (dm_last),
      .dm_tag          (dm_tag),
      .fine_valid      (fine_valid),
      .fine_offset     (fine_offset),
      .fine_rate       (fine_rate),
      .fine_frame      (fine_frame),
      .ev_llr_drop     (ev_llr_drop),
      .llr_idle        (llr_idle),
      .rpt_idle        (rpt_idle),
      .cycle_count     (cycle_count),
      .sat_total       (sat_total),
      .sat_frame       (sat_frame),
      .background      (background),
      .ambient         (ambient),
      .lin_valid       (lin_valid),
      .lin_sample      (lin_sample),
      .lin_index       (lin_index),
      .lin_epoch       (lin_epoch),
      .frame_start     (frame_start),
      .frame_boundary  (frame_boundary),
      .frame_id        (frame_id),
      .hdr_done        (hdr_done),
      .hdr_ok          (hdr_ok),
      .hdr_bits        (hdr_bits),
      .rs_stop         (rs_stop),
      .fr_valid        (fr_valid),
      .fr_status       (fr_status),
      .fr_timestamp    (fr_timestamp),
      .fr_boundary     (fr_boundary),
      .fr_fine         (fr_fine),
      .fr_rate         (fr_rate),
      .fr_header       (fr_header),
      .seq_busy        (seq_busy),
      .ev_frame_ok     (ev_frame_ok),
      .ev_hdr_err      (ev_hdr_err),
      .ev_cand_drop    (ev_cand_drop),
      .det_false_alarm (det_false_alarm),
      .det_reject      (det_reject)
  );

  // Resampler to equalizer
  pvl_symbol_path #(
      .ACO_BUILD(ACO_BUILD)
  ) u_symbol_path (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_new        (cfg_new),
      .cfg_old        (cfg_old),
      .cfg_epoch      (cfg_epoch),
      .cal_new        (cal_new),
      .cal_old        (cal_old),
      .lin_valid      (lin_valid),
      .lin_sample     (lin_sample),
      .lin_index      (lin_index),
      .lin_epoch      (lin_epoch),
      .cycle_count    (cycle_count),
      .frame_start    (frame_start),
      .frame_boundary (frame_boundary),
      .frame_id       (frame_id),
      .hdr_done       (hdr_done),
      .hdr_ok         (hdr_ok),
      .hdr_bits       (hdr_bits),
      .rs_stop        (rs_stop),
      .sco_rate       (sco_rate),
      .ev_slip        (ev_slip),
      .ev_insert      (ev_insert),
      .fine_valid     (fine_valid),
      .fine_offset    (fine_offset),
      .fine_rate      (fine_rate),
      .fine_frame     (fine_frame),
      .eq_valid       (eq_valid),
      .eq_k           (eq_k),
      .eq_re          (eq_re),
      .eq_im          (eq_im),
      .eq_snr         (eq_snr),
      .eq_first       (eq_first),
      .eq_last        (eq_last),
      .eq_tag         (eq_tag)
  );

  // Demapper and output streams
  pvl_outputs #(
      .ACO_BUILD(ACO_BUILD)
  ) u_outputs (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_new        (cfg_new),
      .cfg_old        (cfg_old),
      .cfg_epoch      (cfg_epoch),
      .cycle_count    (cycle_count),
      .tbl_wr         (tbl_wr),
      .tbl_rd         (tbl_rd),
      .tbl_addr       (tbl_addr),
      .tbl_wdata      (tbl_wdata),
      .tbl_rdata      (tbl_rdata),
      .hdr_done       (hdr_done),
      .hdr_ok         (hdr_ok),
      .hdr_bits       (hdr_bits),
      .eq_valid       (eq_valid),
      .eq_k           (eq_k),
      .eq_re          (eq_re),
      .eq_im          (eq_im),
      .eq_snr         (eq_snr),
      .eq_first       (eq_first),
      .eq_last        (eq_last),
      .eq_tag         (eq_tag),
      .fr_valid       (fr_valid),
      .fr_status      (fr_status),
      .fr_timestamp   (fr_timestamp),
      .fr_boundary    (fr_boundary),
      .fr_fine        (fr_fine),
      .fr_rate        (fr_rate),
      .fr_header      (fr_header),
      .gain_code      (m_gain_code),
      .ambient        (ambient),
      .sat_frame      (sat_frame),
      .sco_rate       (sco_rate),
      .ev_slip        (ev_slip),
      .ev_insert      (ev_insert),
      .hdr_llr_valid  (hdr_llr_valid),
      .hdr_llr        (hdr_llr),
      .hdr_llr_index  (hdr_llr_index),
      .hdr_llr_last   (hdr_llr_last),
      .dm_valid       (dm_valid),
      .dm_last        (dm_last),
      .dm_tag         (dm_tag),
      .m_llr_tdata    (m_llr_tdata),
      .m_llr_tkeep    (m_llr_tkeep),
      .m_llr_tuser    (m_llr_tuser),
      .m_llr_tlast    (m_llr_tlast),
      .m_llr_tvalid   (m_llr_tvalid),
      .m_llr_tready   (m_llr_tready),
      .m_rpt_tdata    (m_rpt_tdata),
      .m_rpt_tuser    (m_rpt_tuser),
      .m_rpt_tlast    (m_rpt_tlast),
      .m_rpt_tvalid   (m_rpt_tvalid),
      .m_rpt_tready   (m_rpt_tready),
      .ev_llr_drop    (ev_llr_drop),
      .llr_idle       (llr_idle),
      .ev_rpt_discard (ev_rpt_discard),
      .ev_no_stats    (ev_no_stats),
      .rpt_idle       (rpt_idle)
  );

endmodule
