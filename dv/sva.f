+incdir+../rtl
sva/pvl_afe_front_checker.sv
sva/pvl_apb_checker.sv
sva/pvl_axis_checker.sv
sva/pvl_chest_checker.sv
sva/pvl_dc_bias_checker.sv
sva/pvl_demapper_checker.sv
sva/pvl_detect_checker.sv
sva/pvl_eq_track_checker.sv
sva/pvl_equalizer_checker.sv
sva/pvl_fft_checker.sv
sva/pvl_fifo_checker.sv
sva/pvl_gap_hold_checker.sv
sva/pvl_led_lut_checker.sv
sva/pvl_llr_out_checker.sv
sva/pvl_ram_checker.sv
sva/pvl_regs_checker.sv
sva/pvl_release_checker.sv
sva/pvl_resampler_checker.sv
sva/pvl_sample_buffer_checker.sv
sva/pvl_sco_checker.sv
sva/pvl_seq_checker.sv
sva/pvl_stats_report_checker.sv
sva/pvl_top_checker.sv
