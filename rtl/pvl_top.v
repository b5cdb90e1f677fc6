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
  wire                           gap_open;

  // RAM windows
  wire                           lut_wr;
  wire                           lut_rd;
  wire                           lut_rd_ready;
  wire [`PVL_LUT_ADDR_W-1:0]     lut_addr;
  wire [`PVL_LUT_DATA_W-1:0]     lut_wdata;
  wire [`PVL_LUT_DATA_W-1:0]     lut_rdata;
  wire                           tbl_wr;
  wire                           tbl_rd;
  wire [`PVL_TABLE_ADDR_W-1:0]   tbl_addr;
  wire [31:0]                    tbl_wdata;
  wire [31:0]                    tbl_rdata;

  // AFE outputs
  wire                           afe_valid;
  wire [`PVL_SAMPLE_W-1:0]       afe_sample;
  wire [`PVL_INDEX_W-1:0]        afe_index;
  wire                           afe_epoch;
  wire                           det_valid;
  wire [7:0]                     det_sample;
  wire [`PVL_INDEX_W-1:0]        det_index;
  wire                           det_epoch;
  wire [`PVL_INDEX_W-1:0]        gain_settled_index;
  wire                           lutp_valid;
  wire [`PVL_INDEX_W-1:0]        lutp_index;
  wire [`PVL_SAMPLE_W-1:0]       lutp_background;
  wire [`PVL_SAMPLE_W-1:0]       lutp_fine_gain;
  wire [`PVL_CYCLE_W-1:0]        cycle_count;
  wire [31:0]                    sat_total;
  wire [15:0]                    sat_frame;
  wire [15:0]                    background;
  wire [15:0]                    ambient;

  // Sample buffer and LUT outputs
  wire                           buf_valid;
  wire [`PVL_SAMPLE_W-1:0]       buf_sample;
  wire [`PVL_INDEX_W-1:0]        buf_index;
  wire                           buf_epoch;
  wire                           lin_valid;
  wire [`PVL_SAMPLE_W-1:0]       lin_sample;
  wire [`PVL_INDEX_W-1:0]        lin_index;
  wire                           lin_epoch;

  // Detection
  wire                           det_busy;
  wire                           cand_valid;
  wire [`PVL_INDEX_W-1:0]        cand_boundary;
  wire [`PVL_TIMEBASE_W-1:0]     cand_timestamp;
  wire                           det_false_alarm;
  wire                           det_reject;

  // Sequencer schedule and header
  wire                           frame_start;
  wire [`PVL_INDEX_W-1:0]        frame_boundary;
  wire [1:0]                     frame_id;
  wire                           frame_end;
  wire [`PVL_INDEX_W-1:0]        frame_end_index;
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

  // Resampler and SCO
  wire                           body_valid;
  wire [`PVL_SAMPLE_W-1:0]       body_sample;
  wire                           body_first;
  wire                           body_last;
  wire [`PVL_STAG_W-1:0]         body_tag;
  wire                           ev_slip;
  wire                           ev_insert;
  wire                           sco_valid;
  wire [23:0]                    sco_phase;
  wire [23:0]                    sco_rate;

  // DC bias
  wire                           ctr_valid;
  wire [`PVL_SAMPLE_W-1:0]       ctr_sample;
  wire                           ctr_first;
  wire                           ctr_last;
  wire [`PVL_STAG_W-1:0]         ctr_tag;
  wire                           mv_valid;
  wire [15:0]                    mv_mean;
  wire [31:0]                    mv_var;
  wire [`PVL_STAG_W-1:0]         mv_tag;

  // FFT
  wire                           fft_valid;
  wire [`PVL_K_W-1:0]            fft_k;
  wire [`PVL_BIN_W-1:0]          fft_re;
  wire [`PVL_BIN_W-1:0]          fft_im;
  wire                           fft_pilot;
  wire                           fft_first;
  wire                           fft_last;
  wire [`PVL_STAG_W-1:0]         fft_tag;

  // Channel estimation
  wire                           ch_valid;
  wire [`PVL_K_W-1:0]            ch_k;
  wire [`PVL_BIN_W-1:0]          ch_y_re;
  wire [`PVL_BIN_W-1:0]          ch_y_im;
  wire [`PVL_BIN_W-1:0]          ch_h_re;
  wire [`PVL_BIN_W-1:0]          ch_h_im;
  wire [15:0]                    ch_noise;
  wire                           ch_first;
  wire                           ch_last;
  wire [`PVL_STAG_W-1:0]         ch_tag;
  wire                           pg_valid;
  wire [15:0]                    pg_gain_re;
  wire [15:0]                    pg_gain_im;
  wire [15:0]                    pg_slope;
  wire [`PVL_STAG_W-1:0]         pg_tag;
  wire                           ps_valid;
  wire [15:0]                    ps_slope;
  wire                           track_valid;
  wire [15:0]                    track_gain_re;
  wire [15:0]                    track_gain_im;
  wire [15:0]                    track_slope;
  wire [29:0]                    track_gain_var;
  wire [29:0]                    track_slope_var;
  wire                           sco_err_valid;
  wire [15:0]                    sco_err;
  wire                           sco_init_valid;
  wire [23:0]                    sco_init_rate;
  wire                           fine_valid;
  wire [15:0]                    fine_offset;
  wire [15:0]                    fine_rate;
  wire [1:0]                     fine_frame;

  // Equalizer
  wire                           eq_valid;
  wire [`PVL_K_W-1:0]            eq_k;
  wire [15:0]                    eq_re;
  wire [15:0]                    eq_im;
  wire [15:0]                    eq_snr;
  wire                           eq_first;
  wire                           eq_last;
  wire [`PVL_STAG_W-1:0]         eq_tag;
  wire                           clip_valid;
  wire [15:0]                    clip_ratio;
  wire [`PVL_STAG_W-1:0]         clip_tag;

  // Demapper
  wire                           dm_valid;
  wire [3:0]                     dm_count;
  wire [`PVL_MAX_BITS*`PVL_LLR_W-1:0] dm_llrs;
  wire                           dm_first;
  wire                           dm_last;
  wire [`PVL_STAG_W-1:0]         dm_tag;
  wire                           hdr_llr_valid;
  wire [`PVL_LLR_W-1:0]          hdr_llr;
  wire [5:0]                     hdr_llr_index;
  wire                           hdr_llr_last;
  wire                           err_valid;
  wire [`PVL_K_W-1:0]            err_k;
  wire [15:0]                    err_energy;
  wire [`PVL_STAG_W-1:0]         err_tag;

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
      .lut_rd_ready    (lut_rd_ready),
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

  // AFE front
  pvl_afe_front #(
      .ACO_BUILD(ACO_BUILD)
  ) u_afe_front (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .rx_enable          (rx_enable),
      .s_adc_data         (s_adc_data),
      .s_adc_valid        (s_adc_valid),
      .m_gain_code        (m_gain_code),
      .m_gain_apply       (m_gain_apply),
      .cfg_new            (cfg_new),
      .cfg_old            (cfg_old),
      .cfg_epoch          (cfg_epoch),
      .tia_new            (tia_new),
      .tia_old            (tia_old),
      .commit_req         (commit_req),
      .commit_take        (commit_take),
      .gap_open           (gap_open),
      .frame_start        (frame_start),
      .frame_boundary     (frame_boundary),
      .frame_end          (frame_end),
      .frame_end_index    (frame_end_index),
      .afe_valid          (afe_valid),
      .afe_sample         (afe_sample),
      .afe_index          (afe_index),
      .afe_epoch          (afe_epoch),
      .det_valid          (det_valid),
      .det_sample         (det_sample),
      .det_index          (det_index),
      .det_epoch          (det_epoch),
      .gain_settled_index (gain_settled_index),
      .lutp_valid         (lutp_valid),
      .lutp_index         (lutp_index),
      .lutp_background    (lutp_background),
      .lutp_fine_gain     (lutp_fine_gain),
      .cycle_count        (cycle_count),
      .sat_total          (sat_total),
      .sat_frame          (sat_frame),
      .background         (background),
      .ambient            (ambient)
  );

  // Sample buffer
  pvl_sample_buffer u_sample_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .s_valid    (afe_valid),
      .s_sample   (afe_sample),
      .s_index    (afe_index),
      .s_epoch    (afe_epoch),
      .m_valid    (buf_valid),
      .m_sample   (buf_sample),
      .m_index    (buf_index),
      .m_epoch    (buf_epoch)
  );

  // LED post-distortion
  pvl_led_lut u_led_lut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .cfg_new         (cfg_new),
      .cfg_old         (cfg_old),
      .cfg_epoch       (cfg_epoch),
      .s_valid         (buf_valid),
      .s_sample        (buf_sample),
      .s_index         (buf_index),
      .s_epoch         (buf_epoch),
      .lutp_valid      (lutp_valid),
      .lutp_index      (lutp_index),
      .lutp_background (lutp_background),
      .lutp_fine_gain  (lutp_fine_gain),
      .lut_wr          (lut_wr),
      .lut_rd          (lut_rd),
      .lut_rd_ready    (lut_rd_ready),
      .lut_addr        (lut_addr),
      .lut_wdata       (lut_wdata),
      .lut_rdata       (lut_rdata),
      .m_valid         (lin_valid),
      .m_sample        (lin_sample),
      .m_index         (lin_index),
      .m_epoch         (lin_epoch)
  );

  // Detection and timing
  pvl_detect #(
      .ACO_BUILD(ACO_BUILD)
  ) u_detect (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .rx_enable          (rx_enable),
      .cfg_new            (cfg_new),
      .cfg_old            (cfg_old),
      .cfg_epoch          (cfg_epoch),
      .s_valid            (det_valid),
      .s_sample           (det_sample),
      .s_index            (det_index),
      .s_epoch            (det_epoch),
      .gain_settled_index (gain_settled_index),
      .timebase           (timebase),
      .det_busy           (det_busy),
      .cand_valid         (cand_valid),
      .cand_boundary      (cand_boundary),
      .cand_timestamp     (cand_timestamp),
      .ev_false_alarm     (det_false_alarm),
      .ev_reject          (det_reject)
  );

  // Frame sequencer and header decoder
  pvl_seq #(
      .ACO_BUILD(ACO_BUILD)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .rx_enable       (rx_enable),
      .cfg_epoch       (cfg_epoch),
      .afe_index       (afe_index),
      .afe_valid       (afe_valid),
      .lin_index       (lin_index),
      .lin_valid       (lin_valid),
      .lin_epoch       (lin_epoch),
      .det_busy        (det_busy),
      .cand_valid      (cand_valid),
      .cand_boundary   (cand_boundary),
      .cand_timestamp  (cand_timestamp),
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
      .gap_open        (gap_open),
      .commit_drained  (commit_drained),
      .frame_start     (frame_start),
      .frame_boundary  (frame_boundary),
      .frame_id        (frame_id),
      .frame_end       (frame_end),
      .frame_end_index (frame_end_index),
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
      .ev_cand_drop    (ev_cand_drop)
  );

  // Resampler
  pvl_resampler u_resampler (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_new        (cfg_new),
      .cfg_old        (cfg_old),
      .cfg_epoch      (cfg_epoch),
      .s_valid        (lin_valid),
      .s_sample       (lin_sample),
      .s_index        (lin_index),
      .s_epoch        (lin_epoch),
      .cycle_count    (cycle_count),
      .frame_start    (frame_start),
      .frame_boundary (frame_boundary),
      .frame_id       (frame_id),
      .hdr_done       (hdr_done),
      .hdr_ok         (hdr_ok),
      .hdr_bits       (hdr_bits),
      .rs_stop        (rs_stop),
      .sco_valid      (sco_valid),
      .sco_phase      (sco_phase),
      .sco_rate       (sco_rate),
      .m_valid        (body_valid),
      .m_sample       (body_sample),
      .m_first        (body_first),
      .m_last         (body_last),
      .m_tag          (body_tag),
      .ev_slip        (ev_slip),
      .ev_insert      (ev_insert)
  );

  // SCO tracker
  pvl_sco u_sco (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_new        (cfg_new),
      .cfg_old        (cfg_old),
      .cfg_epoch      (cfg_epoch),
      .frame_start    (frame_start),
      .body_valid     (body_valid),
      .body_first     (body_first),
      .body_tag       (body_tag),
      .sco_init_valid (sco_init_valid),
      .sco_init_rate  (sco_init_rate),
      .sco_err_valid  (sco_err_valid),
      .sco_err        (sco_err),
      .sco_valid      (sco_valid),
      .sco_phase      (sco_phase),
      .sco_rate       (sco_rate)
  );

  // DC-bias removal
  pvl_dc_bias u_dc_bias (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cfg_new    (cfg_new),
      .cfg_old    (cfg_old),
      .cfg_epoch  (cfg_epoch),
      .s_valid    (body_valid),
      .s_sample   (body_sample),
      .s_first    (body_first),
      .s_last     (body_last),
      .s_tag      (body_tag),
      .m_valid    (ctr_valid),
      .m_sample   (ctr_sample),
      .m_first    (ctr_first),
      .m_last     (ctr_last),
      .m_tag      (ctr_tag),
      .mv_valid   (mv_valid),
      .mv_mean    (mv_mean),
      .mv_var     (mv_var),
      .mv_tag     (mv_tag)
  );

  // FFT
  pvl_fft u_fft (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .s_valid    (ctr_valid),
      .s_sample   (ctr_sample),
      .s_first    (ctr_first),
      .s_last     (ctr_last),
      .s_tag      (ctr_tag),
      .m_valid    (fft_valid),
      .m_k        (fft_k),
      .m_re       (fft_re),
      .m_im       (fft_im),
      .m_pilot    (fft_pilot),
      .m_first    (fft_first),
      .m_last     (fft_last),
      .m_tag      (fft_tag)
  );

  // Channel estimation
  pvl_chest #(
      .ACO_BUILD(ACO_BUILD)
  ) u_chest (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_new        (cfg_new),
      .cfg_old        (cfg_old),
      .cfg_epoch      (cfg_epoch),
      .cal_new        (cal_new),
      .cal_old        (cal_old),
      .hdr_done       (hdr_done),
      .hdr_ok         (hdr_ok),
      .hdr_bits       (hdr_bits),
      .sco_rate       (sco_rate),
      .clip_valid     (clip_valid),
      .clip_ratio     (clip_ratio),
      .clip_tag       (clip_tag),
      .s_valid        (fft_valid),
      .s_k            (fft_k),
      .s_re           (fft_re),
      .s_im           (fft_im),
      .s_pilot        (fft_pilot),
      .s_first        (fft_first),
      .s_last         (fft_last),
      .s_tag          (fft_tag),
      .m_valid        (ch_valid),
      .m_k            (ch_k),
      .m_y_re         (ch_y_re),
      .m_y_im         (ch_y_im),
      .m_h_re         (ch_h_re),
      .m_h_im         (ch_h_im),
      .m_noise        (ch_noise),
      .m_first        (ch_first),
      .m_last         (ch_last),
      .m_tag          (ch_tag),
      .pg_valid       (pg_valid),
      .pg_gain_re     (pg_gain_re),
      .pg_gain_im     (pg_gain_im),
      .pg_slope       (pg_slope),
      .pg_tag         (pg_tag),
      .ps_valid       (ps_valid),
      .ps_slope       (ps_slope),
      .sco_err_valid  (sco_err_valid),
      .sco_err        (sco_err),
      .sco_init_valid (sco_init_valid),
      .sco_init_rate  (sco_init_rate),
      .fine_valid     (fine_valid),
      .fine_offset    (fine_offset),
      .fine_rate      (fine_rate),
      .fine_frame     (fine_frame)
  );

  // Pilot tracking across symbols
  pvl_eq_track u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cfg_new    (cfg_new),
      .cfg_old    (cfg_old),
      .cfg_epoch  (cfg_epoch),
      .s_valid    (ch_valid),
      .s_k        (ch_k),
      .s_h_re     (ch_h_re),
      .s_h_im     (ch_h_im),
      .s_noise    (ch_noise),
      .s_first    (ch_first),
      .s_tag      (ch_tag),
      .pg_valid   (pg_valid),
      .pg_gain_re (pg_gain_re),
      .pg_gain_im (pg_gain_im),
      .pg_slope   (pg_slope),
      .pg_tag     (pg_tag),
      .ps_valid   (ps_valid),
      .ps_slope   (ps_slope),
      .m_valid    (track_valid),
      .m_gain_re  (track_gain_re),
      .m_gain_im  (track_gain_im),
      .m_slope    (track_slope),
      .m_gain_var (track_gain_var),
      .m_slope_var(track_slope_var)
  );

  // Equalizer
  pvl_equalizer #(
      .ACO_BUILD(ACO_BUILD)
  ) u_equalizer (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .cfg_new     (cfg_new),
      .cfg_old     (cfg_old),
      .cfg_epoch   (cfg_epoch),
      .s_valid     (ch_valid),
      .s_k         (ch_k),
      .s_y_re      (ch_y_re),
      .s_y_im      (ch_y_im),
      .s_h_re      (ch_h_re),
      .s_h_im      (ch_h_im),
      .s_noise     (ch_noise),
      .s_first     (ch_first),
      .s_last      (ch_last),
      .s_tag       (ch_tag),
      .pg_valid    (track_valid),
      .pg_gain_re  (track_gain_re),
      .pg_gain_im  (track_gain_im),
      .pg_slope    (track_slope),
      .pg_gain_var (track_gain_var),
      .pg_slope_var(track_slope_var),
      .sco_rate    (sco_rate),
      .mv_valid    (mv_valid),
      .mv_mean     (mv_mean),
      .mv_var      (mv_var),
      .mv_tag      (mv_tag),
      .m_valid     (eq_valid),
      .m_k         (eq_k),
      .m_re        (eq_re),
      .m_im        (eq_im),
      .m_snr       (eq_snr),
      .m_first     (eq_first),
      .m_last      (eq_last),
      .m_tag       (eq_tag),
      .clip_valid  (clip_valid),
      .clip_ratio  (clip_ratio),
      .clip_tag    (clip_tag)
  );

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
      .gain_code      (m_gain_code),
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
