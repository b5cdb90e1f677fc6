// Acquisition front
`include "pvl_defs.vh"

module pvl_acquisition #(
    parameter ACO_BUILD = 0
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           flush,
    input  wire                           rx_enable,

    // ADC and TIA gain
    input  wire [`PVL_ADC_W-1:0]          s_adc_data,
    input  wire                           s_adc_valid,
    output wire [`PVL_GAIN_W-1:0]         m_gain_code,
    output wire                           m_gain_apply,
    input  wire [`PVL_TIMEBASE_W-1:0]     timebase,

    // Configuration and commit
    input  wire [`PVL_CFG_W-1:0]          cfg_new,
    input  wire [`PVL_CFG_W-1:0]          cfg_old,
    input  wire                           cfg_epoch,
    input  wire [`PVL_TIA_BUS_W-1:0]      tia_new,
    input  wire [`PVL_TIA_BUS_W-1:0]      tia_old,
    input  wire                           commit_req,
    output wire                           commit_take,
    output wire                           commit_drained,

    // LUT window
    input  wire                           lut_wr,
    input  wire                           lut_rd,
    output wire                           lut_ready,
    input  wire [`PVL_LUT_ADDR_W-1:0]     lut_addr,
    input  wire [`PVL_LUT_DATA_W-1:0]     lut_wdata,
    output wire [`PVL_LUT_DATA_W-1:0]     lut_rdata,

    // Header LLRs and symbols from the demapper
    input  wire                           hdr_llr_valid,
    input  wire [`PVL_LLR_W-1:0]          hdr_llr,
    input  wire [5:0]                     hdr_llr_index,
    input  wire                           hdr_llr_last,
    input  wire                           dm_valid,
    input  wire                           dm_last,
    input  wire [`PVL_STAG_W-1:0]         dm_tag,

    // Fine timing from the channel estimator
    input  wire                           fine_valid,
    input  wire [15:0]                    fine_offset,
    input  wire [15:0]                    fine_rate,
    input  wire [1:0]                     fine_frame,

    // Output unit state
    input  wire                           ev_llr_drop,
    input  wire                           llr_idle,
    input  wire                           rpt_idle,

    // AFE state
    output wire [`PVL_CYCLE_W-1:0]        cycle_count,
    output wire [31:0]                    sat_total,
    output wire [15:0]                    sat_frame,
    output wire [15:0]                    background,
    output wire [15:0]                    ambient,

    // Linearized samples
    output wire                           lin_valid,
    output wire [`PVL_SAMPLE_W-1:0]       lin_sample,
    output wire [`PVL_INDEX_W-1:0]        lin_index,
    output wire                           lin_epoch,

    // Schedule and header
    output wire                           frame_start,
    output wire [`PVL_INDEX_W-1:0]        frame_boundary,
    output wire [1:0]                     frame_id,
    output wire                           hdr_done,
    output wire                           hdr_ok,
    output wire [`PVL_HDR_BITS-1:0]       hdr_bits,
    output wire                           rs_stop,

    // Frame record
    output wire                           fr_valid,
    output wire [15:0]                    fr_status,
    output wire [`PVL_TIMEBASE_W-1:0]     fr_timestamp,
    output wire [`PVL_INDEX_W-1:0]        fr_boundary,
    output wire [15:0]                    fr_fine,
    output wire [15:0]                    fr_rate,
    output wire [`PVL_HDR_BITS-1:0]       fr_header,

    // Status and events
    output wire                           seq_busy,
    output wire                           ev_frame_ok,
    output wire                           ev_hdr_err,
    output wire                           ev_cand_drop,
    output wire                           det_false_alarm,
    output wire                           det_reject
);

  // Gap and frame ends
  wire                           seq_gap_open;
  wire                           gap_open;
  wire                           frame_end;
  wire [`PVL_INDEX_W-1:0]        frame_end_index;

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

  // Sample buffer
  wire                           buf_valid;
  wire [`PVL_SAMPLE_W-1:0]       buf_sample;
  wire [`PVL_INDEX_W-1:0]        buf_index;
  wire                           buf_epoch;

  // Detection
  wire                           det_busy;
  wire                           cand_valid;
  wire [`PVL_INDEX_W-1:0]        cand_boundary;
  wire [`PVL_TIMEBASE_W-1:0]     cand_timestamp;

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
      .lut_ready       (lut_ready),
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
      .gap_open        (seq_gap_open),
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

  // Gap held over the drift of the last body
  pvl_gap_hold u_gap_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .rx_enable       (rx_enable),
      .sco_enable      (cfg_new[`PVL_CFG_SCO_EN]),
      .frame_end       (frame_end),
      .frame_end_index (frame_end_index),
      .frame_boundary  (frame_boundary),
      .afe_valid       (afe_valid),
      .afe_index       (afe_index),
      .s_gap_open      (seq_gap_open),
      .gap_open        (gap_open)
  );

endmodule
