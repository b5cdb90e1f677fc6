/* Pamplona-VLC reference model API */
#ifndef PVL_MODEL_H
#define PVL_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Scenario set-up, called before pvl_model_build */
void pvl_model_reset(void);
int pvl_model_set_channel(const char *name);
void pvl_model_set_build(int aco_build);
void pvl_model_set_snr(double snr_db);
void pvl_model_set_sco(double ppm);
void pvl_model_set_seed(int seed);
void pvl_model_set_lead_in(int samples);
void pvl_model_set_backoff(int samples);
void pvl_model_set_gain_delay(int samples);
void pvl_model_set_tia(double step_db, int ac_coupled);
void pvl_model_set_frames(int count);
void pvl_model_set_frame(int frame, int mod, int table, int nsym, int guard);
void pvl_model_set_frame_gain(int frame, int code);
void pvl_model_set_frame_jitter(int on);
void pvl_model_set_preamble_fit(int on);
void pvl_model_set_frame_header_error(int frame, int kind);
void pvl_model_set_frame_header_bits(int frame, uint64_t mask, uint64_t value);
void pvl_model_set_frame_decoy(int frame, int length, int gap);
void pvl_model_set_header_plain(int on);
void pvl_model_set_frame_cut(int frame, int on);
void pvl_model_set_frame_drop(int frame, int64_t sample);
void pvl_model_set_frame_fraction(int frame, double fraction);
void pvl_model_set_table_entry(int table, int k, int bits);
int pvl_model_get_table_entry(int table, int k);
int pvl_model_build(void);
const char *pvl_model_error(void);

/* ADC stream and TIA gain */
int pvl_model_next_adc(void);
int64_t pvl_model_advance(int64_t count);
int64_t pvl_model_sample_index(void);
int64_t pvl_model_stream_length(void);
void pvl_model_gain_apply(int code, int64_t first_sample);
int pvl_model_gain_delay(void);
int pvl_model_inverse_gain_q14(int code);
int pvl_model_frame_gain(int frame);

/* True events */
int pvl_model_num_frames(void);
double pvl_model_true_start(int frame);
double pvl_model_channel_delay(void);
double pvl_model_sco_ppm(void);
int64_t pvl_model_frame_b(int frame);
int64_t pvl_model_frame_end(int frame);
int64_t pvl_model_eos_sample(int frame, int symbol);
int64_t pvl_model_slips_before(int frame, int symbol);
double pvl_model_symbol_start(int frame, int symbol);

/* Link calibration and frame-start timestamp */
double pvl_model_link_phase(int k);
int pvl_model_cal_entry(int entry);
void pvl_model_set_cal_entry(int entry, int value);
double pvl_model_cal_phase(int k);
double pvl_model_true_first(int frame);
double pvl_model_drift(double offset);

/* Expected outputs */
int64_t pvl_model_frame_header(int frame);
int pvl_model_frame_field(int frame, int field);
int pvl_model_symbol_bits(int frame, int symbol);
int pvl_model_llr_beats(int frame);
int pvl_model_llr_beat(int frame, int beat, int64_t *data, int *keep,
                       int *user, int *last, int *tx_bits, int *exact);
int pvl_model_report_expect(int frame, int *status, int64_t *b,
                            int64_t *header, int *gain_code);
int pvl_model_check_hard(int frame);
double pvl_model_body_papr_db(int frame, int symbol);
double pvl_model_body_clip_fraction(int frame, int symbol);

/* Double-precision receiver and analysis */
void pvl_model_set_rx_timing(int detected);
int pvl_model_rx_frame(int frame);
double pvl_model_rx_evm_db(int frame);
double pvl_model_rx_ber(int frame);
double pvl_model_ber_limit(int frame);
int pvl_model_rx_chest(int frame, double *h_re, double *h_im, double *noise);
int pvl_model_rx_bins(int frame, int symbol, double *re, double *im);
int pvl_model_tx_spectrum(int frame, int symbol, double *re, double *im);
double pvl_model_tx_scale(int frame, int symbol);
int pvl_model_codes(int64_t first, int count, int *out);
double pvl_model_noise_var(void);
void pvl_model_fft(int n, const double *in_re, const double *in_im,
                   double *out_re, double *out_im, int inverse);
void pvl_model_bussgang(double low, double high, double mean, double sigma,
                        double *alpha, double *clip_var);
uint16_t pvl_model_crc16(uint64_t bits48);
int pvl_model_pn_bit(int seed, int index);
int pvl_model_bitexact_unit(int unit);
const char *pvl_model_bitexact_name(int unit);
const char *pvl_model_bitexact_note(int unit);

/* Bit-exact path */
void pvl_model_set_register(int addr, int value);
int pvl_model_fixed_frame(int frame, int64_t *boundary, int *background, int *fine_gain,
                          int *ambient);
