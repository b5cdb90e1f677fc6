// Symbol path
`include "pvl_defs.vh"

module pvl_symbol_path #(
    parameter ACO_BUILD = 0
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           flush,

    // Configuration
    input  wire [`PVL_CFG_W-1:0]          cfg_new,
    input  wire [`PVL_CFG_W-1:0]          cfg_old,
    input  wire                           cfg_epoch,
    input  wire [`PVL_CAL_BUS_W-1:0]      cal_new,
    input  wire [`PVL_CAL_BUS_W-1:0]      cal_old,

    // Linearized samples
    input  wire                           lin_valid,
    input  wire [`PVL_SAMPLE_W-1:0]       lin_sample,
    input  wire [`PVL_INDEX_W-1:0]        lin_index,
    input  wire                           lin_epoch,
    input  wire [`PVL_CYCLE_W-1:0]        cycle_count,

    // Schedule and header
    input  wire                           frame_start,
    input  wire [`PVL_INDEX_W-1:0]        frame_boundary,
    input  wire [1:0]                     frame_id,
    input  wire                           hdr_done,
    input  wire                           hdr_ok,
    input  wire [`PVL_HDR_BITS-1:0]       hdr_bits,
    input  wire                           rs_stop,

    // SCO loop state and events
    output wire [23:0]                    sco_rate,
    output wire                           ev_slip,
    output wire                           ev_insert,

    // Fine timing
    output wire                           fine_valid,
    output wire [15:0]                    fine_offset,
    output wire [15:0]                    fine_rate,
    output wire [1:0]                     fine_frame,

    // Equalized bins
    output wire                           eq_valid,
    output wire [`PVL_K_W-1:0]            eq_k,
    output wire [15:0]                    eq_re,
    output wire [15:0]                    eq_im,
    output wire [15:0]                    eq_snr,
    output wire                           eq_first,
    output wire                           eq_last,
    output wire [`PVL_STAG_W-1:0]         eq_tag
);

  // Resampler and SCO
  wire                           body_valid;
  wire [`PVL_SAMPLE_W-1:0]       body_sample;
  wire                           body_first;
  wire                           body_last;
  wire [`PVL_STAG_W-1:0]         body_tag;
  wire                           sco_valid;
  wire [23:0]                    sco_phase;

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

  // Clip ratio
  wire                           clip_valid;
  wire [15:0]                    clip_ratio;
  wire [`PVL_STAG_W-1:0]         clip_tag;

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

endmodule
