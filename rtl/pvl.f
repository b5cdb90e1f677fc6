+incdir+.
pvl_ram_1p.v
pvl_ram_1r1w.v
pvl_ram_banked.v
pvl_ram_stream.v
pvl_sync_fifo.v
pvl_recip.v
pvl_cordic.v
pvl_sincos.v
pvl_mult.v
pvl_regs_counters.v
pvl_regs.v
pvl_afe_gain.v
pvl_afe_guard.v
pvl_afe_track.v
pvl_afe_front.v
pvl_sample_buffer.v
pvl_led_lut.v
pvl_detect_autocorr.v
pvl_detect_xcorr.v
pvl_detect.v
pvl_farrow.v
pvl_resampler.v
pvl_sco.v
pvl_dc_bias.v
pvl_fft_cos_table.v
pvl_fft_twiddle.v
pvl_fft_stage.v
pvl_fft_rotate.v
pvl_fft_schedule.v
pvl_fft_split.v
pvl_fft_pipeline.v
pvl_fft.v
pvl_chest_mac2.v
pvl_chest_rotate.v
pvl_chest_acc.v
pvl_chest_angle.v
pvl_chest_slope.v
pvl_chest_span.v
pvl_chest_smooth.v
pvl_chest_leak.v
pvl_chest_pass.v
pvl_chest_pilot.v
pvl_chest_fine.v
pvl_chest_cal.v
pvl_chest_forward.v
pvl_chest.v
pvl_eq_weight.v
pvl_eq_inverse.v
pvl_eq_track_term.v
pvl_equalizer.v
pvl_eq_track_line.v
pvl_eq_track_gain.v
pvl_eq_track.v
pvl_eq_clip_request.v
pvl_eq_clip_arith.v
pvl_eq_clip_datapath.v
pvl_eq_clip.v
pvl_eq_clip_sums.v
pvl_demapper_constants.v
pvl_demapper_weight.v
pvl_demapper_table.v
pvl_demapper_axis.v
pvl_demapper_lane.v
pvl_demapper_error.v
pvl_demapper.v
pvl_llr_pack.v
pvl_llr_release.v
pvl_llr_out.v
pvl_hdr_decode.v
pvl_seq_gap.v
pvl_gap_hold.v
pvl_seq.v
pvl_stats_log.v
pvl_stats_log_fine.v
pvl_stats_fadd.v
pvl_stats_evm_qdb.v
pvl_stats_qdb.v
pvl_stats_mean.v
pvl_stats_scan.v
pvl_stats_bank.v
pvl_stats_report.v
pvl_acquisition.v
pvl_symbol_path.v
pvl_outputs.v
pvl_top.v