int pvl_model_fixed_candidates(void);
int64_t pvl_model_saturated_total(void);
int pvl_model_saturated_frame(int frame);
int pvl_model_fixed_fine(int frame, int *fine);
int pvl_model_fixed_sco(int frame, int *rate, int *slips, int *inserts);
int pvl_model_fixed_carried(int frame, int *slips, int *inserts);
int pvl_model_fixed_drop_slot(int frame);
int64_t pvl_model_fixed_slot_sample(int frame, int symbol);
int pvl_model_fixed_drop_margin(int frame, int *after, int *before);
double pvl_model_fine_rms(int frame, double *train_rms);
int pvl_model_fixed_fine_fit(int frame, double *fit);
int pvl_model_fixed_fine_rate(int frame, int *rate);
int pvl_model_fixed_header(int frame, uint64_t *header);
int pvl_model_fixed_llr(int frame, int symbol, int index);
int pvl_model_lut_word(int index);
void pvl_model_set_lut_curve(int inverse);
int pvl_model_lut_bias(void);
int pvl_model_lut_fine_ref(int frame);
int64_t pvl_model_lut_clamped(int frame);
int pvl_model_lut_on(int frame);
int pvl_model_fixed_report_beat(int frame, int beat, int64_t *data);
int pvl_model_fixed_eq(int frame, int symbol, int k, int *re, int *im, int *snr);
int pvl_model_fixed_heff(int frame, int symbol, int k, int *re, int *im);
int pvl_model_fixed_equalize(int k, int y_re, int y_im, int h_re, int h_im, int noise,
                             int gain_re, int gain_im, int slope, int *eq_re, int *eq_im);
int pvl_model_fixed_equalize_bulk(int k, int y_re, int y_im, int h_re, int h_im, int noise,
                                  int gain_re, int gain_im, int slope, int bulk, int *eq_re,
                                  int *eq_im);
void pvl_model_fft_fixed(const int *x, int *out_re, int *out_im);
int pvl_model_fixed_recip(int value, int *shift);
int pvl_model_fixed_cordic(int x, int y);
void pvl_model_fixed_sincos(int angle, int *sine, int *cosine);
int pvl_model_fixed_false_alarms(void);
int pvl_model_fixed_rejects(void);
int pvl_model_afe_samples(int64_t first, int count, int *out);

/* Equalizer verification */
int pvl_model_tx_point(int frame, int symbol, int k, double *re, double *im);
void pvl_model_set_drive(double dco_sigma, double aco_sigma);
void pvl_model_set_data_gain(double gain);
double pvl_model_data_alpha(void);
double pvl_model_train_alpha(void);
double pvl_model_rx_snr_db(int k, double *clip, double *noise, double *interp, double *estimate);
double pvl_model_rx_evm_zf_db(int frame);
double pvl_model_rx_evm_mmse_db(int frame);
double pvl_model_rx_k_error_db(int frame, int k);
double pvl_model_rx_k_error_pilot_db(int frame, int k);
double pvl_model_rx_evm_pilot_db(int frame);
double pvl_model_rx_k_claim_db(int frame, int k, int mmse);
double pvl_model_rx_track_term(int symbol, int k);
double pvl_model_rx_track_mean(int count, int k, double *dof, double *fixed);
double pvl_model_rx_track_slope(int symbol, double *raw);
int pvl_model_fixed_bulk(int frame, int symbol, int *bulk);
int pvl_model_rx_track_inputs(double *random, double *fixed);
int pvl_model_track_table(int table, int j);
int pvl_model_fixed_pilots(int frame, int symbol, int *raw_re, int *raw_im, int *raw_slope,
                           int *track_re, int *track_im, int *track_slope);
int pvl_model_rx_k_common(int frame, int k, double *re, double *im);
double pvl_model_rx_leak_db(int k);
double pvl_model_rx_header_snr_db(int k, double *clip, double *noise, double *drift,
                                  double *estimate);
double pvl_model_rx_header_pilot(int k);
double pvl_model_rx_header_pilot_noise(int k);
double pvl_model_rx_header_leak_db(int frame, int k);
int pvl_model_header_point(int frame, int k, double *re, double *im);
int pvl_model_loading_from_snr(int table, double gap_db, int max_bits);
void pvl_model_clip_levels(int *levels, int *bias);

/* Frame fields for pvl_model_frame_field */
enum {
    PVL_FIELD_MOD = 0,
    PVL_FIELD_TABLE = 1,
    PVL_FIELD_NSYM = 2,
    PVL_FIELD_SEQ = 3,
    PVL_FIELD_GUARD = 4
};

/*
 * Header faults for pvl_model_set_frame_header_error. MISSING stops the
 * transmitter after the training. TIMEOUT sends the frame whole but expects
 * the receiver to miss the header deadline, which the scenario arranges.
 */
enum {
    PVL_HDR_GOOD = 0,
    PVL_HDR_CRC_ERR = 1,
    PVL_HDR_FIELD_ERR = 2,
    PVL_HDR_MISSING = 3,
    PVL_HDR_TIMEOUT = 4
};

/* Symbol numbering for spectra, bins and starts */
enum {
    PVL_SYM_PREAMBLE = -1,
    PVL_SYM_TRAIN1 = 0,
    PVL_SYM_TRAIN2 = 1,
    PVL_SYM_HEADER = 2,
    PVL_SYM_DATA0 = 3
};

#ifdef __cplusplus
}
#endif

#endif
