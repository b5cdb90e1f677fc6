/* Pamplona-VLC reference model */
#define _GNU_SOURCE
#include <complex.h>
#include <limits.h>
#include <math.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#include "pvl_model.h"

#define NFFT 1024
#define NHALF 512
#define CP_LEN 64
#define SYM_LEN 1088
#define HDR_EXT 1152
#define HDR_SLOT 2176
#define GUARD_MIN 4352
#define MAX_NSYM 2000
#define MAX_FRAMES 256
#define MAX_COMMITS 64
#define NUM_TABLES 4
#define NUM_PILOTS 16
#define HDR_COPIES_DCO 7
#define HDR_COPIES_ACO 3
#define LOOKAHEAD 4

/* Clocks from the pilot pass of DATA N - 1 within which the final fit is given */
#define FINE_FINAL_CLOCKS 64

#define TRAIL_SAMPLES 20000
#define ADC_MAX 4095
#define UNITY_GAIN_CODE 8
#define GAIN_STEPS_PER_OCTAVE 16.0

#define OFS_TRAIN2 1088
#define OFS_HEADER 3264
#define OFS_DATA0 4352
#define OFS_PREAMBLE 1152

#define SEED_PREAMBLE 0x1FF
#define SEED_TRAINING 0x0B5
#define SEED_PILOTS 0x155
#define SEED_HDR_SCRAMBLE 0x1A3
#define HDR_FIELD_BITS 0xFFFFFFFFFFFF0000ULL

/*
 * Bit-exact coverage by section of the datapath specification: 2 follows the
 * section, 1 follows it for the settings named in the note, 0 not yet.
 * The frame-level items come from the interface specification.
 */
enum {
    UNIT_FRAME_FORMAT,
    UNIT_LLR_STRUCTURE,
    UNIT_REPORT_FIELDS,
    UNIT_SHARED,
    UNIT_AFE,
    UNIT_LUT,
    UNIT_DETECT,
    UNIT_RESAMPLER,
    UNIT_SCO,
    UNIT_DC_BIAS,
    UNIT_FFT,
    UNIT_CHEST,
    UNIT_EQUALIZER,
    UNIT_DEMAPPER,
    UNIT_FRAME_SEQ,
    UNIT_REPORT_STATS,
    UNIT_COUNT
};

static const struct {
    const char *section;
    int followed;
    const char *note;
} bitexact_units[UNIT_COUNT] = {
    {"Interface: frame format, header, PN, CRC, Gray QAM", 2, "transmitter"},
    {"Interface: LLR stream beats, tkeep, tuser, tlast", 2, "beat structure"},
    {"Interface: report B, timestamp, count, status, header", 2, "report fields"},
    {"Datapath: shared pieces (recip, CORDIC, sine table)", 2, "all"},
    {"Datapath: AFE front", 1, "conversion, masks, block history, background, fine gain, "
                               "ambient, per-symbol background, detection output; no AGC"},
    {"Datapath: LED post-distortion", 2, "queue and interpolation, with the model's own table"},
    {"Datapath: detection and timing", 2, "trigger, marks, peaks, pairs, span limit, "
                                          "candidate checks"},
    {"Datapath: resampler", 1, "schedule, slips and inserts, bulk fraction and Farrow, with "
                               "samples in every clock; rs_stop of an LLR drop at the drop clock "
                               "that the testbench gives; no held frame_start"},
    {"Datapath: SCO loop", 1, "late initial rate during the HEADER (m = 0), the error of DATA n "
                              "applied at DATA n + 3 as the stated latencies give"},
    {"Datapath: DC-bias removal", 2, "centering and mean"},
    {"Datapath: FFT", 2, "pipeline, reorder and split"},
    {"Datapath: channel estimation", 1, "with the drift-leakage correction, the bulk fraction, "
                                         "measured header pilots, the clip ratio and the loop's "
                                         "rate in the fit; no predicted header pilots"},
    {"Datapath: equalizer", 2, "clip unit, pilot tracking, MMSE SNR with the rate and tracking "
                                "terms of DATA and HEADER bins, and SNR float"},
    {"Datapath: soft demapper", 2, "LLRs, header LLRs, error energy"},
    {"Datapath: frame sequencer", 1, "header descrambling, decision and checks, and the fit "
                                       "that the record keeps at an LLR drop"},
    {"Datapath: statistics and report", 1, "report fields, per-subcarrier SNR and EVM, means; "
                                           "loop rate and slip counts at an LLR drop; no bank "
                                           "handling and no statistics of a dropped frame"},
};

typedef double complex cplx;

/* Pilot tracker of the double-precision receiver, with the slope in radians per subcarrier */
typedef struct {
    cplx gain;
    double offset;
    double rate;
} track_double_t;

static void track_double_step(track_double_t *s, int n, cplx raw_gain, double raw_slope,
                              cplx *gain, double *slope, double *cg, double *co);

/* Optical channel settings */
typedef struct {
    char name[48];
    double led_corner;
    double led_curve;
    double drive_sigma;
    double aco_sigma;
    double ambient;
    double flicker100;
    double flicker120;
    int step_symbol;
    double step_size;
    double sco_ppm;
    double shot_fraction;
    double adc_scale;
} channel_t;

/* Segment of the transmitted stream */
typedef struct {
    int64_t start;
    int64_t end;
    int64_t body;
    int frame;
    int spec;
} segment_t;

typedef struct {
    int mod;
    int table;
    int nsym;
    int guard;
    int gain;
    int hdr_error;
    uint64_t hdr_mask;
    uint64_t hdr_value;
    int decoy_length;
    int decoy_gap;
    int cut;
    double fraction;
    int seq;
    uint64_t header;
    int64_t tx_b;
    double shift;
    double true_start;
    int64_t b;
    int64_t end;
    int *symbol_bits;
    int64_t *bit_offset;
    uint8_t *bits;
    cplx *spec;
    double *scale;
    double *body;
    int nspec;
    /* double-precision receiver results */
    int rx_done;
    double evm_db;
    double evm_zf_db;
    double evm_mmse_db;
    double k_error[NHALF];
    int k_count[NHALF];
    double evm_pilot_db;
    double k_error_pilot[NHALF];
    double k_claim[2][NHALF];
    cplx k_common[NHALF];
    double ber;
    int64_t bit_errors;
    int64_t bit_count;
    cplx h[NHALF];
    double noise[NHALF];
    cplx *bins;
    /* bit-exact path results */
    int chain_done;
    int chain_ok;
    uint64_t chain_header;
    int chain_header_done;
    int chain_fine;
    int chain_per_symbol;
    int lut_on;
    int64_t lut_clamped;
    int8_t *chain_llrs;
    int32_t *chain_eq;
    int32_t *chain_pilots;
    int chain_pilot_count;
    uint64_t chain_report[134];
    int64_t chain_rate;
    int64_t chain_fit;
    int64_t chain_fine_rate;
    int chain_slips;
    int chain_inserts;
    /* LLR drop, from the ADC sample accepted in the drop clock */
    int drop_set;
    int64_t drop_index;
    int chain_drop_slot;
    int chain_drop_fine_known;
    int chain_carry_slips;
    int chain_carry_inserts;
    int64_t chain_drop_rate;
    int64_t chain_drop_after;
    int64_t chain_drop_before;
    int64_t chain_drop_pass;
} frame_t;

typedef struct {
    int64_t first;
    int code;
} gain_event_t;

static struct {
    int built;
    char error[256];
    channel_t channel;
    int aco;
    double snr_db;
    int snr_set;
    double sco_ppm;
    int sco_set;
    uint64_t seed;
    int lead_in;
    int backoff;
    int gain_delay;
    int settle;
    double tia_step_db;
    int ac_coupled;
    int adc_offset;
    int fine_ref;
    int lut_bias;
    int det_thresh;
    int det_release;
    int xcorr_thresh;
    int smooth;
    int bias_reg;
    int llr_scale;
    int llr_scale_shadow;
    int64_t commit_index[MAX_COMMITS];
    int commit_scale[MAX_COMMITS];
    int commit_lut[MAX_COMMITS];
    int ncommits;
    int lut_en;
    int lut_en_shadow;
    int lut_curve;
    int sco_en;
    int64_t enable_from;
    int enable_known;
    int rx_detected;
    int frame_jitter;
    int preamble_fit;
    int hdr_plain;
    int64_t tia_from;
    int64_t saturated;
    int nframes;
    frame_t frames[MAX_FRAMES];
    uint8_t tables[NUM_TABLES][NHALF];
    segment_t *segments;
    int nsegments;
    int64_t tx_length;
    double ratio;
    double phase;
    double channel_delay;
    double *analog;
    int64_t length;
    int16_t *codes;
    uint8_t *gain_codes;
    int64_t next;
    gain_event_t *gains;
    int ngains;
    int gain_capacity;
    int gain_cursor;
    double noise_thermal;
    double noise_shot;
    double mean_level;
    double idle_level;
    uint64_t rng[4];
} model;

static int initialized;

static void eq_model_reset(void);
static int eq_mmse_on(void);
static int eq_track_depth(void);
static void eq_set_register(int addr, int value);
static void eq_frame_epoch(int64_t boundary);
static int64_t eq_snr_float(int k, int64_t noise, int64_t r, int sh, int q, int64_t kq);
static void eq_weight(int64_t snr, int64_t scale, int64_t gm, int ge, int64_t *weight, int *shift);
static int64_t eq_snr_field(int64_t snr);
static int64_t eq_snr_fixed(int64_t snr);
static double eq_drive_sigma(double sigma);
static double eq_data_gain(void);
static void eq_clip_terms(double sigma, double *alpha, double *relative);
static double eq_snr_terms(int k, double *clip, double *noise, double *interp,
                           double *estimate);

static int chain_ready_index(int frame);

static void fixed_reset(void);
static void fixed_sample(int64_t n, int code, int gain);
static int masked(int64_t n);

static void timing_reset(void);
static void timing_register(int addr, int value);
static int timing_calibrated(void);
static void timing_frame_epoch(int64_t boundary);
static void sco_model_reset(void);
static void sco_set_register(int addr, int value);

/* Random numbers */
static uint64_t splitmix(uint64_t *state)
{
    uint64_t z = (*state += 0x9E3779B97F4A7C15ULL);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
}

static void rng_seed(uint64_t *s, uint64_t seed)
{
    uint64_t state = seed;
    for (int i = 0; i < 4; i++)
        s[i] = splitmix(&state);
}

static uint64_t rotl(uint64_t x, int k)
{
    return (x << k) | (x >> (64 - k));
}

static uint64_t rng_next(uint64_t *s)
{
    uint64_t result = rotl(s[1] * 5, 7) * 9;
    uint64_t t = s[1] << 17;
    s[2] ^= s[0];
    s[3] ^= s[1];
    s[1] ^= s[2];
    s[0] ^= s[3];
    s[2] ^= t;
    s[3] = rotl(s[3], 45);
    return result;
}

static double rng_uniform(uint64_t *s)
{
    return (rng_next(s) >> 11) * (1.0 / 9007199254740992.0);
}

static double rng_gauss(uint64_t *s)
{
    double u1 = rng_uniform(s);
    double u2 = rng_uniform(s);
    if (u1 < 1e-300)
        u1 = 1e-300;
    return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

static void set_error(const char *fmt, ...)
{
    va_list args;
    va_start(args, fmt);
    vsnprintf(model.error, sizeof(model.error), fmt, args);
    va_end(args);
    fprintf(stderr, "pvl_model: %s\n", model.error);
}

const char *pvl_model_error(void)
{
    return model.error;
}

/* FFT */
void pvl_model_fft(int n, const double *in_re, const double *in_im,
                   double *out_re, double *out_im, int inverse)
{
    cplx *a = malloc(sizeof(cplx) * n);
    int bits = 0;
    while ((1 << bits) < n)
        bits++;

    /* Load in bit-reversed order */
    for (int i = 0; i < n; i++) {
        int r = 0;
        for (int b = 0; b < bits; b++)
            if (i & (1 << b))
                r |= 1 << (bits - 1 - b);
        a[r] = in_re[i] + I * (in_im ? in_im[i] : 0.0);
    }

    /* Run radix-2 butterflies */
    double sign = inverse ? 1.0 : -1.0;
    for (int len = 2; len <= n; len <<= 1) {
        for (int j = 0; j < len / 2; j++) {
            double angle = sign * 2.0 * M_PI * j / len;
            cplx w = cos(angle) + I * sin(angle);
            for (int i = 0; i < n; i += len) {
                cplx u = a[i + j];
                cplx v = a[i + j + len / 2] * w;
                a[i + j] = u + v;
                a[i + j + len / 2] = u - v;
            }
        }
    }

    for (int i = 0; i < n; i++) {
        out_re[i] = creal(a[i]);
        if (out_im)
            out_im[i] = cimag(a[i]);
    }
    free(a);
}

static void fft_complex(cplx *data, int n, int inverse)
{
    double *re = malloc(sizeof(double) * n * 4);
    double *im = re + n;
    double *ore = re + 2 * n;
    double *oim = re + 3 * n;
    for (int i = 0; i < n; i++) {
        re[i] = creal(data[i]);
        im[i] = cimag(data[i]);
    }
    pvl_model_fft(n, re, im, ore, oim, inverse);
    for (int i = 0; i < n; i++)
        data[i] = ore[i] + I * oim[i];
    free(re);
}

/* PN sequence and CRC */
int pvl_model_pn_bit(int seed, int index)
{
    unsigned state = (unsigned)seed & 0x1FF;
    int bit = 0;
    for (int i = 0; i <= index; i++) {
        bit = (state >> 8) & 1;
        unsigned feedback = ((state >> 8) ^ (state >> 4)) & 1;
        state = ((state << 1) & 0x1FE) | feedback;
    }
    return bit;
}

static void pn_sequence(int seed, int count, uint8_t *out)
{
    unsigned state = (unsigned)seed & 0x1FF;
    for (int i = 0; i < count; i++) {
        out[i] = (state >> 8) & 1;
        unsigned feedback = ((state >> 8) ^ (state >> 4)) & 1;
        state = ((state << 1) & 0x1FE) | feedback;
    }
}

uint16_t pvl_model_crc16(uint64_t bits48)
{
    uint16_t crc = 0xFFFF;
    for (int i = 47; i >= 0; i--) {
        int in = (int)((bits48 >> i) & 1);
        int top = (crc >> 15) & 1;
        crc = (uint16_t)(crc << 1);
        if (in ^ top)
            crc ^= 0x1021;
    }
    return crc;
}

/* Subcarrier classes */
static int is_active(int k)
{
    if (k < 1 || k > 511)
        return 0;
    return model.aco ? (k & 1) : 1;
}

static int is_pilot(int k)
{
    return k >= 17 && (k - 17) % 32 == 0 && k <= 17 + 32 * 15;
}

static int pilot_index(int k)
{
    return (k - 17) / 32;
}

static int is_data(int k)
{
    return is_active(k) && !is_pilot(k);
}

static int active_count(void)
{
    return model.aco ? 256 : 511;
}

static int bits_on(const frame_t *f, int k)
{
    if (!is_data(k))
        return 0;
    if (f->mod >= 1 && f->mod <= 10)
        return f->mod;
    return model.tables[f->table][k];
}

/* Gray PAM */
static double pam_level(int bits, int value)
{
    int m = 1 << bits;
    int index = 0;
    for (int v = value; v; v >>= 1)
        index ^= v;
    return 2.0 * index - m + 1;
}

static double qam_energy(int b)
{
    int bi = (b + 1) / 2;
    int bq = b / 2;
    return (((1 << (2 * bi)) - 1) + ((1 << (2 * bq)) - 1)) / 3.0;
}

static cplx qam_point(int b, const uint8_t *bits)
{
    int bi = (b + 1) / 2;
    int bq = b / 2;
    int u = 0;
    int v = 0;
    for (int i = 0; i < bi; i++)
        u = (u << 1) | bits[i];
    for (int i = 0; i < bq; i++)
        v = (v << 1) | bits[bi + i];
    double norm = 1.0 / sqrt(qam_energy(b));
    double re = pam_level(bi, u) * norm;
    double im = bq ? pam_level(bq, v) * norm : 0.0;
    return re + I * im;
}

/* Channel set */
static void channel_defaults(channel_t *c, const char *name)
{
    memset(c, 0, sizeof(*c));
    snprintf(c->name, sizeof(c->name), "%s", name);
    c->drive_sigma = 0.125;
    c->aco_sigma = 0.3;
    c->ambient = 0.05;
    c->step_symbol = -1;
    c->shot_fraction = 0.3;
    c->adc_scale = 3000.0;
}

static FILE *open_channels(void)
{
    const char *env = getenv("PVL_CHANNELS");
    if (env) {
        FILE *file = fopen(env, "r");
        if (file)
            return file;
    }

    /* Try beside the model source, then above the working folder */
    char path[8192];
    snprintf(path, sizeof(path), "%s", __FILE__);
    char *slash = strrchr(path, '/');
    if (slash) {
        strcpy(slash, "/../tests/cases/channels.txt");
        FILE *file = fopen(path, "r");
        if (file)
            return file;
    }
    char dir[4096];
    if (!getcwd(dir, sizeof(dir)))
        return NULL;
    for (;;) {
        snprintf(path, sizeof(path), "%s/dv/tests/cases/channels.txt", dir);
        FILE *file = fopen(path, "r");
        if (file)
            return file;
        slash = strrchr(dir, '/');
        if (!slash || slash == dir)
            return NULL;
        *slash = 0;
    }
}

static int apply_key(channel_t *c, const char *key, const char *value)
{
    double v = atof(value);
    if (!strcmp(key, "led_corner"))
        c->led_corner = v;
    else if (!strcmp(key, "led_curve"))
        c->led_curve = v;
    else if (!strcmp(key, "drive_sigma"))
        c->drive_sigma = v;
    else if (!strcmp(key, "aco_sigma"))
        c->aco_sigma = v;
    else if (!strcmp(key, "ambient"))
        c->ambient = v;
    else if (!strcmp(key, "flicker100"))
        c->flicker100 = v;
    else if (!strcmp(key, "flicker120"))
        c->flicker120 = v;
    else if (!strcmp(key, "step_symbol"))
        c->step_symbol = atoi(value);
    else if (!strcmp(key, "step_size"))
        c->step_size = v;
    else if (!strcmp(key, "sco_ppm"))
        c->sco_ppm = v;
    else if (!strcmp(key, "shot"))
        c->shot_fraction = v;
    else if (!strcmp(key, "adc_scale"))
        c->adc_scale = v;
    else
        return -1;
    return 0;
}

int pvl_model_set_channel(const char *name)
{
    FILE *file = open_channels();
    if (!file) {
        set_error("channel set dv/tests/cases/channels.txt not found");
        return -1;
    }
    char line[1024];
    int found = 0;
    while (fgets(line, sizeof(line), file)) {
        char *hash = strchr(line, '#');
        if (hash)
            *hash = 0;
        char *save = NULL;
        char *word = strtok_r(line, " \t\r\n", &save);
        if (!word || strcmp(word, name))
            continue;
        channel_defaults(&model.channel, name);
        while ((word = strtok_r(NULL, " \t\r\n", &save))) {
            char *eq = strchr(word, '=');
            if (!eq || (*eq = 0, apply_key(&model.channel, word, eq + 1))) {
                set_error("channel %s: bad setting %s", name, word);
                fclose(file);
                return -1;
            }
        }
        found = 1;
        break;
    }
    fclose(file);
    if (!found) {
        set_error("unknown channel %s", name);
        return -1;
    }
    return 0;
}

/* Scenario set-up */
static void free_frames(void)
{
    for (int i = 0; i < MAX_FRAMES; i++) {
        frame_t *f = &model.frames[i];
        free(f->symbol_bits);
        free(f->bit_offset);
        free(f->bits);
        free(f->spec);
        free(f->scale);
        free(f->body);
        free(f->bins);
        free(f->chain_llrs);
        free(f->chain_eq);
        free(f->chain_pilots);
    }
    memset(model.frames, 0, sizeof(model.frames));
}

static void default_tables(void)
{
    for (int k = 0; k < NHALF; k++) {
        model.tables[0][k] = (uint8_t)(8 - (6 * k) / 511);
        model.tables[1][k] = 6;
        int r = 0;
        for (int i = 0; i < 4; i++)
            r = (r << 1) | pvl_model_pn_bit(0x0A3, (4 * k + i) % 511);
        model.tables[2][k] = (uint8_t)(r % 11);
        model.tables[3][k] = 0;
    }
}

void pvl_model_reset(void)
{
    initialized = 1;
    free_frames();
    free(model.segments);
    free(model.analog);
    free(model.codes);
    free(model.gain_codes);
    free(model.gains);
    memset(&model, 0, sizeof(model));
    timing_reset();
    sco_model_reset();
    channel_defaults(&model.channel, "flat");
    model.snr_db = 40.0;
    model.seed = 1;
    model.lead_in = 16384;
    model.backoff = 8;
    model.gain_delay = 16;
    model.settle = 32;
    model.adc_offset = 0;
    model.fine_ref = 0x800;
    model.lut_bias = 0x8000;
    model.det_thresh = 0x8000;
    model.det_release = 0x4000;
    model.xcorr_thresh = 0x4000;
    model.smooth = 2;
    model.bias_reg = 0;
    model.llr_scale = 0x100;
    model.llr_scale_shadow = 0x100;
    model.lut_en = 0;
    model.lut_en_shadow = 0;
    model.lut_curve = 0;
    model.sco_en = 1;
    model.enable_from = -1;
    model.tia_from = -1;
    model.nframes = 1;
    for (int i = 0; i < MAX_FRAMES; i++) {
        model.frames[i].mod = 2;
        model.frames[i].nsym = 4;
        model.frames[i].guard = GUARD_MIN;
        model.frames[i].gain = UNITY_GAIN_CODE;
        model.frames[i].fraction = -1.0;
    }
    default_tables();
    eq_model_reset();
}

static void ensure_init(void)
{
    if (!initialized)
        pvl_model_reset();
}

void pvl_model_set_build(int aco_build)
{
    ensure_init();
    model.aco = aco_build ? 1 : 0;
    model.xcorr_thresh = model.aco ? 0x1800 : 0x4000;
}

void pvl_model_set_snr(double snr_db)
{
    ensure_init();
    model.snr_db = snr_db;
    model.snr_set = 1;
}

void pvl_model_set_sco(double ppm)
{
    ensure_init();
    model.sco_ppm = ppm;
    model.sco_set = 1;
}

void pvl_model_set_seed(int seed)
{
    ensure_init();
    model.seed = (uint64_t)(unsigned)seed;
}

void pvl_model_set_lead_in(int samples)
{
    ensure_init();
    model.lead_in = samples;
}

void pvl_model_set_backoff(int samples)
{
    ensure_init();
    model.backoff = samples;
}

/* Let the joint fit take the short preamble body as a fourth symbol */
void pvl_model_set_preamble_fit(int on)
{
    ensure_init();
    model.preamble_fit = on ? 1 : 0;
}

void pvl_model_set_gain_delay(int samples)
{
    ensure_init();
    model.gain_delay = samples;
}

/*
 * Give the TIA a step in dB per code (0 keeps 16 steps an octave), and
 * couple the front end by AC, which puts the idle level at mid-scale
 */
void pvl_model_set_tia(double step_db, int ac_coupled)
{
    ensure_init();
    model.tia_step_db = step_db;
    model.ac_coupled = ac_coupled ? 1 : 0;
}

void pvl_model_set_frames(int count)
{
    ensure_init();
    if (count < 0)
        count = 0;
    if (count > MAX_FRAMES)
        count = MAX_FRAMES;
    model.nframes = count;
}

void pvl_model_set_frame(int frame, int mod, int table, int nsym, int guard)
{
    ensure_init();
    if (frame < 0 || frame >= MAX_FRAMES)
        return;
    frame_t *f = &model.frames[frame];
    f->mod = mod;
    f->table = table & 3;
    f->nsym = nsym;
    f->guard = guard;
}

void pvl_model_set_frame_gain(int frame, int code)
{
    ensure_init();
    if (frame >= 0 && frame < MAX_FRAMES)
        model.frames[frame].gain = code & 63;
}

void pvl_model_set_frame_header_error(int frame, int kind)
{
    ensure_init();
    if (frame >= 0 && frame < MAX_FRAMES)
        model.frames[frame].hdr_error = kind;
}

void pvl_model_set_frame_header_bits(int frame, uint64_t mask, uint64_t value)
{
    ensure_init();
    if (frame >= 0 && frame < MAX_FRAMES) {
        model.frames[frame].hdr_mask = mask & HDR_FIELD_BITS;
        model.frames[frame].hdr_value = value & mask & HDR_FIELD_BITS;
    }
}

void pvl_model_set_frame_decoy(int frame, int length, int gap)
{
    ensure_init();
    if (frame >= 0 && frame < MAX_FRAMES) {
        model.frames[frame].decoy_length = length;
        model.frames[frame].decoy_gap = gap;
    }
}

void pvl_model_set_frame_cut(int frame, int on)
{
    ensure_init();
    if (frame >= 0 && frame < MAX_FRAMES)
        model.frames[frame].cut = on ? 1 : 0;
}

void pvl_model_set_frame_drop(int frame, int64_t sample)
{
    ensure_init();
    if (frame >= 0 && frame < MAX_FRAMES) {
        model.frames[frame].drop_set = 1;
        model.frames[frame].drop_index = sample;
        model.frames[frame].chain_done = 0;
    }
}

void pvl_model_set_frame_fraction(int frame, double fraction)
{
    ensure_init();
    if (frame >= 0 && frame < MAX_FRAMES)
        model.frames[frame].fraction = fraction < 0.0 ? -1.0 : fraction - floor(fraction);
}

void pvl_model_set_table_entry(int table, int k, int bits)
{
    ensure_init();
    if (table >= 0 && table < NUM_TABLES && k >= 0 && k < NHALF)
        model.tables[table][k] = (uint8_t)bits;
}

int pvl_model_get_table_entry(int table, int k)
{
    ensure_init();
    if (table < 0 || table >= NUM_TABLES || k < 0 || k >= NHALF)
        return 0;
    return model.tables[table][k];
}

/* Transmitter */
static double drive_sigma(void)
{
    return eq_drive_sigma(model.aco ? model.channel.aco_sigma : model.channel.drive_sigma);
}

static void spectrum_to_body(const cplx *spec, double scale, double *body)
{
    cplx full[NFFT];
    memset(full, 0, sizeof(full));
    for (int k = 1; k < NHALF; k++) {
        full[k] = spec[k] * scale;
        full[NFFT - k] = conj(full[k]);
    }
    fft_complex(full, NFFT, 1);
    for (int t = 0; t < NFFT; t++)
        body[t] = creal(full[t]);
}

/* Header scrambling sequence, all zero when the header is sent plain */
static void header_scramble(int copies, uint8_t *out)
{
    pn_sequence(SEED_HDR_SCRAMBLE, 64 * copies, out);
    if (model.hdr_plain)
        memset(out, 0, (size_t)64 * copies);
}

/*
 * Nonzero when header bits 63:16 (as a 48-bit word) disagree with the frame's
 * kind: a good header must pass the field checks and announce the frame as it
 * is sent, and a field error must fail them (interface specification, Header).
 */
static int header_fields_error(const frame_t *f, uint64_t fields)
{
    int ver = (int)((fields >> 44) & 15);
    int mod = (int)((fields >> 40) & 15);
    int table = (int)((fields >> 38) & 3);
    int nsym = (int)((fields >> 27) & 0x7FF);
    int bad = ver != 1 || mod > 10 || nsym < 1 || nsym > MAX_NSYM;
    if (f->hdr_error == PVL_HDR_FIELD_ERR)
        return !bad;
    if (f->hdr_error != PVL_HDR_GOOD)
        return 0;
    return bad || mod != f->mod || nsym != f->nsym || (mod == 0 && table != f->table);
}

static int build_frame(int index, uint64_t *rng)
{
    frame_t *f = &model.frames[index];
    if (f->nsym < 1 || f->nsym > MAX_NSYM) {
        set_error("frame %d: N %d out of range", index, f->nsym);
        return -1;
    }
    if (f->mod < 0 || f->mod > 10) {
        set_error("frame %d: MOD %d out of range", index, f->mod);
        return -1;
    }
    if (f->guard < 0) {
        set_error("frame %d: negative guard", index);
        return -1;
    }

    /* Build the header */
    f->seq = (int)((model.seed * 977 + (uint64_t)index * 131) & 0xFFFF);
    uint64_t fields = 0;
    fields |= (uint64_t)1 << 44;
    fields |= (uint64_t)((f->hdr_error == PVL_HDR_FIELD_ERR ? 11 : f->mod) & 15) << 40;
    fields |= (uint64_t)(f->table & 3) << 38;
    fields |= (uint64_t)(f->nsym & 0x7FF) << 27;
    fields |= (uint64_t)(f->seq & 0xFFFF) << 11;

    /* Replace chosen header bits, and refuse a set that the frame's kind contradicts */
    fields = (fields & ~(f->hdr_mask >> 16)) | (f->hdr_value >> 16);
    if (f->hdr_mask && header_fields_error(f, fields)) {
        set_error("frame %d: header bits 0x%012llx contradict the header kind %d", index,
                  (unsigned long long)fields, f->hdr_error);
        return -1;
    }
    f->header = (fields << 16) | pvl_model_crc16(fields);

    /* Flip one CRC bit for a header that must fail its check */
    if (f->hdr_error == PVL_HDR_CRC_ERR)
        f->header ^= 0x0001;

    /* Draw the data bits */
    f->symbol_bits = calloc(f->nsym, sizeof(int));
    f->bit_offset = calloc(f->nsym + 1, sizeof(int64_t));
    int per_symbol = 0;
    for (int k = 1; k < NHALF; k++)
        per_symbol += bits_on(f, k);
    for (int n = 0; n < f->nsym; n++) {
        f->symbol_bits[n] = per_symbol;
        f->bit_offset[n + 1] = f->bit_offset[n] + per_symbol;
    }
    f->bits = malloc(f->bit_offset[f->nsym] + 1);
    for (int64_t i = 0; i < f->bit_offset[f->nsym]; i++)
        f->bits[i] = (uint8_t)(rng_next(rng) >> 63);

    /* Fill the spectra */
    f->nspec = 3 + f->nsym + (f->decoy_length > 0);
    f->spec = calloc((size_t)f->nspec * NHALF, sizeof(cplx));
    f->scale = calloc(f->nspec, sizeof(double));
    f->body = calloc((size_t)f->nspec * NFFT, sizeof(double));
    double sigma = drive_sigma();
    double scale = sigma / sqrt(2.0 * active_count());

    cplx *pre = f->spec;
    uint8_t seq[512];
    pn_sequence(SEED_PREAMBLE, 128, seq);
    for (int m = 0; m < 128; m++)
        pre[4 * m + 2] = 1.0 - 2.0 * seq[m];
    f->scale[0] = sigma / sqrt(2.0 * 128);

    cplx *train = f->spec + NHALF;
    pn_sequence(SEED_TRAINING, 511, seq);
    int j = 0;
    for (int k = 1; k < NHALF; k++)
        if (is_active(k))
            train[k] = 1.0 - 2.0 * seq[j++];
    f->scale[1] = scale;

    uint8_t pilots[511];
    pn_sequence(SEED_PILOTS, 511, pilots);
    int copies = model.aco ? HDR_COPIES_ACO : HDR_COPIES_DCO;
    uint8_t scramble[64 * HDR_COPIES_DCO];
    header_scramble(copies, scramble);
    cplx *hdr = f->spec + 2 * NHALF;
    j = 0;
    for (int k = 1; k < NHALF; k++) {
        if (is_pilot(k)) {
            hdr[k] = 1.0 - 2.0 * pilots[pilot_index(k) % 511];
        } else if (is_data(k)) {
            if (j < 64 * copies) {
                int bit = (int)((f->header >> (63 - (j % 64))) & 1) ^ scramble[j];
                hdr[k] = 1.0 - 2.0 * bit;
            }
            j++;
        }
    }
    f->scale[2] = scale;

    for (int n = 0; n < f->nsym; n++) {
        cplx *data = f->spec + (size_t)(3 + n) * NHALF;
        const uint8_t *bits = f->bits + f->bit_offset[n];
        int s = n + 1;
        for (int k = 1; k < NHALF; k++) {
            if (is_pilot(k)) {
                data[k] = 1.0 - 2.0 * pilots[(16 * s + pilot_index(k)) % 511];
            } else {
                int b = bits_on(f, k);
                if (b) {
                    data[k] = qam_point(b, bits);
                    bits += b;
                }
            }
        }
        f->scale[3 + n] = scale * eq_data_gain();
    }

    /* Fill a decoy of random even subcarriers, which repeats every 512 samples */
    if (f->decoy_length > 0) {
        cplx *decoy = f->spec + (size_t)(3 + f->nsym) * NHALF;
        for (int k = 2; k < NHALF; k += 2) {
            double re = (rng_next(rng) >> 63) ? 1.0 : -1.0;
            double im = (rng_next(rng) >> 63) ? 1.0 : -1.0;
            decoy[k] = re + I * im;
        }
        f->scale[3 + f->nsym] = sigma / sqrt(2.0 * 2.0 * 255);
    }

    for (int s = 0; s < f->nspec; s++)
        spectrum_to_body(f->spec + (size_t)s * NHALF, f->scale[s],
                         f->body + (size_t)s * NFFT);
    return 0;
}

static void add_segment(int64_t start, int64_t length, int64_t body, int frame, int spec)
{
    segment_t *s = &model.segments[model.nsegments++];
    s->start = start;
    s->end = start + length;
    s->body = body;
    s->frame = frame;
    s->spec = spec;
}

/* Drive value of one segment at transmitter time tau */
static double segment_value(const segment_t *s, double tau)
{
    if (s->spec < 0)
        return 0.0;
    const frame_t *f = &model.frames[s->frame];
    double t = tau - (double)s->body;
    double wrapped = fmod(t, (double)NFFT);
    if (wrapped < 0)
        wrapped += NFFT;
    double nearest = floor(wrapped + 0.5);
    if (fabs(wrapped - nearest) < 1e-12)
        return f->body[(size_t)s->spec * NFFT + ((int64_t)nearest % NFFT)];

    /* Sum the subcarriers at a fractional time */
    const cplx *spec = f->spec + (size_t)s->spec * NHALF;
    double angle = 2.0 * M_PI * wrapped / NFFT;
    cplx step = cos(angle) + I * sin(angle);
    cplx rot = step;
    cplx acc = 0;
    for (int k = 1; k < NHALF; k++) {
        acc += spec[k] * rot;
        rot *= step;
        if ((k & 63) == 0) {
            double a = angle * (k + 1);
            rot = cos(a) + I * sin(a);
        }
    }
    return 2.0 * creal(acc) * f->scale[s->spec];
}

static double led_curve(double drive)
{
    double c = model.channel.led_curve;
    return (1.0 + c) * drive - c * drive * drive;
}

static double ambient_at(int64_t n, double phase100, double phase120, int64_t step_at)
{
    const channel_t *c = &model.channel;
    double t = (double)n / 533.33e6;
    double a = c->ambient;
    a += c->flicker100 * sin(2.0 * M_PI * 100.0 * t + phase100);
    a += c->flicker120 * sin(2.0 * M_PI * 120.0 * t + phase120);
    if (step_at >= 0 && n >= step_at)
        a += c->step_size;
    return a;
}

static double raw_of_tx(double tau)
{
    return (tau - model.phase) / model.ratio;
}

/*
 * Delay of the LED low-pass as a phase-slope receiver sees it: the angle of
 * the lag-32 product of the response over the active band.
 */
static double lowpass_delay(void)
{
    double corner = model.channel.led_corner;
    if (corner <= 0)
        return 0.0;
    double alpha = 1.0 - exp(-2.0 * M_PI * corner);
    cplx acc = 0;
    for (int k = 33; k < NHALF; k++) {
        if (!is_active(k) || !is_active(k - 32))
            continue;
        cplx h1 = alpha / (1.0 - (1.0 - alpha) * cexp(-I * 2.0 * M_PI * k / NFFT));
        cplx h0 = alpha / (1.0 - (1.0 - alpha) * cexp(-I * 2.0 * M_PI * (k - 32) / NFFT));
        acc += h1 * conj(h0);
    }
    return -carg(acc) * NFFT / (2.0 * M_PI * 32.0);
}

int pvl_model_build(void)
{
    ensure_init();
    model.error[0] = 0;
    model.built = 0;
    for (int i = 0; i < MAX_FRAMES; i++) {
        frame_t *f = &model.frames[i];
        free(f->symbol_bits);
        free(f->bit_offset);
        free(f->bits);
        free(f->spec);
        free(f->scale);
        free(f->body);
        free(f->bins);
        free(f->chain_llrs);
        f->chain_llrs = NULL;
        free(f->chain_eq);
        f->chain_eq = NULL;
        free(f->chain_pilots);
        f->chain_pilots = NULL;
        f->chain_pilot_count = 0;
        f->chain_done = 0;
        f->chain_ok = 0;
        f->chain_header_done = 0;
        f->symbol_bits = NULL;
        f->bit_offset = NULL;
        f->bits = NULL;
        f->spec = NULL;
        f->scale = NULL;
        f->body = NULL;
        f->bins = NULL;
        f->rx_done = 0;
    }
    free(model.segments);
    free(model.analog);
    free(model.codes);
    free(model.gain_codes);
    free(model.gains);
    model.segments = NULL;
    model.analog = NULL;
    model.codes = NULL;
    model.gain_codes = NULL;
    model.gains = NULL;

    uint64_t rng[4];
    rng_seed(rng, model.seed * 0x2545F4914F6CDD1DULL + 7);
    rng_seed(model.rng, model.seed * 0x9E3779B97F4A7C15ULL + 11);

    double ppm = model.sco_set ? model.sco_ppm : model.channel.sco_ppm;
    model.sco_ppm = ppm;

    /* Positive SCO means the receiver samples fast, so a frame spans more raw samples */
    model.ratio = 1.0 / (1.0 + ppm * 1e-6);
    model.phase = (rng_uniform(rng) - 0.5) * 0.5;
    model.channel_delay = lowpass_delay();

    /* Lay out the transmitted stream */
    int max_segments = 2;
    for (int i = 0; i < model.nframes; i++)
        max_segments += 8 + model.frames[i].nsym;
    model.segments = calloc(max_segments, sizeof(segment_t));
    model.nsegments = 0;
    int64_t pos = 0;
    add_segment(pos, model.lead_in, 0, -1, -1);
    pos += model.lead_in;
    for (int i = 0; i < model.nframes; i++) {
        frame_t *f = &model.frames[i];
        if (build_frame(i, rng))
            return -1;
        if (f->decoy_length > 0 && f->decoy_length + f->decoy_gap < f->guard) {
            int64_t quiet = f->guard - f->decoy_length - f->decoy_gap;
            add_segment(pos, quiet, 0, i, -1);
            add_segment(pos + quiet, f->decoy_length, pos + quiet, i, 3 + f->nsym);
            add_segment(pos + quiet + f->decoy_length, f->decoy_gap, 0, i, -1);
        } else {
            add_segment(pos, f->guard, 0, i, -1);
        }
        pos += f->guard;
        add_segment(pos, SYM_LEN, pos + CP_LEN, i, 0);
        f->tx_b = pos + OFS_PREAMBLE;
        pos += SYM_LEN;
        add_segment(pos, SYM_LEN, pos + CP_LEN, i, 1);
        pos += SYM_LEN;
        add_segment(pos, SYM_LEN, pos + CP_LEN, i, 1);
        pos += SYM_LEN;
        if (f->hdr_error != PVL_HDR_MISSING) {
            add_segment(pos, HDR_SLOT, pos + HDR_EXT, i, 2);
            pos += HDR_SLOT;

            /* A cut frame announces its symbols but stops after the header */
            for (int n = 0; n < f->nsym && !f->cut; n++) {
                add_segment(pos, SYM_LEN, pos + CP_LEN, i, 3 + n);
                pos += SYM_LEN;
            }
        }
        f->shift = model.frame_jitter ? rng_uniform(rng) : 0.0;

        /* Place the TRAIN1 body at a chosen fraction of a receiver sample */
        if (f->fraction >= 0.0) {
            double first = raw_of_tx((double)f->tx_b) + model.channel_delay;
            double step = f->fraction - (first - floor(first));
            f->shift = (step - floor(step)) * model.ratio;
        }
        double start = raw_of_tx((double)f->tx_b + f->shift) + model.channel_delay;
        f->true_start = start;
        f->b = (int64_t)floor(start + 0.5);
        f->end = f->b + OFS_DATA0 + (int64_t)SYM_LEN * f->nsym - 65;
        if (f->hdr_error == PVL_HDR_MISSING)
            f->end = f->b + OFS_DATA0 - 65;
    }
    add_segment(pos, TRAIL_SAMPLES, 0, -1, -1);
    pos += TRAIL_SAMPLES;
    model.tx_length = pos;

    /* Place the ambient step inside the first frame */
    int64_t step_at = -1;
    if (model.channel.step_symbol >= 0 && model.nframes > 0) {
        frame_t *f = &model.frames[0];
        step_at = f->b + OFS_DATA0 + (int64_t)SYM_LEN * model.channel.step_symbol + 512;
    }
    double phase100 = 2.0 * M_PI * rng_uniform(rng);
    double phase120 = 2.0 * M_PI * rng_uniform(rng);

    /* Sample the optical signal at the receiver clock */
    model.length = (int64_t)floor(raw_of_tx((double)model.tx_length - 1.0));
    model.analog = malloc(sizeof(double) * model.length);
    double alpha = model.channel.led_corner > 0
                       ? 1.0 - exp(-2.0 * M_PI * model.channel.led_corner)
                       : 1.0;
    double bias = model.aco ? 0.0 : 0.5;
    double state = led_curve(bias);
    int seg = 0;
    for (int64_t n = 0; n < model.length; n++) {
        double tau = model.phase + (double)n * model.ratio;
        while (seg + 1 < model.nsegments && tau >= (double)model.segments[seg].end)
            seg++;
        double drive = bias;
        const segment_t *segment = &model.segments[seg];
        double shift = segment->frame >= 0 ? model.frames[segment->frame].shift : 0.0;
        if (tau >= 0)
            drive = bias + segment_value(segment, tau - shift);
        if (drive < 0)
            drive = 0;
        if (drive > 1)
            drive = 1;
        double power = led_curve(drive);
        state += alpha * (power - state);
        model.analog[n] = state;
    }

    /* Measure the signal variance over the data bodies */
    double sum = 0;
    double sum2 = 0;
    double count = 0;
    for (int i = 0; i < model.nframes; i++) {
        frame_t *f = &model.frames[i];
        for (int n = 0; n < f->nsym; n++) {
            int64_t first = f->b + OFS_DATA0 + (int64_t)SYM_LEN * n;
            for (int64_t t = first; t < first + NFFT && t < model.length; t++) {
                sum += model.analog[t];
                sum2 += model.analog[t] * model.analog[t];
                count++;
            }
        }
    }
    double variance = 0;
    if (count > 1) {
        double mean = sum / count;
        variance = sum2 / count - mean * mean;
        model.mean_level = mean;
    }
    if (variance <= 0) {
        variance = drive_sigma() * drive_sigma();
        model.mean_level = led_curve(bias) + 0.1;
    }
    model.mean_level += model.channel.ambient;
    double noise = variance / pow(10.0, model.snr_db / 10.0);
    model.noise_thermal = sqrt(noise * (1.0 - model.channel.shot_fraction));
    model.noise_shot = noise * model.channel.shot_fraction / model.mean_level;

    /* Add ambient light */
    for (int64_t n = 0; n < model.length; n++)
        model.analog[n] += ambient_at(n, phase100, phase120, step_at);
    model.idle_level = led_curve(bias) + model.channel.ambient;

    model.codes = calloc(model.length, sizeof(int16_t));
    model.gain_codes = calloc(model.length, sizeof(uint8_t));
    model.gain_capacity = 64;
    model.gains = calloc(model.gain_capacity, sizeof(gain_event_t));
    model.ngains = 1;
    model.gains[0].first = 0;
    model.gains[0].code = 0;
    model.gain_cursor = 0;
    model.next = 0;
    fixed_reset();
    model.built = 1;
    return (int)model.length;
}

/* TIA gain */
static double tia_gain(int code)
{
    if (model.tia_step_db > 0.0)
        return pow(10.0, (code - UNITY_GAIN_CODE) * model.tia_step_db / 20.0);
    return pow(2.0, (code - UNITY_GAIN_CODE) / GAIN_STEPS_PER_OCTAVE);
}

int pvl_model_inverse_gain_q14(int code)
{
    double value = floor(16384.0 / tia_gain(code & 63) + 0.5);
    return value > 65535.0 ? 65535 : (int)value;
}

int pvl_model_gain_delay(void)
{
    ensure_init();
    return model.gain_delay;
}

void pvl_model_gain_apply(int code, int64_t first_sample)
{
    ensure_init();
    if (!model.built)
        return;
    if (first_sample < model.next) {
        fprintf(stderr, "pvl_model: gain change for sample %lld arrives after sample %lld was sent\n",
                (long long)first_sample, (long long)model.next);
        first_sample = model.next;
    }
    if (model.ngains == model.gain_capacity) {
        model.gain_capacity *= 2;
        model.gains = realloc(model.gains, sizeof(gain_event_t) * model.gain_capacity);
    }
    model.gains[model.ngains].first = first_sample;
    model.gains[model.ngains].code = code & 63;
    model.ngains++;
}

static int gain_at(int64_t n)
{
    int code = 0;
    for (int i = 0; i < model.ngains && model.gains[i].first <= n; i++)
        code = model.gains[i].code;
    return code;
}

int pvl_model_frame_gain(int frame)
{
    ensure_init();
    if (frame < 0 || frame >= MAX_FRAMES)
        return 0;
    return model.frames[frame].gain;
}

/* ADC stream */
int pvl_model_next_adc(void)
{
    ensure_init();
    if (!model.built)
        return 2048;
    int64_t n = model.next++;
    while (model.gain_cursor + 1 < model.ngains && model.gains[model.gain_cursor + 1].first <= n)
        model.gain_cursor++;
    int code = model.gains[model.gain_cursor].code;
    double level = n < model.length ? model.analog[n] : model.idle_level;
    double sigma = sqrt(model.noise_thermal * model.noise_thermal +
                        model.noise_shot * (level > 0 ? level : 0));
    double value = level + sigma * rng_gauss(model.rng);
    double adc = floor(model.channel.adc_scale * tia_gain(code) * value + 0.5);
    if (model.ac_coupled)
        adc = floor(model.channel.adc_scale * tia_gain(code) * (value - model.idle_level) +
                    (ADC_MAX + 1) / 2 + 0.5);
    if (adc < 0)
        adc = 0;
    if (adc > ADC_MAX)
        adc = ADC_MAX;
    if (n < model.length) {
        model.codes[n] = (int16_t)adc;
        model.gain_codes[n] = (uint8_t)code;
    }
    fixed_sample(n, (int)adc, code);
    if ((adc == 0 || adc == ADC_MAX) && n < model.length && !masked(n))
        model.saturated++;
    return (int)adc;
}

int64_t pvl_model_advance(int64_t count)
{
    for (int64_t i = 0; i < count; i++)
        pvl_model_next_adc();
    return model.next;
}

double pvl_model_noise_var(void)
{
    double step = 1.0 / (model.channel.adc_scale * tia_gain(UNITY_GAIN_CODE));
    return model.noise_thermal * model.noise_thermal + model.noise_shot * model.mean_level +
           step * step / 12.0;
}

int64_t pvl_model_sample_index(void)
{
    return model.next;
}

int64_t pvl_model_stream_length(void)
{
    return model.built ? model.length : 0;
}

int pvl_model_codes(int64_t first, int count, int *out)
{
    int copied = 0;
    for (int i = 0; i < count; i++) {
        int64_t n = first + i;
        if (n < 0 || n >= model.next || n >= model.length)
            break;
        out[i] = model.codes[n];
        copied++;
    }
    return copied;
}

/* True events */
static frame_t *frame_of(int frame)
{
    if (!model.built || frame < 0 || frame >= model.nframes)
        return NULL;
    return &model.frames[frame];
}

int pvl_model_num_frames(void)
{
    return model.built ? model.nframes : 0;
}

double pvl_model_true_start(int frame)
{
    frame_t *f = frame_of(frame);
    return f ? f->true_start : 0.0;
}

double pvl_model_sco_ppm(void)
{
    return model.built ? model.sco_ppm : 0.0;
}

double pvl_model_channel_delay(void)
{
    return model.channel_delay;
}

int64_t pvl_model_frame_b(int frame)
{
    frame_t *f = frame_of(frame);
    return f ? f->b : -1;
}

int64_t pvl_model_frame_end(int frame)
{
    frame_t *f = frame_of(frame);
    return f ? f->end : -1;
}

static int64_t tx_body(const frame_t *f, int symbol)
{
    switch (symbol) {
    case PVL_SYM_PREAMBLE:
        return f->tx_b - OFS_PREAMBLE + CP_LEN;
    case PVL_SYM_TRAIN1:
        return f->tx_b;
    case PVL_SYM_TRAIN2:
        return f->tx_b + OFS_TRAIN2;
    case PVL_SYM_HEADER:
        return f->tx_b + OFS_HEADER;
    default:
        return f->tx_b + OFS_DATA0 + (int64_t)SYM_LEN * (symbol - PVL_SYM_DATA0);
    }
}

double pvl_model_symbol_start(int frame, int symbol)
{
    frame_t *f = frame_of(frame);
    if (!f)
        return 0.0;
    return raw_of_tx((double)tx_body(f, symbol) + f->shift) + model.channel_delay;
}

/* Slips minus inserts that a loop tracking the true timing executes before a body */
static int64_t predicted_slips(const frame_t *f, int symbol)
{
    double drift = pvl_model_symbol_start((int)(f - model.frames), symbol) -
                   (double)(f->b + (tx_body(f, symbol) - f->tx_b));
    return (int64_t)floor(drift + 0.5);
}

int64_t pvl_model_slips_before(int frame, int symbol)
{
    frame_t *f = frame_of(frame);
    if (!f || symbol < 0 || symbol >= f->nsym)
        return 0;
    return predicted_slips(f, PVL_SYM_DATA0 + symbol);
}

int64_t pvl_model_eos_sample(int frame, int symbol)
{
    frame_t *f = frame_of(frame);
    if (!f || symbol < 0 || symbol >= f->nsym)
        return -1;
    int64_t slips = predicted_slips(f, PVL_SYM_DATA0 + symbol);

    /* Prefer the boundary that the bit-exact detection found */
    int64_t boundary = f->b;
    int64_t detected;
    int background, fine_gain, ambient;
    if (pvl_model_fixed_frame(frame, &detected, &background, &fine_gain, &ambient) == 0)
        boundary = detected;
    return boundary + OFS_DATA0 + (int64_t)SYM_LEN * symbol + NFFT - 1 - model.backoff + slips +
           LOOKAHEAD;
}

/* Expected outputs */
int64_t pvl_model_frame_header(int frame)
{
    frame_t *f = frame_of(frame);
    return f ? (int64_t)f->header : 0;
}

int pvl_model_frame_field(int frame, int field)
{
    frame_t *f = frame_of(frame);
    if (!f)
        return -1;
    switch (field) {
    case PVL_FIELD_MOD:
        return f->mod;
    case PVL_FIELD_TABLE:
        return f->table;
    case PVL_FIELD_NSYM:
        return f->nsym;
    case PVL_FIELD_SEQ:
        return f->seq;
    case PVL_FIELD_GUARD:
        return f->guard;
    default:
        return -1;
    }
}

int pvl_model_symbol_bits(int frame, int symbol)
{
    frame_t *f = frame_of(frame);
    if (!f || symbol < 0 || symbol >= f->nsym)
        return -1;
    return f->symbol_bits[symbol];
}

static int beats_per_symbol(const frame_t *f)
{
    int bits = f->symbol_bits[0];
    return bits ? (bits + 7) / 8 : 1;
}

int pvl_model_llr_beats(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f)
        return 0;
    return 1 + f->nsym * beats_per_symbol(f);
}

int pvl_model_llr_beat(int frame, int beat, int64_t *data, int *keep,
                       int *user, int *last, int *tx_bits, int *exact)
{
    frame_t *f = frame_of(frame);
    *data = 0;
    *keep = 0;
    *user = 0;
    *last = 0;
    *tx_bits = 0;
    *exact = 0;
    if (!f || beat < 0 || beat >= pvl_model_llr_beats(frame))
        return -1;

    /* Header beat */
    if (beat == 0) {
        *data = (int64_t)f->header;
        *keep = 0xFF;
        *user = 1 << 0;
        *exact = 1;
        return 8;
    }

    /* Data beat */
    int per = beats_per_symbol(f);
    int n = (beat - 1) / per;
    int j = (beat - 1) % per;
    int bits = f->symbol_bits[n];
    int count = bits - 8 * j;
    if (count > 8)
        count = 8;
    if (count < 0)
        count = 0;
    *keep = (1 << count) - 1;
    *user = (n & 0x7FF) << 4;
    if (j == 0)
        *user |= 1 << 1;
    if (j == per - 1)
        *user |= 1 << 2;
    *last = (j == per - 1 && n == f->nsym - 1) ? 1 : 0;
    const uint8_t *source = f->bits + f->bit_offset[n] + 8 * j;
    for (int lane = 0; lane < count; lane++)
        *tx_bits |= source[lane] << lane;

    /* Fill the LLR values where the bit-exact chain covers the frame */
    if (chain_ready_index(frame)) {
        uint64_t packed = 0;
        for (int lane = 0; lane < count; lane++)
            packed |= (uint64_t)(uint8_t)pvl_model_fixed_llr(frame, n, 8 * j + lane) << (8 * lane);
        *data = (int64_t)packed;
        *exact = 1;
    }
    return count;
}

int pvl_model_report_expect(int frame, int *status, int64_t *b,
                            int64_t *header, int *gain_code)
{
    frame_t *f = frame_of(frame);
    if (!f)
        return -1;
    *status = f->hdr_error == PVL_HDR_CRC_ERR     ? 2
              : f->hdr_error == PVL_HDR_FIELD_ERR ? 4
              : f->hdr_error == PVL_HDR_MISSING   ? 2
              : f->hdr_error == PVL_HDR_TIMEOUT   ? 0x40
                                                  : 1;
    *b = f->b;
    *header = f->hdr_error == PVL_HDR_TIMEOUT ? 0 : (int64_t)f->header;

    /* A header slot without a header decodes as whatever the noise gives */
    if (f->hdr_error == PVL_HDR_MISSING) {
        uint64_t decided;
        *header = pvl_model_fixed_header(frame, &decided) ? 0 : (int64_t)decided;
    }
    *gain_code = gain_at(f->b);
    return 0;
}

/*
 * Mean Farrow error per subcarrier over |d| <= 1/16, from the response table
 * that the coefficient script writes. Decisions on SCO frames add it as noise,
 * because the design leaves this error near 0.5 fs.
 */
static double farrow_error[NHALF];
static int farrow_loaded;

static void load_farrow_error(void)
{
    if (farrow_loaded)
        return;
    farrow_loaded = 1;
    char path[8192];
    snprintf(path, sizeof(path), "%s", __FILE__);
    char *slash = strrchr(path, '/');
    FILE *file = NULL;
    if (slash) {
        strcpy(slash, "/../tests/cases/farrow_response.txt");
        file = fopen(path, "r");
    }
    if (!file)
        file = fopen("dv/tests/cases/farrow_response.txt", "r");
    if (!file)
        return;
    char line[256];
    while (fgets(line, sizeof(line), file)) {
        int k;
        double worst, mean;
        if (line[0] != '#' && sscanf(line, "%d %lf %lf", &k, &worst, &mean) == 3 && k > 0 &&
            k < NHALF)
            farrow_error[k] = pow(10.0, mean / 10.0);
    }
    fclose(file);
}

/* Double-precision receiver */
static double inverse_curve(double power)
{
    double c = model.channel.led_curve;
    if (c == 0)
        return power;

    /* Extend the curve beyond the drive range with its end slopes */
    if (power < 0)
        return power / (1.0 + c);
    if (power > 1)
        return 1.0 + (power - 1.0) / (1.0 - c);
    double root = (1.0 + c) * (1.0 + c) - 4.0 * c * power;
    return ((1.0 + c) - sqrt(root > 0 ? root : 0)) / (2.0 * c);
}

/*
 * Resampling matrix of the double-precision path. A window of raw samples
 * that spans a time-scaled periodic body mixes neighbouring subcarriers, so
 * the path solves for the transmitted-time bins exactly instead of
 * interpolating, which no short interpolator can do near 0.5 fs.
 */
static struct {
    double ratio;
    int ready;
    double *lu;
    int *pivot;
} resample;

static cplx kernel(double x)
{
    double nearest = floor(x / NFFT + 0.5) * NFFT;
    if (fabs(x - nearest) < 1e-12)
        return NFFT;
    cplx num = 1.0 - cexp(I * 2.0 * M_PI * x);
    cplx den = 1.0 - cexp(I * 2.0 * M_PI * x / NFFT);
    return num / den;
}

static int prepare_resample(void)
{
    int size = 2 * (NHALF - 1);
    if (resample.ready && resample.ratio == model.ratio)
        return 0;
    free(resample.lu);
    free(resample.pivot);
    resample.lu = malloc(sizeof(double) * size * size);
    resample.pivot = malloc(sizeof(int) * size);
    double *a = resample.lu;
    double r = model.ratio;

    /* Fill the real map from (Re u, Im u) to (Re Y, Im Y) */
    for (int m = 1; m < NHALF; m++) {
        for (int k = 1; k < NHALF; k++) {
            cplx k1 = kernel(m * r - k) / NFFT;
            cplx k2 = kernel(-m * r - k) / NFFT;
            cplx col_re = k1 + k2;
            cplx col_im = I * (k1 - k2);
            int row = k - 1;
            int col = m - 1;
            a[(size_t)row * size + col] = creal(col_re);
            a[(size_t)(row + NHALF - 1) * size + col] = cimag(col_re);
            a[(size_t)row * size + col + NHALF - 1] = creal(col_im);
            a[(size_t)(row + NHALF - 1) * size + col + NHALF - 1] = cimag(col_im);
        }
    }

    /* Factor with partial pivoting */
    for (int c = 0; c < size; c++) {
        int best = c;
        for (int i = c + 1; i < size; i++)
            if (fabs(a[(size_t)i * size + c]) > fabs(a[(size_t)best * size + c]))
                best = i;
        resample.pivot[c] = best;
        if (best != c)
            for (int j = 0; j < size; j++) {
                double t = a[(size_t)c * size + j];
                a[(size_t)c * size + j] = a[(size_t)best * size + j];
                a[(size_t)best * size + j] = t;
            }
        double diag = a[(size_t)c * size + c];
        for (int i = c + 1; i < size; i++) {
            double factor = a[(size_t)i * size + c] / diag;
            a[(size_t)i * size + c] = factor;
            if (factor == 0)
                continue;
            double *ri = a + (size_t)i * size;
            const double *rc = a + (size_t)c * size;
            for (int j = c + 1; j < size; j++)
                ri[j] -= factor * rc[j];
        }
    }
    resample.ratio = model.ratio;
    resample.ready = 1;
    return 0;
}

static void solve_resample(double *b)
{
    int size = 2 * (NHALF - 1);
    const double *a = resample.lu;
    for (int c = 0; c < size; c++) {
        int p = resample.pivot[c];
        if (p != c) {
            double t = b[c];
            b[c] = b[p];
            b[p] = t;
        }
        for (int i = c + 1; i < size; i++)
            b[i] -= a[(size_t)i * size + c] * b[c];
    }
    for (int i = size - 1; i >= 0; i--) {
        double sum = b[i];
        for (int j = i + 1; j < size; j++)
            sum -= a[(size_t)i * size + j] * b[j];
        b[i] = sum / a[(size_t)i * size + i];
    }
}

static int symbol_bins(const frame_t *f, int symbol, const double *linear,
                       int64_t base, cplx *out, double *variance)
{
    double start = raw_of_tx((double)tx_body(f, symbol) + f->shift);
    double ratio = model.ratio;

    /* Place the body from the detected boundary and fine offset instead */
    if (model.rx_detected) {
        int frame = (int)(f - model.frames);
        int64_t boundary;
        int background, fine_gain, ambient, fine;
        if (pvl_model_fixed_frame(frame, &boundary, &background, &fine_gain, &ambient) ||
            pvl_model_fixed_fine(frame, &fine))
            return -1;
        start = (double)boundary + fine / 64.0 + (double)(tx_body(f, symbol) - f->tx_b);
        ratio = 1.0;
    }
    int64_t window = (int64_t)floor(start + 0.5) - model.backoff;
    double delta = start - (double)window;
    if (window - base < 0 || window + NFFT > model.next)
        return -1;
    cplx x[NFFT];
    double sum = 0, square = 0;
    for (int t = 0; t < NFFT; t++) {
        x[t] = linear[window - base + t];
        sum += linear[window - base + t];
        square += linear[window - base + t] * linear[window - base + t];
    }
    *variance = square / NFFT - (sum / NFFT) * (sum / NFFT);
    fft_complex(x, NFFT, 0);

    /* Undo the time scale of the window */
    out[0] = x[0];
    if (ratio != 1.0) {
        double b[2 * (NHALF - 1)];
        prepare_resample();
        for (int k = 1; k < NHALF; k++) {
            b[k - 1] = creal(x[k]);
            b[k - 1 + NHALF - 1] = cimag(x[k]);
        }
        solve_resample(b);
        for (int k = 1; k < NHALF; k++)
            x[k] = b[k - 1] + I * b[k - 1 + NHALF - 1];
    }

    /* Undo the bulk delay */
    for (int k = 1; k < NHALF; k++)
        out[k] = x[k] * cexp(I * 2.0 * M_PI * k * delta * ratio / NFFT);
    return 0;
}

/*
 * Pilot gain and slope of a data symbol as the channel estimator specifies
 * them, in double precision: the slope from the pilot pairs 256 subcarriers
 * apart and the gain from pilots 0 to 13 after derotation.
 */
static void rx_pilot_estimate(const cplx *h, const cplx *y, const cplx *x, cplx *gain,
                              double *slope)
{
    cplx z[NUM_PILOTS];
    double energy = 0;
    for (int m = 0; m < NUM_PILOTS; m++) {
        int k = 17 + 32 * m;
        z[m] = y[k] * conj(x[k]) * conj(h[k]);
        if (m < 14)
            energy += creal(h[k] * conj(h[k]));
    }
    cplx lag = 0;
    for (int m = 8; m < 14; m++)
        lag += z[m] * conj(z[m - 8]);
    *slope = carg(lag) / 256.0;
    cplx sum = 0;
    for (int m = 0; m < 14; m++)
        sum += z[m] * cexp(-I * *slope * (17 + 32 * m));
    *gain = energy > 0 ? sum / energy : 1.0;
}

/*
 * Drive sigma of a data symbol as the clip unit estimates it, in double
 * precision: the window variance less the noise, times the inverse power
 * gain of the first eight active subcarriers, then referred from the
 * clipped drive back to sigma in one first-order step.
 */
static double rx_clip_sigma(const frame_t *f, double window_var)
{
    double noise = 0, all = 0, low = 0;
    int count = 0;
    for (int k = 1; k < NHALF; k++) {
        if (!is_active(k))
            continue;
        double power = creal(f->h[k] * conj(f->h[k]));
        noise += f->noise[k];
        all += power;
        if (count < 8)
            low += power;
        count++;
    }
    if (all <= 0 || low <= 0)
        return drive_sigma() * eq_data_gain();
    double gain = count * low / (8.0 * all);
    if (model.aco)
        gain *= 2.0 * M_PI / (M_PI - 1.0);
    double variance = (window_var - noise / count / NFFT) * gain;
    if (variance <= 0)
        return 0.0;
    double sigma = sqrt(variance);

    /* Ratio of the clipped drive's variance to sigma^2 */
    double ratio;
    if (model.aco) {
        double d = 1.0 / sigma;
        double pdf = exp(-0.5 * d * d) / sqrt(2.0 * M_PI);
        double tail = 0.5 * erfc(d / M_SQRT2);
        double m1 = pdf - d * tail;
        double m2 = (1.0 + d * d) * tail - d * pdf;
        double mean = 1.0 / sqrt(2.0 * M_PI) - m1;
        ratio = (0.5 - m2 - 2.0 * d * m1 - mean * mean) * 2.0 * M_PI / (M_PI - 1.0);
    } else {
        double alpha, clip_var;
        pvl_model_bussgang(0.0, 1.0, 0.5, sigma, &alpha, &clip_var);
        ratio = alpha * alpha + clip_var / (sigma * sigma);
    }
    return sigma * 2.0 / (1.0 + ratio);
}

/* Number of active subcarriers in the smoothing window of subcarrier k */
static int rx_window(int k)
{
    int index = 0, count = 0;
    for (int j = 1; j < k; j++)
        index += is_active(j);
    for (int j = index - model.smooth; j <= index + model.smooth; j++)
        count += j >= 0 && j < active_count();
    return count;
}

static double axis_llrs(int bits, double u, double noise, double *llr)
{
    int m = 1 << bits;
    for (int b = 0; b < bits; b++) {
        double best0 = 1e300;
        double best1 = 1e300;
        for (int i = 0; i < m; i++) {
            int gray = i ^ (i >> 1);
            double level = 2.0 * i - m + 1;
            double d = (u - level) * (u - level);
            if ((gray >> (bits - 1 - b)) & 1) {
                if (d < best1)
                    best1 = d;
            } else if (d < best0) {
                best0 = d;
            }
        }
        llr[b] = (best1 - best0) / noise;
    }
    return 0;
}

int pvl_model_rx_frame(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f)
        return -1;
    if (f->rx_done)
        return 0;
    int64_t pre = f->b - OFS_PREAMBLE;
    int64_t base = pre - CP_LEN - 512 - 64;
    int64_t stop = f->end + 64;
    if (base < 0 || stop > model.next || stop > model.length)
        return -1;

    /* Undo the TIA gain and measure the guard background */
    int64_t span = stop - base;
    double *linear = malloc(sizeof(double) * span);
    for (int64_t i = 0; i < span; i++) {
        int64_t n = base + i;
        linear[i] = model.codes[n] / (model.channel.adc_scale * tia_gain(model.gain_codes[n]));
    }
    double background = 0;
    for (int i = 0; i < 512; i++)
        background += linear[i];
    background /= 512.0;

    /* Linearize the LED and remove the bias */
    double bias = model.aco ? 0.0 : 0.5;
    double ambient = background - led_curve(bias);
    for (int64_t i = 0; i < span; i++)
        linear[i] = inverse_curve(linear[i] - ambient) - bias;

    /* Transform every body */
    free(f->bins);
    f->bins = calloc((size_t)(3 + f->nsym) * NHALF, sizeof(cplx));
    double *window_var = calloc((size_t)(3 + f->nsym), sizeof(double));
    for (int s = 0; s < 3 + f->nsym; s++) {
        if (symbol_bins(f, s, linear, base, f->bins + (size_t)s * NHALF, &window_var[s])) {
            free(window_var);
            free(linear);
            return -1;
        }
    }
    free(linear);

    /* Estimate the channel and noise from the training pair */
    const cplx *y1 = f->bins;
    const cplx *y2 = f->bins + NHALF;
    const cplx *train = f->spec + NHALF;
    double raw_noise[NHALF];
    for (int k = 0; k < NHALF; k++) {
        f->h[k] = 0;
        raw_noise[k] = 0;
        f->noise[k] = 0;
        if (!is_active(k))
            continue;
        f->h[k] = 0.5 * (y1[k] + y2[k]) * train[k];
        cplx d = y1[k] - y2[k];
        raw_noise[k] = 0.5 * creal(d * conj(d));
    }
    /* Smooth H like the estimator: remove the common slope, average adjacent active bins, restore */
    cplx lag = 0;
    for (int k = 33; k < NHALF; k++)
        if (is_active(k) && is_active(k - 32))
            lag += f->h[k] * conj(f->h[k - 32]);
    double slope = carg(lag) / 32.0;
    int active_k[NHALF];
    int na = 0;
    for (int k = 1; k < NHALF; k++)
        if (is_active(k))
            active_k[na++] = k;
    cplx flat[NHALF];
    for (int i = 0; i < na; i++)
        flat[i] = f->h[active_k[i]] * cexp(-I * slope * active_k[i]);
    for (int i = 0; i < na; i++) {
        cplx sum = 0;
        int count = 0;
        for (int j = i - model.smooth; j <= i + model.smooth; j++) {
            if (j >= 0 && j < na) {
                sum += flat[j];
                count++;
            }
        }
        f->h[active_k[i]] = sum / count * cexp(I * slope * active_k[i]);
    }

    for (int k = 0; k < NHALF; k++) {
        if (!is_active(k))
            continue;
        double sum = 0;
        int count = 0;
        for (int j = k - 2 * (1 + model.aco); j <= k + 2 * (1 + model.aco); j++) {
            if (j >= 0 && j < NHALF && is_active(j)) {
                sum += raw_noise[j];
                count++;
            }
        }
        f->noise[k] = sum / count;
    }

    /* Draw the Farrow error from its own generator, so that other draws stay put */
    load_farrow_error();
    uint64_t farrow_rng[4];
    rng_seed(farrow_rng, model.seed * 0xD1B54A32D192ED03ULL + (uint64_t)frame);

    /* Equalize and demap the data symbols, by zero forcing and by MMSE */
    double error = 0;
    double error_mmse = 0;
    double energy = 0;
    double clip_term[NHALF], interp_term[NHALF], estimate_term[NHALF], window[NHALF];
    for (int k = 0; k < NHALF; k++) {
        double noise_term;
        window[k] = rx_window(k);
        eq_snr_terms(k, &clip_term[k], &noise_term, &interp_term[k], &estimate_term[k]);
        f->k_error[k] = 0;
        f->k_count[k] = 0;
        f->k_error_pilot[k] = 0;
        f->k_claim[0][k] = 0;
        f->k_claim[1][k] = 0;
        f->k_common[k] = 0;
    }
    double error_pilot = 0;
    int64_t errors = 0;
    int64_t total = 0;

    /* Mean inverse SNR of the gain's pilots, as the tracking term takes it */
    double pilot_noise = 0, pilot_power = 0;
    for (int m = 0; m < 14; m++) {
        int k = 17 + 32 * m;
        pilot_noise += f->noise[k];
        pilot_power += creal(f->h[k] * conj(f->h[k]));
    }
    double pilot_term = pilot_power > 0 ? pilot_noise / pilot_power : 0.0;
    track_double_t tracker;
    memset(&tracker, 0, sizeof(tracker));
    for (int n = 0; n < f->nsym; n++) {
        const cplx *y = f->bins + (size_t)(3 + n) * NHALF;
        const cplx *x = f->spec + (size_t)(3 + n) * NHALF;
        cplx num = 0;
        double den = 0;
        for (int k = 0; k < NHALF; k++) {
            if (!is_pilot(k))
                continue;
            cplx ref = f->h[k] * x[k];
            num += y[k] * conj(ref);
            den += creal(ref * conj(ref));
        }
        cplx gain = den > 0 ? num / den : 1.0;
        cplx pilot_gain;
        double pilot_slope;
        rx_pilot_estimate(f->h, y, x, &pilot_gain, &pilot_slope);
        double track_gain, track_slope;
        track_double_step(&tracker, n, pilot_gain, pilot_slope, &pilot_gain, &pilot_slope,
                          &track_gain, &track_slope);
        double symbol_alpha, symbol_clip;
        eq_clip_terms(rx_clip_sigma(f, window_var[3 + n]), &symbol_alpha, &symbol_clip);
        const uint8_t *bits = f->bits + f->bit_offset[n];
        for (int k = 0; k < NHALF; k++) {
            int b = bits_on(f, k);
            if (!b)
                continue;
            cplx hk = gain * f->h[k];
            double h2 = creal(hk * conj(hk));
            cplx z = y[k] / hk;
            cplx e = z - x[k];
            error += creal(e * conj(e));
            energy += creal(x[k] * conj(x[k]));

            /* Shrink by the effective SNR, with the measured noise and the modelled terms */
            double inverse_snr = f->noise[k] / (h2 > 0 ? h2 : 1e-30) + clip_term[k] +
                                 interp_term[k] + estimate_term[k];
            cplx em = z / (1.0 + inverse_snr) - x[k];
            error_mmse += creal(em * conj(em));
            f->k_error[k] += creal(e * conj(e));
            f->k_count[k]++;
            f->k_common[k] += e / x[k];

            /* Repeat with the specified pilot gain and slope, and form the specified SNR */
            cplx hp = pilot_gain * f->h[k] * cexp(I * pilot_slope * k);
            cplx ep = y[k] / hp - x[k];
            double hp2 = creal(hp * conj(hp));
            double zf_term = f->noise[k] / (hp2 > 0 ? hp2 : 1e-30);
            error_pilot += creal(ep * conj(ep));
            f->k_error_pilot[k] += creal(ep * conj(ep));
            f->k_claim[0][k] += zf_term;
            f->k_claim[1][k] += zf_term * (1.0 + 1.0 / (2.0 * window[k])) + symbol_clip +
                                interp_term[k] +
                                pilot_term * (track_gain + track_slope * (k - 225.0) * (k - 225.0) / 65536.0);
            double sigma2 = f->noise[k] / (h2 > 0 ? h2 : 1e-30);
            double norm = sqrt(qam_energy(b));
            int bi = (b + 1) / 2;
            int bq = b / 2;
            double llr[10];
            if (model.sco_ppm != 0.0) {
                double spread = sqrt(farrow_error[k] / 2.0);
                z += spread * (rng_gauss(farrow_rng) + I * rng_gauss(farrow_rng));
            }
            axis_llrs(bi, creal(z) * norm, sigma2 * norm * norm, llr);
            if (bq)
                axis_llrs(bq, cimag(z) * norm, sigma2 * norm * norm, llr + bi);
            for (int i = 0; i < b; i++) {
                int decided = llr[i] < 0;
                errors += decided != bits[i];
                total++;
            }
            bits += b;
        }
    }
    free(window_var);
    f->evm_db = energy > 0 ? 10.0 * log10(error / energy) : 0.0;
    f->evm_zf_db = f->evm_db;
    f->evm_mmse_db = energy > 0 ? 10.0 * log10(error_mmse / energy) : 0.0;
    f->evm_pilot_db = energy > 0 ? 10.0 * log10(error_pilot / energy) : 0.0;
    f->bit_errors = errors;
    f->bit_count = total;
    f->ber = total ? (double)errors / (double)total : 0.0;
    f->rx_done = 1;
    return 0;
}

void pvl_model_set_frame_jitter(int on)
{
    ensure_init();
    model.frame_jitter = on ? 1 : 0;
}

void pvl_model_set_rx_timing(int detected)
{
    ensure_init();
    model.rx_detected = detected ? 1 : 0;
    for (int i = 0; i < MAX_FRAMES; i++)
        model.frames[i].rx_done = 0;
}

double pvl_model_rx_evm_db(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f || pvl_model_rx_frame(frame))
        return 0.0;
    return f->evm_db;
}

double pvl_model_rx_ber(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f || pvl_model_rx_frame(frame))
        return -1.0;
    return f->ber;
}

double pvl_model_ber_limit(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f || pvl_model_rx_frame(frame))
        return 1.0;
    if (!f->bit_count)
        return 0.0;
    return 4.0 * f->ber + 2.5 / (double)f->bit_count;
}

int pvl_model_check_hard(int frame)
{
    return pvl_model_ber_limit(frame) < 0.01;
}

int pvl_model_rx_chest(int frame, double *h_re, double *h_im, double *noise)
{
    frame_t *f = frame_of(frame);
    if (!f || pvl_model_rx_frame(frame))
        return -1;
    for (int k = 0; k < NHALF; k++) {
        h_re[k] = creal(f->h[k]);
        h_im[k] = cimag(f->h[k]);
        noise[k] = f->noise[k];
    }
    return 0;
}

int pvl_model_rx_bins(int frame, int symbol, double *re, double *im)
{
    frame_t *f = frame_of(frame);
    if (!f || symbol < 0 || symbol >= 3 + f->nsym || pvl_model_rx_frame(frame))
        return -1;
    for (int k = 0; k < NHALF; k++) {
        re[k] = creal(f->bins[(size_t)symbol * NHALF + k]);
        im[k] = cimag(f->bins[(size_t)symbol * NHALF + k]);
    }
    return 0;
}

int pvl_model_tx_spectrum(int frame, int symbol, double *re, double *im)
{
    frame_t *f = frame_of(frame);
    if (!f || symbol < PVL_SYM_PREAMBLE || symbol >= 3 + f->nsym)
        return -1;
    int index = symbol;
    if (symbol == PVL_SYM_PREAMBLE)
        index = 0;
    else if (symbol == PVL_SYM_TRAIN1 || symbol == PVL_SYM_TRAIN2)
        index = 1;
    for (int k = 0; k < NHALF; k++) {
        re[k] = creal(f->spec[(size_t)index * NHALF + k]);
        im[k] = cimag(f->spec[(size_t)index * NHALF + k]);
    }
    return 0;
}

double pvl_model_tx_scale(int frame, int symbol)
{
    frame_t *f = frame_of(frame);
    if (!f)
        return 0.0;
    return symbol == PVL_SYM_PREAMBLE ? f->scale[0] : f->scale[1];
}

/* Bussgang terms of a Gaussian clipped to [low, high] */
void pvl_model_bussgang(double low, double high, double mean, double sigma,
                        double *alpha, double *clip_var)
{
    double a = (low - mean) / sigma;
    double b = (high - mean) / sigma;
    double cdf_a = 0.5 * erfc(-a / M_SQRT2);
    double cdf_b = 0.5 * erfc(-b / M_SQRT2);
    double pdf_a = isinf(a) ? 0.0 : exp(-0.5 * a * a) / sqrt(2.0 * M_PI);
    double pdf_b = isinf(b) ? 0.0 : exp(-0.5 * b * b) / sqrt(2.0 * M_PI);
    double inside = cdf_b - cdf_a;
    double low_part = isinf(low) ? 0.0 : low * cdf_a;
    double high_part = isinf(high) ? 0.0 : high * (1.0 - cdf_b);
    double low_sq = isinf(low) ? 0.0 : low * low * cdf_a;
    double high_sq = isinf(high) ? 0.0 : high * high * (1.0 - cdf_b);
    double apdf_a = isinf(a) ? 0.0 : a * pdf_a;
    double bpdf_b = isinf(b) ? 0.0 : b * pdf_b;
    double m1 = low_part + high_part + mean * inside + sigma * (pdf_a - pdf_b);
    double m2 = low_sq + high_sq + (mean * mean + sigma * sigma) * inside +
                2.0 * mean * sigma * (pdf_a - pdf_b) + sigma * sigma * (apdf_a - bpdf_b);
    *alpha = inside;
    *clip_var = m2 - m1 * m1 - inside * inside * sigma * sigma;
}

/* Bit-exact coverage table */
int pvl_model_bitexact_unit(int unit)
{
    if (unit < 0 || unit >= UNIT_COUNT)
        return -1;
    return bitexact_units[unit].followed;
}

const char *pvl_model_bitexact_name(int unit)
{
    if (unit < 0 || unit >= UNIT_COUNT)
        return "";
    return bitexact_units[unit].section;
}

const char *pvl_model_bitexact_note(int unit)
{
    if (unit < 0 || unit >= UNIT_COUNT)
        return "";
    return bitexact_units[unit].note;
}

/*
 * Bit-exact AFE front and detection. The state runs on every ADC code the
 * model sends, with the gain code that the TIA applied to it.
 */
#define BLOCK_LEN 64
#define DET_DELAY 512
#define DET_RING 2048
#define XCORR_LEN 128
#define WINDOW_LEN 3264
#define WINDOW_EXTEND 1120
#define PEAK_GUARD 8
#define DECISION_CLOSE 9
#define PEAK_TABLE 8
#define PEAK_IDLE 1120
#define MAX_CANDIDATES 1024

typedef struct {
    int64_t boundary;
    int accepted;
    int background;
    int fine_gain;
    int ambient;
} candidate_t;

static struct {
    int16_t *afe;
    int32_t *block_x;
    uint32_t *block_q;
    uint8_t *block_good;
    int64_t nblocks;
    int64_t block_sum_x;
    int64_t block_sum_q;
    int block_clean;
    int32_t r;
    int32_t e_prev;
    int8_t ring[DET_RING];
    int64_t p;
    int64_t q;
    int64_t energy;
    int64_t e128;
    int32_t corr[DET_RING];
    uint8_t marked[DET_RING];
    uint8_t in_window[DET_RING];
    int sign[XCORR_LEN];
    int trigger;
    int64_t window_end;
    int64_t last_peak;
    int64_t table[PEAK_TABLE];
    int table_count;
    int64_t last_entry;
    int64_t quiet_until;
    int decided;
    int64_t span_limit;
    int span_set;
    int64_t span_move_at;
    int64_t span_move_to;
    int false_alarms;
    int rejects;
    int background;
    int fine_gain;
    int ambient;
    candidate_t candidates[MAX_CANDIDATES];
    int ncandidates;
} fx;

void pvl_model_set_register(int addr, int value)
{
    ensure_init();
    timing_register(addr, value);
    sco_set_register(addr, value);
    switch (addr) {
    case 0x100:
        model.adc_offset = ((value & 0xFFF) ^ 0x800) - 0x800;
        break;
    case 0x104:
        model.gain_delay = value & 0xFF;
        model.settle = (value >> 8) & 0xFF;
        break;
    case 0x114:
        model.det_thresh = value & 0xFFFF;
        model.det_release = (value >> 16) & 0xFFFF;
        break;
    case 0x118:
        model.xcorr_thresh = value & 0xFFFF;
        break;
    case 0x120:
        model.lut_bias = value & 0xFFFF;
        break;
    case 0x124:
        model.fine_ref = value & 0xFFFF;
        break;
    case 0x128:
        model.backoff = value & 0x3F;
        break;
    case 0x008:
        eq_set_register(addr, value);
        if ((value & 4) && model.tia_from < 0)
            model.tia_from = model.next;
        if ((value & 4) && model.ncommits < MAX_COMMITS) {
            model.commit_index[model.ncommits] = model.next;
            model.commit_scale[model.ncommits] = model.llr_scale_shadow;
            model.commit_lut[model.ncommits] = model.lut_en_shadow;
            model.ncommits++;
        }
        model.enable_known = 1;
        if ((value & 1) && model.enable_from < 0)
            model.enable_from = model.next;
        if (!(value & 1))
            model.enable_from = -1;
        break;
    case 0x11C:
        model.lut_en = value & 1;
        model.lut_en_shadow = value & 1;
        break;
    case 0x130:
        model.smooth = value & 7;
        break;
    case 0x138:
        model.bias_reg = ((value & 0xFFFF) ^ 0x8000) - 0x8000;
        break;
    case 0x13C:
        model.llr_scale = value & 0xFFFF;
        model.llr_scale_shadow = value & 0xFFFF;
        break;
    case 0x144:
        model.sco_en = (value >> 1) & 1;
        eq_set_register(addr, value);
        break;
    default:
        eq_set_register(addr, value);
        break;
    }
}

static int64_t rnd_shift(int64_t value, int shift)
{
    return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

static int64_t sat(int64_t value, int bits)
{
    int64_t top = ((int64_t)1 << (bits - 1)) - 1;
    if (value > top)
        return top;
    if (value < -top - 1)
        return -top - 1;
    return value;
}

static int bit_length(uint64_t value)
{
    int length = 0;
    while (value) {
        length++;
        value >>= 1;
    }
    return length;
}

static void fixed_reset(void)
{
    free(fx.afe);
    free(fx.block_x);
    free(fx.block_q);
    free(fx.block_good);
    memset(&fx, 0, sizeof(fx));
    int64_t size = model.length + 1;
    fx.afe = calloc(size, sizeof(int16_t));
    fx.block_x = calloc(size / BLOCK_LEN + 2, sizeof(int32_t));
    fx.block_q = calloc(size / BLOCK_LEN + 2, sizeof(uint32_t));
    fx.block_good = calloc(size / BLOCK_LEN + 2, sizeof(uint8_t));
    fx.block_clean = 1;
    fx.window_end = -1;
    fx.last_peak = -1000;
    fx.quiet_until = -1;
    fx.fine_gain = 0x4000;

    /* Take the correlation signs from the first 128 training body samples */
    cplx train[NHALF];
    uint8_t seq[511];
    double body[NFFT];
    memset(train, 0, sizeof(train));
    pn_sequence(SEED_TRAINING, 511, seq);
    int j = 0;
    for (int k = 1; k < NHALF; k++)
        if (is_active(k))
            train[k] = 1.0 - 2.0 * seq[j++];
    spectrum_to_body(train, 1.0, body);
    for (int t = 0; t < XCORR_LEN; t++)
        fx.sign[t] = body[t] > 0.0 ? 1 : -1;
}

static int masked(int64_t n)
{
    for (int i = model.ngains - 1; i > 0; i--) {
        if (model.gains[i].first <= n)
            return n < model.gains[i].first + model.settle;
    }
    return 0;
}

static int64_t gain_settled_index(int64_t n)
{
    for (int i = model.ngains - 1; i > 0; i--)
        if (model.gains[i].first <= n + model.gain_delay + 1)
            return model.gains[i].first + model.settle;
    return 0;
}

static int fine_gain_of(uint64_t f)
{
    if (f == 0)
        return 0xFFFF;
    int s = 0;
    while (s <= 24 && !((f << s) >= (1ULL << 24) && (f << s) < (1ULL << 26)))
        s += 2;
    uint64_t fn = f << s;
    int64_t v = (int64_t)((fn >> 10) & 0xFFFF);
    int j = (int)((fn >> 20) & 0x3F);
    int64_t y = (int64_t)floor(16384.0 / sqrt((j + 0.5) / 64.0) + 0.5);
    for (int step = 0; step < 2; step++) {
        int64_t p = (v * y) >> 16;
        int64_t q = (p * y) >> 14;
        int64_t w = 49152 - q;
        if (w < 0)
            w = 0;
        y = (y * w) >> 15;
        if (y > 65535)
            y = 65535;
    }
    int64_t product = (int64_t)model.fine_ref * y;
    int m = 15 - s / 2;
    int64_t t = product >> m;
    if (t >= (1 << 17))
        return 0xFFFF;
    int64_t gain = (t + 1) >> 1;
    return gain > 65535 ? 65535 : (int)gain;
}

/* Whether a commit was taken after sample first and up to sample last */
static int commit_within(int64_t first, int64_t last)
{
    for (int i = 0; i < model.ncommits; i++)
        if (model.commit_index[i] > first && model.commit_index[i] <= last)
            return 1;
    return 0;
}

/*
 * Compute the guard background, fine gain and ambient of a boundary accepted at sample n.
 * A group whose blocks do not all carry the epoch of sample n leaves the previous value.
 */
static void frame_levels(candidate_t *c, int64_t n)
{
    int64_t guard_end = (c->boundary - 1216) >= 0 ? (c->boundary - 1216) / BLOCK_LEN : -1;
    int64_t pre_first = (c->boundary - 1088) / BLOCK_LEN;
    int usable = guard_end >= 8 && guard_end <= fx.nblocks &&
                 !commit_within((guard_end - 8) * BLOCK_LEN, n);
    for (int64_t b = guard_end - 8; usable && b < guard_end; b++)
        usable = fx.block_good[b];
    if (usable) {
        int64_t sum = 0;
        for (int64_t b = guard_end - 8; b < guard_end; b++)
            sum += fx.block_x[b];
        fx.background = (int)sat((sum + 16) >> 5, 16);
    }
    usable = pre_first >= 0 && pre_first + 16 <= fx.nblocks &&
             !commit_within(pre_first * BLOCK_LEN, n);
    for (int64_t b = pre_first; usable && b < pre_first + 16; b++)
        usable = fx.block_good[b];
    if (usable) {
        uint64_t f = 0;
        for (int64_t b = pre_first; b < pre_first + 16; b++)
            f += fx.block_q[b];
        fx.fine_gain = fine_gain_of(2 * f);
    }
    if (model.aco)
        fx.ambient = fx.background;
    else
        fx.ambient = (int)sat(rnd_shift((int64_t)fx.background * fx.fine_gain, 14) - model.lut_bias, 16);
    c->background = fx.background;
    c->fine_gain = fx.fine_gain;
    c->ambient = fx.ambient;
}

/* Frame end that the sequencer would set for an accepted boundary */
static int64_t span_end(int64_t boundary)
{
    for (int i = 0; i < model.nframes; i++) {
        frame_t *f = &model.frames[i];
        if (llabs(f->b - boundary) <= 4 && !f->hdr_error)
            return boundary + OFS_DATA0 + (int64_t)SYM_LEN * f->nsym - 64;
    }
    return boundary + 4288;
}

/* Sample at which the latest commit seen by sample n was taken */
static int64_t epoch_change_index(int64_t n)
{
    for (int i = model.ncommits - 1; i >= 0; i--)
        if (model.commit_index[i] <= n)
            return model.commit_index[i];
    return INT64_MIN;
}

static void accept_pair(int64_t boundary, int64_t n)
{
    if (fx.ncandidates >= MAX_CANDIDATES)
        return;
    candidate_t *c = &fx.candidates[fx.ncandidates++];
    memset(c, 0, sizeof(*c));
    c->boundary = boundary;
    int64_t preamble = boundary - OFS_PREAMBLE;
    if (preamble < gain_settled_index(n) || preamble < epoch_change_index(n)) {
        fx.rejects++;
        return;
    }
    if (fx.span_set && fx.span_move_at >= 0 && n >= fx.span_move_at) {
        fx.span_limit = fx.span_move_to;
        fx.span_move_at = -1;
    }
    if (fx.span_set && boundary < fx.span_limit)
        return;
    c->accepted = 1;

    /*
     * Hold the limit at the end of the header body until the header is decided,
     * at the raw sample that the interface specification gives for each build
     */
    fx.span_limit = boundary + 4288;
    fx.span_set = 1;
    fx.span_move_to = span_end(boundary);
    fx.span_move_at = fx.span_move_to != fx.span_limit ? boundary + (model.aco ? 8152 : 8218) : -1;
    frame_levels(c, n);
}

/* Form a peak at mark m, evaluated at sample n = m + 2 */
static void form_peak(int64_t m, int64_t n)
{
    int64_t best = m - 2;
    for (int64_t i = m - 1; i <= m + 2; i++)
        if (i >= 0 && llabs(fx.corr[i % DET_RING]) > llabs(fx.corr[best % DET_RING]))
            best = i;

    /* Drop peaks that follow a decision too closely */
    if (n <= fx.quiet_until)
        return;

    /* Pair with the oldest stored peak 1088 +/- 2 earlier */
    for (int i = 0; i < fx.table_count; i++) {
        int64_t gap = (best - fx.table[i]) & 0xFFFF;
        if (gap >= 1086 && gap <= 1090) {
            accept_pair(fx.table[i] - (XCORR_LEN - 1), n);
            fx.table_count = 0;
            fx.quiet_until = n + PEAK_GUARD;
            if (fx.window_end >= 0) {
                fx.window_end = n + DECISION_CLOSE;
                fx.decided = 1;
            }
            return;
        }
    }
    if (fx.in_window[m % DET_RING]) {
        if (fx.table_count == PEAK_TABLE) {
            memmove(fx.table, fx.table + 1, sizeof(int64_t) * (PEAK_TABLE - 1));
            fx.table_count--;
        }
        fx.table[fx.table_count++] = best;
        fx.last_entry = n;
        if (fx.window_end < n + PEAK_GUARD + WINDOW_EXTEND)
            fx.window_end = n + PEAK_GUARD + WINDOW_EXTEND;
    }
}

static void fixed_sample(int64_t n, int code, int gain)
{
    if (n >= model.length)
        return;

    /* Convert the code */
    int64_t c = (code - 2048) - model.adc_offset;
    int64_t inverse = model.tia_from >= 0 && n >= model.tia_from ? pvl_model_inverse_gain_q14(gain)
                                                                  : 0x4000;
    if (!model.enable_known)
        inverse = pvl_model_inverse_gain_q14(gain);
    int64_t x = sat(rnd_shift(c * inverse, 12), 16);
    fx.afe[n] = (int16_t)x;

    /* Accumulate the block history */
    fx.block_sum_x += x;
    fx.block_sum_q += (x * x) >> 13;
    if (masked(n))
        fx.block_clean = 0;
    if ((n + 1) % BLOCK_LEN == 0) {
        int64_t b = n / BLOCK_LEN;
        fx.block_x[b] = (int32_t)(fx.block_sum_x >> 4);
        fx.block_q[b] = (uint32_t)(fx.block_sum_q >> 4);
        fx.block_good[b] = (uint8_t)fx.block_clean;
        fx.nblocks = b + 1;
        fx.block_sum_x = 0;
        fx.block_sum_q = 0;
        fx.block_clean = 1;
    }

    /* Remove the running background for detection */
    int64_t d = x - (fx.r >> 6);
    int32_t e = (int32_t)((x << 6) - fx.r);
    int64_t r = fx.r + (fx.e_prev >> 10);
    r &= (1 << 22) - 1;
    if (r & (1 << 21))
        r -= 1 << 22;
    fx.r = (int32_t)r;
    fx.e_prev = e;
    int det = (int)sat(rnd_shift(d, 6), 8);
    if (det == -128)
        det = -127;

    /* Update the correlation sums */
    int slot = (int)(n % DET_RING);
    fx.ring[slot] = (int8_t)det;
#define DET_AT(i) ((i) >= 0 ? (int64_t)fx.ring[(i) % DET_RING] : 0)
    fx.p += (int64_t)det * DET_AT(n - DET_DELAY) - DET_AT(n - DET_DELAY) * DET_AT(n - 2 * DET_DELAY);
    fx.q += (int64_t)det * DET_AT(n - DET_DELAY / 2) -
            DET_AT(n - DET_DELAY) * DET_AT(n - DET_DELAY - DET_DELAY / 2);
    fx.energy += (int64_t)det * det - DET_AT(n - 2 * DET_DELAY) * DET_AT(n - 2 * DET_DELAY);
    fx.e128 += (int64_t)det * det - DET_AT(n - XCORR_LEN) * DET_AT(n - XCORR_LEN);
    int64_t corr = 0;
    for (int t = 0; t < XCORR_LEN; t++)
        corr += fx.sign[t] * DET_AT(n - (XCORR_LEN - 1) + t);
#undef DET_AT
    fx.corr[slot] = (int32_t)corr;
    int64_t e_shift = fx.e128 >> 5;
    fx.marked[slot] = corr > 0 && e_shift != 0 &&
                      corr * corr >= ((int64_t)model.xcorr_thresh * e_shift) >> 4;

    /* Run the trigger with hysteresis */
    int shift = bit_length((uint64_t)fx.energy) - 15;
    if (shift < 0)
        shift = 0;
    int64_t pn = sat(fx.p >> shift, 15);
    if (pn < -16383)
        pn = -16383;
    int64_t rn = fx.energy >> shift;
    int64_t aq = (pn * pn) >> 12;
    int64_t bq = (rn * rn) >> 14;
    int previous = fx.trigger;

    /* Gate out a decaying offset, which repeats at half the lag as well */
    int gate = fx.q < (fx.p >> 2);
    if (gate && bq != 0 && aq * 65536 >= (int64_t)model.det_thresh * bq)
        fx.trigger = 1;
    else if (bq == 0 || aq * 65536 < (int64_t)model.det_release * bq)
        fx.trigger = 0;
    int enabled = model.enable_from < 0 ? 0 : n >= model.enable_from;
    if (!model.enable_known)
        enabled = 1;
    if (fx.trigger && !previous && enabled) {
        fx.window_end = n + WINDOW_LEN;
        fx.decided = 0;
    }
    fx.in_window[slot] = fx.window_end > n;

    /* Form peaks two samples late, once their neighbours are known */
    int64_t m = n - 2;
    if (fx.table_count && n - fx.last_entry >= PEAK_IDLE)
        fx.table_count = 0;
    if (m >= 0 && fx.marked[m % DET_RING] && m - fx.last_peak > 4) {
        fx.last_peak = m;
        form_peak(m, n);
    }
    if (fx.window_end >= 0 && fx.window_end == n) {
        if (!fx.decided)
            fx.false_alarms++;
        fx.window_end = -1;
        fx.decided = 0;
    }
}

int pvl_model_fixed_frame(int frame, int64_t *boundary, int *background, int *fine_gain,
                          int *ambient)
{
    frame_t *f = frame_of(frame);
    if (!f)
        return -1;
    for (int i = 0; i < fx.ncandidates; i++) {
        candidate_t *c = &fx.candidates[i];
        if (c->accepted && llabs(c->boundary - f->b) <= 4) {
            *boundary = c->boundary;
            *background = c->background;
            *fine_gain = c->fine_gain;
            *ambient = c->ambient;
            return 0;
        }
    }
    return -1;
}

int64_t pvl_model_saturated_total(void)
{
    return model.saturated;
}

int pvl_model_saturated_frame(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f)
        return -1;
    int count = 0;
    for (int64_t n = f->b - OFS_PREAMBLE; n < f->end && n < model.next && n < model.length; n++)
        count += model.codes[n] == 0 || model.codes[n] == ADC_MAX;
    return count;
}

int pvl_model_fixed_candidates(void)
{
    int count = 0;
    for (int i = 0; i < fx.ncandidates; i++)
        count += fx.candidates[i].accepted;
    return count;
}

int pvl_model_fixed_false_alarms(void)
{
    return fx.false_alarms;
}

int pvl_model_fixed_rejects(void)
{
    return fx.rejects;
}

int pvl_model_afe_samples(int64_t first, int count, int *out)
{
    int copied = 0;
    for (int i = 0; i < count; i++) {
        int64_t n = first + i;
        if (n < 0 || n >= model.next || n >= model.length)
            break;
        out[i] = fx.afe[n];
        copied++;
    }
    return copied;
}

/* Bit-exact shared pieces: reciprocal, CORDIC and sine table */
static int64_t rnd_any(int64_t value, int shift)
{
    if (shift > 0)
        return rnd_shift(value, shift);
    return value * ((int64_t)1 << -shift);
}

static int64_t usat(int64_t value, int bits)
{
    int64_t top = ((int64_t)1 << bits) - 1;
    return value < 0 ? 0 : value > top ? top : value;
}

static void fx_recip(int64_t v, int *shift, int64_t *recip)
{
    int s = bit_length((uint64_t)v) - 1;
    int64_t mant = (v << (23 - s)) & 0xFFFFFF;
    int64_t x = mant >> 5;
    int i = (int)((mant >> 15) & 0xFF);
    int64_t y0 = (int64_t)floor(4096.0 / (1.0 + (i + 0.5) / 256.0) + 0.5);
    int64_t p = x * y0;
    int64_t e = ((~p) >> 12) & 0x7FFFF;
    int64_t q = y0 * e;
    int64_t r = (q + (1 << 14)) >> 15;
    *shift = s;
    *recip = r > 0x8000 ? 0x8000 : r;
}

static int sign_run(int64_t v)
{
    int sign = (int)((v >> 15) & 1);
    int count = 0;
    for (int b = 14; b >= 0 && (int)((v >> b) & 1) == sign; b--)
        count++;
    return count;
}

static int fx_cordic(int64_t x, int64_t y)
{
    static const int64_t table[16] = {262144, 154753, 81767, 41506, 20834, 10427, 5215, 2608,
                                      1304,   652,    326,   163,   81,    41,    20,    10};
    int s = sign_run(x) < sign_run(y) ? sign_run(x) : sign_run(y);
    int64_t xs = sat(x * ((int64_t)1 << s), 16);
    int64_t ys = sat(y * ((int64_t)1 << s), 16);
    int64_t bx, by, z;
    if (xs >= 0) {
        bx = xs;
        by = ys;
        z = 0;
    } else if (ys >= 0) {
        bx = ys;
        by = -xs;
        z = 1 << 19;
    } else {
        bx = -ys;
        by = xs;
        z = -(1 << 19);
    }
    bx *= 32;
    by *= 32;
    for (int i = 0; i < 16; i++) {
        int64_t nx, ny;
        if (by >= 0) {
            nx = bx + (by >> i);
            ny = by - (bx >> i);
            z += table[i];
        } else {
            nx = bx - (by >> i);
            ny = by + (bx >> i);
            z -= table[i];
        }
        bx = nx;
        by = ny;
    }
    int64_t angle = ((z + 16) >> 5) & 0xFFFF;
    return (int)(angle >= 32768 ? angle - 65536 : angle);
}

static void fx_sincos(int64_t angle, int64_t *sine, int64_t *cosine)
{
    static int64_t tab[513];
    static int64_t slope[513];
    static int ready;
    if (!ready) {
        for (int j = 0; j <= 512; j++) {
            tab[j] = (int64_t)floor(65536.0 * sin(j * M_PI / 1024.0) + 0.5);
            slope[j] = (int64_t)floor(16777216.0 * (M_PI / 32768.0) * sin(j * M_PI / 1024.0) + 0.5);
        }
        ready = 1;
    }
    int64_t a = angle & 0xFFFF;
    int quadrant = (int)(a >> 14);
    int c = (int)((a >> 5) & 0x1FF);
    int64_t f = a & 31;
    int64_t s = (tab[c] * 256 + f * slope[512 - c] + 512) >> 10;
    int64_t k = (tab[512 - c] * 256 - f * slope[c] + 512) >> 10;
    switch (quadrant) {
    case 0:
        *sine = s;
        *cosine = k;
        break;
    case 1:
        *sine = k;
        *cosine = -s;
        break;
    case 2:
        *sine = -s;
        *cosine = -k;
        break;
    default:
        *sine = -k;
        *cosine = s;
        break;
    }
}

typedef struct {
    int64_t re;
    int64_t im;
} ival_t;

static ival_t fx_rot(ival_t v, int64_t phi)
{
    int64_t sn, cs;
    fx_sincos(phi, &sn, &cs);
    ival_t out;
    out.re = sat(rnd_shift(v.re * cs - v.im * sn, 14), 16);
    out.im = sat(rnd_shift(v.re * sn + v.im * cs, 14), 16);
    return out;
}

static uint64_t ones(int64_t v)
{
    return (uint64_t)(v < 0 ? -1 - v : v);
}

static int fx_angle(ival_t z)
{
    uint64_t mag = ones(z.re) | ones(z.im);
    if (z.re == 0 && z.im == 0)
        return 0;
    int u = bit_length(mag) - 15;
    if (u < 0)
        u = 0;
    return fx_cordic(z.re >> u, z.im >> u);
}

static int64_t wrap16(int64_t value)
{
    value &= 0xFFFF;
    return value >= 32768 ? value - 65536 : value;
}

/* Bit-exact FFT of one centred body, bins 1 to 511 */
static void fft_twiddle(int m, int64_t *c, int64_t *s)
{
    static int64_t q[257];
    static int ready;
    if (!ready) {
        for (int i = 0; i <= 256; i++)
            q[i] = (int64_t)floor(16384.0 * cos(M_PI * i / 512.0) + 0.5);
        ready = 1;
    }
    int i = m % 256;
    switch ((m / 256) & 3) {
    case 0:
        *c = q[i];
        *s = q[256 - i];
        break;
    case 1:
        *c = -q[256 - i];
        *s = q[i];
        break;
    case 2:
        *c = -q[i];
        *s = -q[256 - i];
        break;
    default:
        *c = q[256 - i];
        *s = -q[i];
        break;
    }
}

static ival_t fft_rot(ival_t a, int m)
{
    int64_t c, s;
    fft_twiddle(m, &c, &s);
    int64_t tr = ((a.re * c) >> 12) + ((a.im * s) >> 12);
    int64_t ti = ((a.im * c) >> 12) - ((a.re * s) >> 12);
    ival_t out = {rnd_shift(tr, 2), rnd_shift(ti, 2)};
    return out;
}

void pvl_model_fft_fixed(const int *x, int *out_re, int *out_im)
{
    ival_t a[NHALF];
    for (int m = 0; m < NHALF; m++) {
        a[m].re = x[2 * m];
        a[m].im = x[2 * m + 1];
    }

    /* Run the nine radix-2^2 stages */
    for (int stage = 1; stage <= 9; stage++) {
        int h = 1 << (9 - stage);
        for (int n = 0; n < NHALF; n++) {
            if (n & h)
                continue;
            ival_t u = a[n];
            ival_t v = a[n + h];
            if (stage % 2 == 0 && (n & (2 * h))) {
                int64_t t = v.re;
                v.re = v.im;
                v.im = -t;
            }
            if (stage <= 4) {
                a[n].re = u.re + v.re;
                a[n].im = u.im + v.im;
                a[n + h].re = u.re - v.re;
                a[n + h].im = u.im - v.im;
            } else {
                a[n].re = rnd_shift(u.re + v.re, 1);
                a[n].im = rnd_shift(u.im + v.im, 1);
                a[n + h].re = rnd_shift(u.re - v.re, 1);
                a[n + h].im = rnd_shift(u.im - v.im, 1);
            }
        }
        if (stage % 2 == 0) {
            static const int order[4] = {0, 2, 1, 3};
            for (int n = 0; n < NHALF; n++) {
                int q = (n % (4 * h)) / h;
                int m = (256 / h) * (n % h) * order[q];
                a[n] = fft_rot(a[n], m);
            }
        }
    }

    /* Reorder with 18-bit saturation */
    ival_t zs[NHALF];
    for (int n = 0; n < NHALF; n++) {
        int r = 0;
        for (int b = 0; b < 9; b++)
            if (n & (1 << b))
                r |= 1 << (8 - b);
        zs[r].re = sat(a[n].re, 18);
        zs[r].im = sat(a[n].im, 18);
    }

    /* Split the real-input bins */
    out_re[0] = 0;
    out_im[0] = 0;
    for (int k = 1; k < NHALF; k++) {
        ival_t pa = zs[k];
        ival_t pb = zs[NHALF - k];
        int64_t sr = pa.re + pb.re;
        int64_t si = pa.im - pb.im;
        int64_t dr = pa.re - pb.re;
        int64_t di = pa.im + pb.im;
        int64_t c, s;
        fft_twiddle(k, &c, &s);
        int64_t tr = ((dr * c) >> 12) + ((di * s) >> 12);
        int64_t ti = ((di * c) >> 12) - ((dr * s) >> 12);
        out_re[k] = (int)sat((4 * sr + ti + 4) >> 3, 16);
        out_im[k] = (int)sat((4 * si - tr + 4) >> 3, 16);
    }
}

/* Bit-exact demapper of one group */
static const struct {
    int f;
    int64_t c;
    int ge;
    int64_t gm;
    int64_t pa;
} demap_constants[11] = {
    {0, 0, 0, 0, 0},
    {12, 32768, 27, 32768, 1048576}, {11, 23170, 27, 32768, 741455},
    {10, 20066, 28, 43691, 428079},  {10, 25905, 29, 52429, 331589},
    {9, 20886, 29, 40330, 205643},   {9, 26545, 30, 49932, 161799},
    {8, 21085, 30, 39569, 101847},   {8, 26703, 31, 49345, 80422},
    {7, 21135, 31, 39383, 50804},    {7, 26742, 32, 49200, 40152},
};

static int demap_axis(int b, int m, int64_t x, int64_t weight, int h, int8_t *llr, int64_t *level)
{
    int f = demap_constants[b].f;
    int levels = 1 << m;
    int64_t y = sat(rnd_shift(x * demap_constants[b].c, 15), 16);
    int64_t i = (y + ((int64_t)1 << (m + f))) >> (f + 1);
    if (i < 0)
        i = 0;
    if (i > levels - 1)
        i = levels - 1;
    *level = 2 * i - levels + 1;
    for (int l = 0; l < m; l++) {
        int p = m - 1 - l;
        int bit_p = (int)((i >> p) & 1);
        int bit_up = p + 1 < m ? (int)((i >> (p + 1)) & 1) : 0;
        int v = bit_p ^ bit_up;
        int64_t high = (i >> (p + 1)) << (p + 1);
        int64_t o = bit_p ? high | (((int64_t)1 << p) - 1) : high | ((int64_t)1 << p);
        int64_t n = i - o;
        int64_t mid = (2 * i - levels + 1) + (2 * o - levels + 1);
        int64_t t = 2 * y - mid * ((int64_t)1 << f);
        int64_t d = v ? -(n * t) : n * t;
        int64_t value = sat(rnd_any(weight * d, h), 8);
        if (value < -127)
            value = -127;
        llr[l] = (int8_t)value;
    }
    return m;
}

static int demap_group(int b, int64_t x_re, int64_t x_im, int64_t snr, int8_t *llr,
                       int64_t *energy)
{
    int mi = (b + 1) / 2;
    int mq = b / 2;
    int64_t weight;
    int h;
    eq_weight(snr, model.llr_scale, demap_constants[b].gm, demap_constants[b].ge, &weight, &h);
    int64_t level_i = 0;
    int64_t level_q = 0;
    demap_axis(b, mi, x_re, weight, h, llr, &level_i);
    if (mq)
        demap_axis(b, mq, x_im, weight, h, llr + mi, &level_q);

    /* Error energy against the decided point, in 2^-32 units */
    int64_t point_i = rnd_shift(level_i * demap_constants[b].pa, 4);
    int64_t point_q = mq ? rnd_shift(level_q * demap_constants[b].pa, 4) : 0;
    int64_t ei = llabs(16 * x_re - point_i);
    int64_t eq = llabs(16 * x_im - point_q);
    if (ei > 262144)
        ei = 262144;
    if (eq > 262144)
        eq = 262144;
    *energy = ei * ei + eq * eq;
    return b;
}

/* Bit-exact receive chain from the AFE samples to the LLRs */
static ival_t cmul(ival_t a, ival_t b)
{
    ival_t out = {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
    return out;
}

static ival_t cconj(ival_t a)
{
    ival_t out = {a.re, -a.im};
    return out;
}

/*
 * LED post-distortion of one frame. Each body sample takes the background
 * entry whose index it has reached, as the LUT queue activates them.
 */
#define LUT_ENTRIES 1024

static int64_t lut_clamp_count;

static int chain_ready(frame_t *f);

static struct {
    int64_t index[MAX_NSYM + 1];
    int64_t background[MAX_NSYM + 1];
    int count;
    int64_t fine_gain;
} lutp;

static int64_t body_mean(int64_t first)
{
    int64_t sum = 0;
    for (int run = 0; run < 16; run++) {
        int64_t run_sum = 0;
        for (int t = 0; t < 64; t++)
            run_sum += fx.afe[first + 64 * run + t];
        sum += run_sum >> 4;
    }
    return sat((sum + 32) >> 6, 16);
}

static void lut_frame(int64_t boundary, int background, int fine_gain, int nsym)
{
    int64_t header_mean = body_mean(boundary + OFS_HEADER);
    lutp.index[0] = model.preamble_fit ? boundary - OFS_PREAMBLE : boundary - 64;
    lutp.background[0] = background;
    for (int n = 0; n < nsym; n++) {
        lutp.index[n + 1] = boundary + 4288 + (int64_t)SYM_LEN * n;
        lutp.background[n + 1] =
            sat(background + body_mean(boundary + OFS_DATA0 + (int64_t)SYM_LEN * n) - header_mean, 16);
    }
    lutp.count = nsym + 1;
    lutp.fine_gain = fine_gain;
}

/*
 * Inverse LED table. Index i holds LED power (i - LUT_ZERO) / LUT_SPAN, so the
 * ACO table keeps 64 entries below the dark level for noise and ambient error.
 * The value is the drive relative to the bias point, 16384 per unit of drive.
 */
#define LUT_SPAN 512
#define LUT_OUT_SCALE 16384.0

static int lut_zero(void)
{
    return model.aco ? 64 : 0;
}

static double drive_bias(void)
{
    return model.aco ? 0.0 : 0.5;
}

static int64_t lut_inverse_value(int index)
{
    double power = (double)(index - lut_zero()) / LUT_SPAN;
    double drive = inverse_curve(power) - drive_bias();
    return sat((int64_t)floor(LUT_OUT_SCALE * drive + 0.5), 16);
}

void pvl_model_set_lut_curve(int inverse)
{
    ensure_init();
    model.lut_curve = inverse ? 1 : 0;
}

int pvl_model_lut_bias(void)
{
    ensure_init();
    double power = led_curve(drive_bias());
    return (int)floor(64.0 * (lut_zero() + LUT_SPAN * power) + 0.5);
}

/* Choose FINE_REF so that the preamble of a frame lands on the table's power scale */
int pvl_model_lut_fine_ref(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f)
        return -1;
    double sum = 0;
    int count = 0;
    for (int64_t n = f->b - 1088; n < f->b - 64; n++) {
        if (n < 0 || n >= model.length)
            continue;
        sum += model.analog[n] * model.analog[n];
        count++;
    }
    if (!count)
        return -1;
    double rms = sqrt(sum / count + pvl_model_noise_var());
    double value = floor(64.0 * LUT_SPAN * rms + 0.5);
    return value > 65535.0 ? 65535 : (int)value;
}

int pvl_model_lut_word(int index)
{
    if (model.lut_curve) {
        int64_t value = lut_inverse_value(index);
        int64_t slope = sat(lut_inverse_value(index + 1) - value, 16);
        return (int)(((uint32_t)(slope & 0xFFFF) << 16) | ((uint32_t)value & 0xFFFF));
    }

    /* Program an identity curve: the output is the scaled sample around the bias point */
    int64_t value = sat((int64_t)index * 64 - model.lut_bias, 16);
    return (int)(((uint32_t)64 << 16) | ((uint32_t)value & 0xFFFF));
}

int64_t pvl_model_lut_clamped(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f || !chain_ready(f) || f->lut_on != 1)
        return -1;
    return f->lut_clamped;
}

int pvl_model_lut_on(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f || !chain_ready(f))
        return -1;
    return f->lut_on;
}

static int64_t lut_sample(int64_t n)
{
    int64_t background = 0;
    for (int i = 0; i < lutp.count && lutp.index[i] <= n; i++)
        background = lutp.background[i];
    int64_t t = fx.afe[n] - background;
    int64_t p = rnd_shift(t * lutp.fine_gain, 14);
    int64_t u = p + model.lut_bias;
    if (u < 0 || u > 65535)
        lut_clamp_count++;
    u = u < 0 ? 0 : u > 65535 ? 65535 : u;
    int word = pvl_model_lut_word((int)(u >> 6));
    int64_t value = (int16_t)(word & 0xFFFF);
    int64_t slope = (int16_t)((word >> 16) & 0xFFFF);
    return sat(value + rnd_shift(slope * (u & 63), 6), 16);
}

static int chain_symbol(int64_t start, int64_t bias, int64_t *mean, int64_t *variance,
                        ival_t *bins)
{
    int x[NFFT];
    int re[NHALF];
    int im[NHALF];
    int64_t sum = 0;
    int64_t square = 0;
    for (int j = 0; j < NFFT; j++) {
        int64_t sample = model.lut_en ? lut_sample(start + j) : fx.afe[start + j];
        sum += sample;
        square += sample * sample;
        x[j] = (int)sat(sample - bias, 16);
    }
    *mean = rnd_shift(sum, 10);
    *variance = rnd_shift(square, 10) - *mean * *mean;
    if (*variance < 0)
        *variance = 0;
    pvl_model_fft_fixed(x, re, im);
    for (int k = 0; k < NHALF; k++) {
        bins[k].re = re[k];
        bins[k].im = im[k];
    }
    return 0;
}

typedef struct {
    ival_t gain;
    int64_t slope;
    int64_t tau;
    int64_t bulk;
} pilot_t;

/* Leave pilots 14 and 15 out, where the Farrow error is largest */
#define GAIN_PILOTS 14

static pilot_t chain_pilots(const ival_t *y, const ival_t *h, int sp, int symbol_index,
                            const uint8_t *pilot_bits, int64_t rho)
{
    ival_t zn[NUM_PILOTS];
    int64_t energy = 0;
    for (int m = 0; m < NUM_PILOTS; m++) {
        int k = 17 + 32 * m;
        ival_t yp = y[k];
        if (pilot_bits[(16 * symbol_index + m) % 511]) {
            yp.re = sat(-yp.re, 16);
            yp.im = sat(-yp.im, 16);
        }
        ival_t z = cmul(yp, cconj(h[k]));
        zn[m].re = sat(z.re >> sp, 16);
        zn[m].im = sat(z.im >> sp, 16);
        if (m < GAIN_PILOTS)
            energy += h[k].re * h[k].re + h[k].im * h[k].im;
    }

    /* Take the slope from pilots 256 subcarriers apart */
    ival_t acc = {0, 0};
    for (int m = 8; m < GAIN_PILOTS; m++) {
        ival_t term = cmul(zn[m], cconj(zn[m - 8]));
        acc.re += term.re;
        acc.im += term.im;
    }
    int64_t ap = fx_angle(acc);
    pilot_t out;
    out.slope = sat(-ap, 16);
    out.tau = -ap;
    out.bulk = 0;
    ival_t gs = {0, 0};
    for (int m = 0; m < GAIN_PILOTS; m++) {
        ival_t r = fx_rot(zn[m], rnd_shift(-(17 + 32 * m) * ap, 8));
        gs.re += r.re;
        gs.im += r.im;
    }
    out.gain.re = 0;
    out.gain.im = 0;
    if (energy == 0)
        return out;

    /* Measure the gain against rho H */
    int t = bit_length((uint64_t)energy) - 24;
    if (t < 0)
        t = 0;
    int64_t q = rnd_shift((energy >> t) * rho, 14);
    if (q == 0)
        return out;
    int u = bit_length((uint64_t)q) - 24;
    if (u < 0)
        u = 0;
    int sh;
    int64_t r;
    fx_recip(q >> u, &sh, &r);
    int v = sh + u + t + 1 - sp;
    if (v < 1)
        v = 1;
    out.gain.re = sat(rnd_shift(gs.re * r, v), 16);
    out.gain.im = sat(rnd_shift(gs.im * r, v), 16);
    return out;
}

/* Words kept per equalized bin: point, eq_snr and Heff */
#define EQ_KEPT 5

static void chain_equalize(int k, ival_t y, ival_t h, int64_t noise, pilot_t pg, int64_t rho,
                           int64_t kq, ival_t *eq, int64_t *snr, ival_t *heff_out)
{
    eq->re = 0;
    eq->im = 0;
    *snr = 0;
    int64_t theta = rnd_shift(-(int64_t)k * (pg.slope + pg.bulk), 8);
    int64_t sn, cs;
    fx_sincos(theta, &sn, &cs);
    ival_t w = {sat(rnd_shift(pg.gain.re * cs - pg.gain.im * sn, 14), 16),
                sat(rnd_shift(pg.gain.re * sn + pg.gain.im * cs, 14), 16)};

    /* Scale the rotated gain by the clip ratio with 22 fraction bits */
    ival_t wx = {sat((w.re * rho) >> 6, 24), sat((w.im * rho) >> 6, 24)};
    ival_t prod = cmul(h, wx);
    ival_t heff = {sat(rnd_shift(prod.re, 22), 16), sat(rnd_shift(prod.im, 22), 16)};
    if (heff_out)
        *heff_out = heff;

    if (heff.re == 0 && heff.im == 0)
        return;
    int q = 15 - bit_length(ones(heff.re) | ones(heff.im));
    ival_t hn = {heff.re * ((int64_t)1 << q), heff.im * ((int64_t)1 << q)};
    int64_t pn = rnd_shift(hn.re * hn.re + hn.im * hn.im, 7);
    if (pn > (1 << 24) - 1)
        pn = (1 << 24) - 1;
    int sh;
    int64_t r;
    fx_recip(pn, &sh, &r);

    /* Multiply by the inverse of the channel */
    ival_t inverse = {sat(rnd_shift(hn.re * r, 15), 17), sat(rnd_shift(-hn.im * r, 15), 17)};
    ival_t full = cmul(y, inverse);
    eq->re = sat(rnd_any(full.re, sh - 5 - q), 16);
    eq->im = sat(rnd_any(full.im, sh - 5 - q), 16);
    *snr = eq_snr_float(k, noise, r, sh, q, kq);
}

static int chain_ready(frame_t *f);

/* Statistics float: exponent in bits 28:23, mantissa in bits 22:0 */
static uint32_t stat_float(uint64_t value)
{
    int shift = bit_length(value) > 23 ? bit_length(value) - 23 : 0;
    return ((uint32_t)shift << 23) | (uint32_t)(value >> shift);
}

static uint32_t stat_add(uint32_t a, uint32_t b)
{
    uint32_t ea = a >> 23, eb = b >> 23;
    uint32_t ma = a & 0x7FFFFF, mb = b & 0x7FFFFF;
    uint32_t big_e = ea >= eb ? ea : eb;
    uint32_t big_m = ea >= eb ? ma : mb;
    uint32_t small_m = ea >= eb ? mb : ma;
    uint32_t shift = ea >= eb ? ea - eb : eb - ea;
    uint32_t total = big_m + (shift >= 23 ? 0 : small_m >> shift);
    if (total >> 23)
        return ((big_e + 1) << 23) | (total >> 1);
    return (big_e << 23) | total;
}

/* Interpolated log2 of a statistics float in Q.14 */
static int64_t log_fine_base(int i)
{
    return (int64_t)floor(16384.0 * log2(1.0 + i / 64.0) + 0.5);
}

static int64_t log_q14(uint32_t value)
{
    uint32_t m = value & 0x7FFFFF;
    int top = bit_length(m) - 1;
    if (top < 0)
        top = 0;
    int64_t p = (value >> 23) + top;
    uint32_t normal = (m << (22 - top)) & 0x3FFFFF;
    int i = (int)(normal >> 16);
    int j = (int)((normal >> 10) & 63);
    int64_t step = log_fine_base(i + 1) - log_fine_base(i);
    return 16384 * p + log_fine_base(i) + ((step * j) >> 6);
}

/* Report statistics fields in quarter dB */
static int64_t log_q8(uint64_t x)
{
    int p = bit_length(x) - 1;
    int64_t m = p >= 6 ? (int64_t)((x >> (p - 6)) & 63) : (int64_t)((x << (6 - p)) & 63);
    int64_t t = (int64_t)floor(256.0 * log2(1.0 + m / 64.0) + 0.5);
    return 256 * (int64_t)p + t;
}

static int64_t quarter_db(int64_t d)
{
    int64_t q = (3083 * d + 32768) >> 16;
    return q < 0 ? 0 : q > 255 ? 255 : q;
}

static void report_fields(frame_t *f, int nsym, const uint32_t *error_sum, const int64_t *snr,
                          const int *touched)
{
    int64_t count = 0;
    uint32_t total_error = 0;
    uint64_t total_snr = 0;
    memset(f->chain_report, 0, sizeof(f->chain_report));
    for (int k = 0; k < NHALF; k++) {
        if (!touched[k] || (model.aco && !(k & 1)))
            continue;
        int64_t snr_field = eq_snr_field(snr[k]);
        int64_t evm_reference = log_q14(stat_float((uint64_t)nsym)) + 32 * 16384 + 32;
        int64_t evm_field = error_sum[k] ? quarter_db((evm_reference - log_q14(error_sum[k])) >> 6) : 255;
        f->chain_report[6 + k / 4] |= (uint64_t)(snr_field | (evm_field << 8)) << (16 * (k % 4));
        count++;
        total_error = stat_add(total_error, error_sum[k]);
        total_snr += (uint64_t)eq_snr_fixed(snr[k]);
    }
    int64_t mean_evm = 0;
    int64_t mean_snr = 0;
    if (count) {
        int64_t evm_diff = (log_q14(total_error) - log_q14(stat_float((uint64_t)nsym)) -
                            log_q14(stat_float((uint64_t)count)) - 32 * 16384 + 32) >> 6;
        mean_evm = total_error ? (3083 * evm_diff + 32768) >> 16 : -32768;
        mean_snr = total_snr ? (3083 * (log_q8(total_snr) - log_q8((uint64_t)count) - 1536) +
                                32768) >> 16
                             : -32768;
    }
    f->chain_report[5] = ((uint64_t)(mean_evm & 0xFFFF) << 32) | ((uint64_t)(mean_snr & 0xFFFF) << 48);
}

int pvl_model_fixed_report_beat(int frame, int beat, int64_t *data)
{
    frame_t *f = frame_of(frame);
    if (!f || beat < 5 || beat > 133 || !chain_ready(f))
        return -1;
    *data = (int64_t)f->chain_report[beat];
    return 0;
}

/* Channel-estimation second pass with the drift-leakage correction */
#define LEAK_TAPS 96

static int64_t leak_coeff(int t)
{
    return (int64_t)floor(4096.0 * (M_PI / NFFT) / tan(M_PI * t / NFFT) + 0.5);
}

static ival_t fx_rot17(ival_t v, int64_t phi)
{
    int64_t sn, cs;
    fx_sincos(phi, &sn, &cs);
    ival_t out;
    out.re = sat(rnd_shift(v.re * cs - v.im * sn, 14), 17);
    out.im = sat(rnd_shift(v.re * sn + v.im * cs, 14), 17);
    return out;
}

static void chain_second_pass(const ival_t *y1, const ival_t *y2, const int *known, int64_t a1,
                              int64_t d, int64_t rate, ival_t *hd, int64_t *nd, int64_t *phi1)
{
    ival_t a[NHALF];
    ival_t diff[NHALF];
    ival_t source[NHALF + LEAK_TAPS + 1];
    memset(source, 0, sizeof(source));

    /* Align TRAIN2 and form the leakage sources */
    for (int k = 1; k < NHALF; k++) {
        phi1[k] = rnd_shift(-k * a1, 5);
        ival_t y2t = fx_rot(y2[k], rnd_shift(-k * d, 8));
        a[k].re = y1[k].re + y2t.re;
        a[k].im = y1[k].im + y2t.im;
        diff[k].re = y1[k].re - y2t.re;
        diff[k].im = y1[k].im - y2t.im;
        int64_t e = sat(rnd_shift(k * rate, 12), 16);
        source[k].re = sat(rnd_shift(a[k].re * e, 17), 15);
        source[k].im = sat(rnd_shift(a[k].im * e, 17), 15);
    }

    /* Take the sources above k = 511 from the mirror image at their signed frequency */
    for (int j = NHALF + 1; j < NHALF + LEAK_TAPS; j++) {
        source[j].re = sat(-source[NFFT - j].re, 15);
        source[j].im = source[NFFT - j].im;
    }

    /* Add back the leakage from 96 neighbours on either side */
    for (int k = 1; k < NHALF; k++) {
        int64_t tr = 0, ti = 0;
        for (int t = 1; t <= LEAK_TAPS; t++) {
            ival_t up = source[k + t];
            ival_t down = k - t >= 1 ? source[k - t] : (ival_t){0, 0};
            int64_t c = leak_coeff(t);
            tr += rnd_shift(c * (up.re - down.re), 12);
            ti += rnd_shift(c * (up.im - down.im), 12);
        }
        ival_t corrected = {sat(a[k].re + rnd_shift(tr, 1), 18), sat(a[k].im + rnd_shift(ti, 1), 18)};
        ival_t slope_free = fx_rot17(corrected, phi1[k]);
        hd[k].re = 0;
        hd[k].im = 0;
        nd[k] = 0;
        if (!known[k])
            continue;
        hd[k].re = sat(known[k] * rnd_shift(slope_free.re, 1), 16);
        hd[k].im = sat(known[k] * rnd_shift(slope_free.im, 1), 16);
        nd[k] = usat(rnd_shift(diff[k].re * diff[k].re + diff[k].im * diff[k].im, 5), 16);
    }
}

static void eq_clip_frame(const ival_t *h, const int64_t *noise, int64_t train1_var,
                          int64_t train2_var);
static void eq_clip_symbol(int64_t window_var, int64_t *rho, int64_t *kq);

static ival_t cal_corr32(const ival_t *y, const int *known);
static ival_t cal_corr256(const ival_t *y, const int *known);
static int timing_fine(const ival_t *y0, const ival_t *y1, const ival_t *y2, const ival_t *yh,
                       const int *known, uint64_t header, int hdr_ok);
#define SCO_RATE_LIMIT 128849
static int sco_load_tables(void);
static void sco_frame(frame_t *f, int64_t boundary, int nsym, int64_t init_rate, int64_t *bias,
                      int64_t *window_var, ival_t *bins, const ival_t *h, int sp,
                      const uint8_t *pilot_bits, pilot_t *pilots, int64_t *symbol_rate);
static int64_t sco_interp_term(int k, int64_t rate, int header);
static int64_t sco_rate_weight(int nsym, int hdr_ok);
static void timing_loop(int64_t rate, int64_t weight);
static int64_t timing_last_fit(int64_t *reported_rate);

/* Bit-exact pilot tracking of the equalizer */
#define TRACK_DEPTH_RESET 32
#define TRACK_ENTRIES 32
#define TRACK_PILOTS 14

enum { TRACK_WG, TRACK_WO, TRACK_WR, TRACK_TG, TRACK_TO, TRACK_SG, TRACK_SO, TRACK_TABLES };

static int64_t track_tables[TRACK_TABLES][TRACK_ENTRIES];
static int track_tables_ready;

/*
 * Weights of a recursive mean and of a least-squares line through every
 * symbol since DATA 0 (unsigned Q1.15), and the variances of the tracked
 * values relative to the raw ones, divided by 14 and 6 (unsigned Q0.16):
 * growing (TG, TO) and settled at the weights of one entry (SG, SO).
 */
static void track_make_tables(void)
{
    if (track_tables_ready)
        return;
    for (int j = 0; j < TRACK_ENTRIES; j++) {
        double wg = 1.0 / (j + 1.0);
        double wo = 2.0 * (2.0 * j + 1.0) / ((j + 1.0) * (j + 2.0));
        double wr = 6.0 / ((j + 1.0) * (j + 2.0));
        double settled = wo;
        if (j > 0)
            settled = (2.0 * wo * wo + wr * (2.0 - 3.0 * wo)) / (wo * (4.0 - 2.0 * wo - wr));
        track_tables[TRACK_WG][j] = (int64_t)floor(32768.0 * wg + 0.5);
        track_tables[TRACK_WO][j] = (int64_t)floor(32768.0 * wo + 0.5);
        track_tables[TRACK_WR][j] = j ? (int64_t)floor(32768.0 * wr + 0.5) : 0;
        track_tables[TRACK_TG][j] = (int64_t)floor(65536.0 * wg / 14.0 + 0.5);
        track_tables[TRACK_TO][j] = (int64_t)floor(65536.0 * wo / 6.0 + 0.5);
        track_tables[TRACK_SG][j] = (int64_t)floor(65536.0 * wg / (2.0 - wg) / 14.0 + 0.5);
        track_tables[TRACK_SO][j] = (int64_t)floor(65536.0 * settled / 6.0 + 0.5);
    }
    track_tables_ready = 1;
}

/* Clamped depth, and the weight index of DATA symbol n */
static int track_clamped_depth(int depth)
{
    return depth < 8 ? 8 : depth > TRACK_ENTRIES ? TRACK_ENTRIES : depth;
}

static int track_index(int n, int depth)
{
    if (n == 0 || depth == 0)
        return 0;
    int last = track_clamped_depth(depth) - 1;
    return n < last ? n : last;
}

typedef struct {
    int depth;
    int64_t g_re;
    int64_t g_im;
    int64_t offset;
    int64_t rate;
    int64_t last_bulk;
    int64_t pilot_term;
} track_state_t;

/* Mean inverse SNR of the gain's pilots from the header's H and noise, in 2^-30 units */
static void track_fixed_reset(track_state_t *s, const ival_t *h, const int64_t *noise, int depth)
{
    memset(s, 0, sizeof(*s));
    track_make_tables();
    s->depth = depth;
    int64_t sum_h = 0, sum_n = 0;
    for (int m = 0; m < TRACK_PILOTS; m++) {
        int k = 17 + 32 * m;
        sum_h += h[k].re * h[k].re + h[k].im * h[k].im;
        sum_n += noise[k];
    }
    if (sum_h == 0)
        return;
    int t = bit_length((uint64_t)sum_h) - 24;
    if (t < 0)
        t = 0;
    int sh;
    int64_t r;
    fx_recip(sum_h >> t, &sh, &r);
    int shift = sh + t - 19;
    int64_t p = shift >= 0 ? (sum_n * r) >> shift : (sum_n * r) << -shift;
    s->pilot_term = p > 0xFFFFFFFFLL ? 0xFFFFFFFFLL : p;
}

/* Variance factor CG (table TRACK_TG) or CO (TRACK_TO) of DATA symbol n: growing, then settled */
static int64_t track_factor(int table, int n, int depth)
{
    track_make_tables();
    int j = track_index(n, depth);
    int last = track_clamped_depth(depth) - 1;
    if (j == 0 || n <= last)
        return track_tables[table][j];
    if (n < 2 * (last + 1))
        return track_tables[table][last];
    return track_tables[table == TRACK_TG ? TRACK_SG : TRACK_SO][last];
}

static int64_t wrap14(int64_t value)
{
    return ((value + 8192) & 16383) - 8192;
}

/* Update with DATA symbol n and give its tracked values and the KG and KO terms */
static pilot_t track_fixed_step(track_state_t *s, int n, pilot_t raw, int64_t *kg, int64_t *ko)
{
    int j = track_index(n, s->depth);
    int64_t b = raw.bulk;

    /* Update the line fit first; the kept gain moves by the prediction at the floor */
    int floor_index = track_clamped_depth(s->depth) - 1;
    int64_t p = 256 * raw.slope;
    int64_t move = j > 0 ? s->offset : p;
    if (j == 0) {
        s->offset = 256 * raw.slope;
        s->rate = 0;
    } else {
        int64_t step = wrap14(b - s->last_bulk);
        p = sat(s->offset + s->rate - 256 * step, 24);
        if (j == floor_index)
            move = p;
        int64_t ds = sat(256 * raw.slope - p, 24);
        s->offset = p + rnd_shift(track_tables[TRACK_WO][j] * ds, 15);
        s->rate = sat(s->rate + rnd_shift(track_tables[TRACK_WR][j] * ds, 15), 24);
    }
    s->last_bulk = b;

    /* Turn the kept average from the prediction and the raw gain from its own slope to the new offset */
    int64_t angle_raw = rnd_shift(-225 * 256 * raw.slope, 16) & 0xFFFF;
    int64_t angle_predict = rnd_shift(-225 * move, 16) & 0xFFFF;
    int64_t angle_out = rnd_shift(-225 * s->offset, 16) & 0xFFFF;
    int64_t weight = track_tables[TRACK_WG][j];
    int64_t sn, cs;
    fx_sincos((angle_predict - angle_out) & 0xFFFF, &sn, &cs);
    int64_t k_re = rnd_shift((32768 - weight) * cs, 15);
    int64_t k_im = rnd_shift((32768 - weight) * sn, 15);
    fx_sincos((angle_raw - angle_out) & 0xFFFF, &sn, &cs);
    int64_t c_re = rnd_shift(weight * cs, 15);
    int64_t c_im = rnd_shift(weight * sn, 15);
    int64_t a_re = rnd_shift(s->g_re * k_re - s->g_im * k_im, 14);
    int64_t a_im = rnd_shift(s->g_re * k_im + s->g_im * k_re, 14);
    int64_t f_re = 64 * a_re + raw.gain.re * c_re - raw.gain.im * c_im;
    int64_t f_im = 64 * a_im + raw.gain.re * c_im + raw.gain.im * c_re;
    s->g_re = sat(rnd_shift(f_re, 6), 24);
    s->g_im = sat(rnd_shift(f_im, 6), 24);
    pilot_t out = raw;
    out.gain.re = sat(rnd_shift(f_re, 14), 16);
    out.gain.im = sat(rnd_shift(f_im, 14), 16);
    out.slope = sat(rnd_shift(s->offset, 8), 16);
    *kg = (s->pilot_term * track_factor(TRACK_TG, n, s->depth)) >> 16;
    *ko = (s->pilot_term * track_factor(TRACK_TO, n, s->depth)) >> 16;
    return out;
}

/* The same trackers in double precision, with no loop steps between symbols */
static void track_double_step(track_double_t *s, int n, cplx raw_gain, double raw_slope,
                              cplx *gain, double *slope, double *cg, double *co)
{
    int depth = eq_track_depth();
    int j = track_index(n, depth);
    track_make_tables();
    int floor_index = track_clamped_depth(depth) - 1;
    double move = 0.0;
    if (j == 0) {
        s->offset = raw_slope;
        s->rate = 0.0;
    } else {
        double p = s->offset + s->rate;
        double ds = raw_slope - p;
        if (j == floor_index)
            move = s->rate;
        s->offset = p + track_tables[TRACK_WO][j] / 32768.0 * ds;
        s->rate += track_tables[TRACK_WR][j] / 32768.0 * ds;
    }

    /*
     * Average the raw gains at the pilots' centre, the kept average moved by
     * the predicted change of the delay, and turn it back to the new offset
     */
    double weight = track_tables[TRACK_WG][j] / 32768.0;
    s->gain = (1.0 - weight) * s->gain * cexp(I * 225.0 * move) + weight * raw_gain * cexp(I * 225.0 * raw_slope);
    *gain = s->gain * cexp(-I * 225.0 * s->offset);
    *slope = s->offset;
    *cg = track_factor(TRACK_TG, n, depth) / 65536.0;
    *co = track_factor(TRACK_TO, n, depth) / 65536.0;
}

/* Tracking term of the inverse SNR of a DATA bin */
static int64_t track_snr_term(int k, int64_t kg, int64_t ko)
{
    if (!eq_mmse_on())
        return 0;
    return kg + ((ko * (int64_t)(k - 225) * (k - 225)) >> 16);
}

static int chain_run(frame_t *f)
{
    int index = (int)(f - model.frames);
    int64_t boundary;
    int background, fine_gain, ambient;
    f->chain_done = 1;
    f->chain_ok = 0;
    f->chain_drop_slot = -1;
    f->chain_drop_fine_known = 1;
    f->lut_on = -1;
    f->lut_clamped = -1;
    if (f->hdr_error == PVL_HDR_TIMEOUT || (model.sco_en && sco_load_tables()))
        return -1;
    if (pvl_model_fixed_frame(index, &boundary, &background, &fine_gain, &ambient))
        return -1;

    /* Take the LLR scale and LUT enable of the epoch that the frame carries */
    for (int i = model.ncommits - 1; i >= 0; i--) {
        if (model.commit_index[i] <= boundary - OFS_PREAMBLE) {
            model.llr_scale = model.commit_scale[i];
            model.lut_en = model.commit_lut[i];
            break;
        }
    }
    f->lut_on = model.lut_en;
    f->lut_clamped = 0;
    eq_frame_epoch(boundary);
    timing_frame_epoch(boundary);
    lut_clamp_count = 0;
    int nsym = f->hdr_error == PVL_HDR_MISSING ? 0 : f->nsym;
    if (model.lut_en)
        lut_frame(boundary, background, fine_gain, nsym);
    int nspec = 3 + nsym;
    ival_t *bins = calloc((size_t)nspec * NHALF, sizeof(ival_t));

    /* Centre and transform every body */
    int64_t bias = model.bias_reg;
    int64_t *window_var = calloc(nspec, sizeof(int64_t));
    /* With SCO_EN set the DATA bodies follow the loop, once the estimator has run */
    for (int s = 0; s < (model.sco_en ? 3 : nspec); s++) {
        int64_t offset = s == 0 ? 0 : s == 1 ? OFS_TRAIN2 : s == 2 ? OFS_HEADER
                                                                 : OFS_DATA0 + (int64_t)SYM_LEN * (s - 3);
        int64_t start = boundary + offset - model.backoff;
        int64_t mean;
        chain_symbol(start, bias, &mean, &window_var[s], bins + (size_t)s * NHALF);
        bias = mean;
    }
    f->lut_clamped = lut_clamp_count;

    /* Transform the short preamble body, centred like TRAIN1, for the fit alone */
    ival_t *y0 = NULL;
    if (model.preamble_fit) {
        int64_t mean;
        int64_t variance;
        y0 = calloc(NHALF, sizeof(ival_t));
        chain_symbol(boundary - OFS_PREAMBLE + CP_LEN - model.backoff, model.bias_reg, &mean,
                     &variance, y0);
    }

    /* Estimate the channel from the training pair */
    uint8_t seq[511];
    uint8_t pilot_bits[511];
    pn_sequence(SEED_TRAINING, 511, seq);
    pn_sequence(SEED_PILOTS, 511, pilot_bits);
    int known[NHALF];
    int active[NHALF];
    int na = 0;
    memset(known, 0, sizeof(known));
    for (int k = 1; k < NHALF; k++)
        if (is_active(k)) {
            known[k] = 1 - 2 * seq[na];
            active[na++] = k;
        }
    const ival_t *y1 = bins;
    const ival_t *y2 = bins + NHALF;
    int64_t a1 = fx_angle(cal_corr32(y1, known));
    int64_t d = wrap16(fx_angle(cal_corr256(y2, known)) - fx_angle(cal_corr256(y1, known)));
    int64_t init_rate = sat(rnd_shift(-964 * d, 4), 24);
    ival_t hd_bin[NHALF];
    int64_t nd_bin[NHALF];
    int64_t phi1_bin[NHALF];
    chain_second_pass(y1, y2, known, a1, d, init_rate, hd_bin, nd_bin, phi1_bin);
    ival_t hd[NHALF];
    int64_t nd[NHALF];
    int64_t phi1[NHALF];
    for (int i = 0; i < na; i++) {
        hd[i] = hd_bin[active[i]];
        nd[i] = nd_bin[active[i]];
        phi1[i] = phi1_bin[active[i]];
    }
    ival_t h[NHALF];
    int64_t noise[NHALF];
    memset(h, 0, sizeof(h));
    memset(noise, 0, sizeof(noise));
    for (int i = 0; i < na; i++) {
        int64_t sr = 0, si = 0, sn = 0;
        int count = 0;
        for (int j = i - model.smooth; j <= i + model.smooth; j++) {
            if (j < 0 || j >= na)
                continue;
            sr += hd[j].re;
            si += hd[j].im;
            sn += nd[j];
            count++;
        }
        int64_t recip = (int64_t)floor(32768.0 / count + 0.5);
        ival_t hs = {sat(rnd_shift(recip * sr, 15), 16), sat(rnd_shift(recip * si, 15), 16)};
        h[active[i]] = fx_rot(hs, -phi1[i]);
        noise[active[i]] = usat(rnd_shift(recip * sn, 15), 16);
    }
    uint64_t mag = 0;
    for (int m = 0; m < NUM_PILOTS; m++)
        mag |= ones(h[17 + 32 * m].re) | ones(h[17 + 32 * m].im);
    int sp = 2 * bit_length(mag) - 13;
    if (sp < 0)
        sp = 0;

    /* Decode the header */
    int copies = model.aco ? HDR_COPIES_ACO : HDR_COPIES_DCO;
    uint8_t scramble[64 * HDR_COPIES_DCO];
    header_scramble(copies, scramble);
    const ival_t *yh = bins + 2 * NHALF;
    pilot_t pg = chain_pilots(yh, h, sp, 0, pilot_bits, 16384);
    int64_t header_rate = init_rate > SCO_RATE_LIMIT ? SCO_RATE_LIMIT
                          : init_rate < -SCO_RATE_LIMIT ? -SCO_RATE_LIMIT : init_rate;
    int64_t sums[64];
    memset(sums, 0, sizeof(sums));
    int j = 0;
    for (int k = 1; k < NHALF; k++) {
        if (!is_data(k))
            continue;
        if (j < 64 * copies) {
            ival_t eq;
            int64_t snr, energy;
            int8_t llr[10];
            int64_t ki = model.sco_en ? sco_interp_term(k, header_rate, 1) : 0;
            chain_equalize(k, yh[k], h[k], noise[k], pg, 16384, ki, &eq, &snr, NULL);
            demap_group(1, eq.re, eq.im, snr, llr, &energy);
            sums[j % 64] += scramble[j] ? llr[0] : -llr[0];
        }
        j++;
    }
    uint64_t header = 0;
    for (int i = 0; i < 64; i++)
        if (sums[i] < 0)
            header |= (uint64_t)1 << (63 - i);
    f->chain_header = header;
    f->chain_header_done = 1;
    int mod = (int)((header >> 56) & 15);
    int table = (int)((header >> 54) & 3);
    int hdr_ok = pvl_model_crc16(header >> 16) == (header & 0xFFFF) && (header >> 60) == 1 &&
                 mod <= 10 && ((header >> 43) & 0x7FF) == (uint64_t)nsym;

    /* Fit the delay of the frame's first sample */
    timing_loop(0, 32768);
    if (!model.sco_en) {
        f->chain_fine = timing_fine(y0, y1, y2, yh, known, header, hdr_ok);
        f->chain_fit = timing_last_fit(&f->chain_fine_rate);
    }

    /* Take the frame values of the clip unit from the header bins */
    eq_clip_frame(h, noise, window_var[0], window_var[1]);

    /* Run the resampler and the loop over the DATA bodies, then fit with the loop's rate */
    pilot_t *sco_pilots = NULL;
    int64_t *symbol_rate = NULL;
    if (model.sco_en) {
        sco_pilots = calloc((size_t)nsym + 1, sizeof(pilot_t));
        symbol_rate = calloc((size_t)nsym + 1, sizeof(int64_t));
        sco_frame(f, boundary, nsym, init_rate, &bias, window_var, bins, h, sp, pilot_bits,
                  sco_pilots, symbol_rate);
        f->lut_clamped = lut_clamp_count;
        f->chain_rate = nsym ? symbol_rate[nsym - 1]
                             : init_rate > SCO_RATE_LIMIT ? SCO_RATE_LIMIT
                             : init_rate < -SCO_RATE_LIMIT ? -SCO_RATE_LIMIT : init_rate;
        timing_loop(sat(f->chain_rate, 22), sco_rate_weight(nsym, hdr_ok));
        f->chain_fine = timing_fine(y0, y1, y2, yh, known, header, hdr_ok);
        f->chain_fit = timing_last_fit(&f->chain_fine_rate);

        /*
         * A dropped frame reports the loop's rate at the drop and the last fit
         * that reached its record by the drop clock: the first fit (W = 0,
         * loop rate 0) before the pilot pass of DATA N - 1 begins, the final
         * fit once the pass and its fit window have passed. Within the window
         * the clock of the final fit is not specified, and for N below 3 the
         * header replay may come after the pass, so the model leaves those
         * drops open.
         */
        if (f->drop_set) {
            int first_fit = (f->chain_drop_slot >= 0 && f->chain_drop_slot < nsym) ||
                            f->drop_index < f->chain_drop_pass;
            int final_fit = !first_fit && nsym >= 3 &&
                            f->drop_index >= f->chain_drop_pass + FINE_FINAL_CLOCKS;
            f->chain_rate = f->chain_drop_rate;
            f->chain_drop_fine_known = first_fit || final_fit;
            if (first_fit) {
                timing_loop(0, 0);
                f->chain_fine = timing_fine(y0, y1, y2, yh, known, header, hdr_ok);
                f->chain_fit = timing_last_fit(&f->chain_fine_rate);
            }
        }
    }

    /* Demap the data symbols */
    int per_symbol = 0;
    for (int k = 1; k < NHALF; k++)
        if (is_data(k)) {
            int b = mod ? mod : model.tables[table][k];
            per_symbol += b > 10 ? 0 : b;
        }
    f->chain_per_symbol = per_symbol;
    free(f->chain_llrs);
    f->chain_llrs = calloc((size_t)nsym * per_symbol + 1, 1);
    free(f->chain_eq);
    f->chain_eq = calloc((size_t)nsym * NHALF * EQ_KEPT + 1, sizeof(int32_t));
    free(f->chain_pilots);
    f->chain_pilots = calloc((size_t)nsym * 7 + 1, sizeof(int32_t));
    f->chain_pilot_count = nsym;
    track_state_t tracker;
    track_fixed_reset(&tracker, h, noise, eq_track_depth());
    uint32_t error_sum[NHALF];
    int64_t last_snr[NHALF];
    int touched[NHALF];
    memset(error_sum, 0, sizeof(error_sum));
    memset(last_snr, 0, sizeof(last_snr));
    memset(touched, 0, sizeof(touched));
    for (int n = 0; n < nsym; n++) {
        const ival_t *y = bins + (size_t)(3 + n) * NHALF;
        int64_t rho, kq;
        eq_clip_symbol(window_var[3 + n], &rho, &kq);
        pilot_t raw = model.sco_en ? sco_pilots[n] : chain_pilots(y, h, sp, n + 1, pilot_bits, rho);
        int64_t kg, ko;
        pilot_t pgd = track_fixed_step(&tracker, n, raw, &kg, &ko);
        int32_t *kept_pilots = f->chain_pilots + (size_t)n * 7;
        kept_pilots[0] = (int32_t)raw.gain.re;
        kept_pilots[1] = (int32_t)raw.gain.im;
        kept_pilots[2] = (int32_t)raw.slope;
        kept_pilots[3] = (int32_t)pgd.gain.re;
        kept_pilots[4] = (int32_t)pgd.gain.im;
        kept_pilots[5] = (int32_t)pgd.slope;
        kept_pilots[6] = (int32_t)raw.bulk;
        int8_t *out = f->chain_llrs + (size_t)n * per_symbol;
        for (int k = 1; k < NHALF; k++) {
            ival_t eq;
            int64_t snr, energy;
            int64_t ki = model.sco_en ? sco_interp_term(k, symbol_rate[n + 2 < nsym ? n + 2 : nsym - 1], 0) : 0;
            int64_t kt = track_snr_term(k, kg, ko);
            ival_t heff;
            chain_equalize(k, y[k], h[k], noise[k], pgd, rho, kq + ki + kt, &eq, &snr, &heff);
            if (model.aco && !(k & 1))
                snr = 0;
            last_snr[k] = snr;
            int32_t *kept = f->chain_eq + ((size_t)n * NHALF + k) * EQ_KEPT;
            kept[0] = (int32_t)eq.re;
            kept[1] = (int32_t)eq.im;
            kept[2] = (int32_t)snr;
            kept[3] = (int32_t)heff.re;
            kept[4] = (int32_t)heff.im;
            if (!is_data(k))
                continue;
            int b = mod ? mod : model.tables[table][k];
            if (b <= 0 || b > 10)
                continue;
            demap_group(b, eq.re, eq.im, snr, out, &energy);
            touched[k] = 1;
            error_sum[k] = stat_add(error_sum[k], stat_float((uint64_t)energy));
            out += b;
        }
    }
    report_fields(f, nsym, error_sum, last_snr, touched);
    free(sco_pilots);
    free(symbol_rate);
    free(y0);
    free(bins);
    free(window_var);
    f->chain_ok = hdr_ok && header == f->header;
    return f->chain_ok ? 0 : -1;
}

static int chain_ready(frame_t *f)
{
    if (!f->chain_done) {
        if (model.next < f->end + 8)
            return 0;
        chain_run(f);
    }
    return f->chain_ok;
}

static int chain_ready_index(int frame)
{
    frame_t *f = frame_of(frame);
    return f ? chain_ready(f) : 0;
}

int pvl_model_fixed_fine(int frame, int *fine)
{
    frame_t *f = frame_of(frame);
    if (!f || !chain_ready(f) || !f->chain_drop_fine_known)
        return -1;
    *fine = f->chain_fine;
    return 0;
}

int pvl_model_fixed_header(int frame, uint64_t *header)
{
    frame_t *f = frame_of(frame);
    if (!f)
        return -1;
    chain_ready(f);
    if (!f->chain_header_done)
        return -1;
    *header = f->chain_header;
    return 0;
}

void pvl_model_set_header_plain(int on)
{
    ensure_init();
    model.hdr_plain = on ? 1 : 0;
}

/* Peak-to-average power ratio of a transmitted body before the LED and the clip */
double pvl_model_body_papr_db(int frame, int symbol)
{
    frame_t *f = frame_of(frame);
    if (!f || !f->body || symbol < PVL_SYM_PREAMBLE || symbol >= 3 + f->nsym)
        return -1.0;
    int spec = symbol == PVL_SYM_PREAMBLE                               ? 0
               : symbol == PVL_SYM_TRAIN1 || symbol == PVL_SYM_TRAIN2 ? 1
                                                                       : symbol;
    const double *body = f->body + (size_t)spec * NFFT;
    double peak = 0;
    double power = 0;
    for (int t = 0; t < NFFT; t++) {
        double p = body[t] * body[t];
        power += p;
        if (p > peak)
            peak = p;
    }
    return power > 0 ? 10.0 * log10(peak * NFFT / power) : -1.0;
}

/*
 * Share of a body's drive samples beyond the rails. The ACO build counts only
 * the upper rail, because its zero clip is part of the modulation.
 */
double pvl_model_body_clip_fraction(int frame, int symbol)
{
    frame_t *f = frame_of(frame);
    if (!f || !f->body || symbol < PVL_SYM_HEADER || symbol >= 3 + f->nsym)
        return -1.0;
    const double *body = f->body + (size_t)symbol * NFFT;
    double bias = model.aco ? 0.0 : 0.5;
    int clipped = 0;
    for (int t = 0; t < NFFT; t++) {
        double drive = bias + body[t];
        clipped += drive > 1.0 || (!model.aco && drive < 0.0);
    }
    return (double)clipped / NFFT;
}

int pvl_model_fixed_llr(int frame, int symbol, int index)
{
    frame_t *f = frame_of(frame);
    if (!f || !chain_ready(f) || symbol < 0 || symbol >= f->nsym || index < 0 ||
        index >= f->chain_per_symbol)
        return 0;
    return f->chain_llrs[(size_t)symbol * f->chain_per_symbol + index];
}

/* Kept words of one equalized bin of the bit-exact path, or NULL before the frame has run */
static const int32_t *chain_kept(int frame, int symbol, int k)
{
    frame_t *f = frame_of(frame);
    if (!f || !chain_ready(f) || !f->chain_eq || symbol < 0 || symbol >= f->nsym || k < 1 ||
        k >= NHALF)
        return NULL;
    return f->chain_eq + ((size_t)symbol * NHALF + k) * EQ_KEPT;
}

/* Equalizer output and eq_snr word of a data bin in the bit-exact path */
int pvl_model_fixed_eq(int frame, int symbol, int k, int *re, int *im, int *snr)
{
    const int32_t *kept = chain_kept(frame, symbol, k);
    if (!kept)
        return -1;
    *re = kept[0];
    *im = kept[1];
    *snr = kept[2];
    return 0;
}

/* Heff of a data bin in the bit-exact path, the channel that the equalizer divides by */
int pvl_model_fixed_heff(int frame, int symbol, int k, int *re, int *im)
{
    const int32_t *kept = chain_kept(frame, symbol, k);
    if (!kept)
        return -1;
    *re = kept[3];
    *im = kept[4];
    return 0;
}

/* Unit-level access to the shared pieces */
/* Raw and tracked pilot values of DATA symbol n, as the equalizer applies them */
int pvl_model_fixed_pilots(int frame, int symbol, int *raw_re, int *raw_im, int *raw_slope,
                           int *track_re, int *track_im, int *track_slope)
{
    frame_t *f = frame_of(frame);
    if (!f || !chain_ready(f) || !f->chain_pilots || symbol < 0 || symbol >= f->chain_pilot_count)
        return -1;
    const int32_t *p = f->chain_pilots + (size_t)symbol * 7;
    *raw_re = p[0];
    *raw_im = p[1];
    *raw_slope = p[2];
    *track_re = p[3];
    *track_im = p[4];
    *track_slope = p[5];
    return 0;
}

/* Bulk fraction of DATA symbol n as its tag carries it, Q2.14 */
int pvl_model_fixed_bulk(int frame, int symbol, int *bulk)
{
    frame_t *f = frame_of(frame);
    if (!f || !chain_ready(f) || !f->chain_pilots || symbol < 0 || symbol >= f->chain_pilot_count)
        return -1;
    *bulk = f->chain_pilots[(size_t)symbol * 7 + 6];
    return 0;
}

int pvl_model_fixed_recip(int value, int *shift)
{
    int64_t recip;
    fx_recip(value, shift, &recip);
    return (int)recip;
}

int pvl_model_fixed_cordic(int x, int y)
{
    return fx_cordic(x, y);
}

void pvl_model_fixed_sincos(int angle, int *sine, int *cosine)
{
    int64_t s, c;
    fx_sincos(angle, &s, &c);
    *sine = (int)s;
    *cosine = (int)c;
}

/* Bit-exact equalizer with the bulk fraction of the bin's tag, zero forcing */
int pvl_model_fixed_equalize_bulk(int k, int y_re, int y_im, int h_re, int h_im, int noise,
                                  int gain_re, int gain_im, int slope, int bulk, int *eq_re,
                                  int *eq_im)
{
    ival_t y = {y_re, y_im};
    ival_t h = {h_re, h_im};
    pilot_t pg;
    pg.gain.re = gain_re;
    pg.gain.im = gain_im;
    pg.slope = slope;
    pg.tau = slope;
    pg.bulk = bulk;
    ival_t eq;
    int64_t snr;
    chain_equalize(k, y, h, noise, pg, 16384, 0, &eq, &snr, NULL);
    *eq_re = (int)eq.re;
    *eq_im = (int)eq.im;
    return (int)snr;
}

int pvl_model_fixed_equalize(int k, int y_re, int y_im, int h_re, int h_im, int noise,
                             int gain_re, int gain_im, int slope, int *eq_re, int *eq_im)
{
    return pvl_model_fixed_equalize_bulk(k, y_re, y_im, h_re, h_im, noise, gain_re, gain_im,
                                         slope, 0, eq_re, eq_im);
}

/* Equalizer verification */

/*
 * Transmitted point of a data subcarrier on the normalized constellation,
 * and its bits (0 for a pilot or an unloaded subcarrier).
 */
int pvl_model_tx_point(int frame, int symbol, int k, double *re, double *im)
{
    frame_t *f = frame_of(frame);
    *re = 0.0;
    *im = 0.0;
    if (!f || !f->spec || symbol < 0 || symbol >= f->nsym || k < 1 || k >= NHALF)
        return -1;
    cplx x = f->spec[(size_t)(3 + symbol) * NHALF + k];
    *re = creal(x);
    *im = cimag(x);
    return bits_on(f, k);
}

/*
 * Clipping-aware double-precision receiver. The transmitter clips the drive
 * to [0, 1]: both rails in the DCO build (bias 0.5), and in the ACO build the
 * zero clip, which halves the odd bins, and the upper rail. The effective
 * SNR of a data subcarrier sums, relative to the equalized point, the
 * clipping noise, the noise, the Farrow error and the channel-estimation
 * error: alpha^2 |H|^2 sigma_x^2 over (|H|^2 sigma_c^2 + sigma_n^2 +
 * sigma_i^2 + sigma_e^2).
 */
static struct {
    int mmse;
    int64_t clip_low;
    int64_t clip_high;
    int frame_valid;
    int64_t noise;
    int64_t inverse_gain;
    int64_t train_alpha;
    int64_t train_recip;
    int train_shift;
    int shadow_mmse;
    int64_t shadow_low;
    int64_t shadow_high;
    int depth;
    int shadow_depth;
    int commits;
    int64_t commit_index[MAX_COMMITS];
    int commit_mmse[MAX_COMMITS];
    int commit_depth[MAX_COMMITS];
    int64_t commit_low[MAX_COMMITS];
    int64_t commit_high[MAX_COMMITS];
} eqf;

static struct {
    double dco_sigma;
    double aco_sigma;
    double data_gain;
} eqm;

static int eq_mmse_on(void)
{
    return eqf.mmse;
}

static int eq_track_depth(void)
{
    return eqf.depth;
}

static void eq_model_reset(void)
{
    memset(&eqf, 0, sizeof(eqf));
    eqf.clip_low = eqf.shadow_low = -32768;
    eqf.clip_high = eqf.shadow_high = 32767;
    eqf.depth = eqf.shadow_depth = TRACK_DEPTH_RESET;
    eqm.dco_sigma = 0.0;
    eqm.aco_sigma = 0.0;
    eqm.data_gain = 1.0;
}

static double eq_drive_sigma(double sigma)
{
    double forced = model.aco ? eqm.aco_sigma : eqm.dco_sigma;
    return forced > 0.0 ? forced : sigma;
}

static double eq_data_gain(void)
{
    return eqm.data_gain > 0.0 ? eqm.data_gain : 1.0;
}

void pvl_model_set_drive(double dco_sigma, double aco_sigma)
{
    ensure_init();
    eqm.dco_sigma = dco_sigma;
    eqm.aco_sigma = aco_sigma;
}

void pvl_model_set_data_gain(double gain)
{
    ensure_init();
    eqm.data_gain = gain;
}

/* Bussgang factor on the data bins and clipping noise relative to alpha^2 sigma^2 per bin */
static void eq_clip_terms(double sigma, double *alpha, double *relative)
{
    double a, variance;
    if (model.aco) {
        /* The odd bins see the symmetric clip at the upper rail, halved */
        pvl_model_bussgang(-1.0, 1.0, 0.0, sigma, &a, &variance);
        *alpha = 0.5 * a;
        *relative = variance / (a * a * sigma * sigma);
    } else {
        pvl_model_bussgang(0.0, 1.0, 0.5, sigma, &a, &variance);
        *alpha = a;
        *relative = (2.0 * active_count() / (double)NFFT) * variance / (a * a * sigma * sigma);
    }
}

double pvl_model_data_alpha(void)
{
    double alpha, relative;
    eq_clip_terms(drive_sigma() * eq_data_gain(), &alpha, &relative);
    return alpha;
}

static double eq_channel_power(int k)
{
    double corner = model.channel.led_corner;
    if (corner <= 0)
        return 1.0;
    double a = 1.0 - exp(-2.0 * M_PI * corner);
    cplx h = a / (1.0 - (1.0 - a) * cexp(-I * 2.0 * M_PI * k / NFFT));
    return creal(h * conj(h));
}

/*
 * Noise variance per sample. Before the build, take it from the SNR and the
 * variance that the clipped data drive will have on a flat channel.
 */
static double eq_noise_var(void)
{
    if (model.built)
        return pvl_model_noise_var();
    double sigma = drive_sigma() * eq_data_gain();
    double a, variance;
    if (model.aco) {
        /* Moments of min(max(0, s), 1) */
        double z = 1.0 / sigma;
        double pdf0 = 1.0 / sqrt(2.0 * M_PI), pdf1 = exp(-0.5 * z * z) / sqrt(2.0 * M_PI);
        double tail = 0.5 * erfc(z / M_SQRT2);
        double m1 = sigma * (pdf0 - pdf1) + tail;
        double m2 = sigma * sigma * (0.5 - tail - z * pdf1) + tail;
        variance = m2 - m1 * m1;
    } else {
        pvl_model_bussgang(0.0, 1.0, 0.5, sigma, &a, &variance);
        variance += a * a * sigma * sigma;
    }
    double step = 1.0 / (model.channel.adc_scale * tia_gain(UNITY_GAIN_CODE));
    double snr = model.snr_set ? model.snr_db : 40.0;
    return variance / pow(10.0, snr / 10.0) + step * step / 12.0;
}

/* Noise of one bin relative to its signal, for a body of drive sigma */
static double eq_noise_term(int k, double sigma, double alpha)
{
    double signal = NFFT * alpha * alpha * eq_channel_power(k) * sigma * sigma /
                    (2.0 * active_count());
    return eq_noise_var() / signal;
}

/*
 * Clipping error that the training leaves in the smoothed channel estimate
 * at subcarrier k, relative to |H|^2, from the clipped training body.
 */
static struct {
    int ready;
    int aco;
    int smooth;
    double sigma;
    double alpha;
    double error[NHALF];
} eqt;

static void eq_training_prepare(double sigma)
{
    if (eqt.ready && eqt.aco == model.aco && eqt.smooth == model.smooth && eqt.sigma == sigma)
        return;
    uint8_t seq[511];
    pn_sequence(SEED_TRAINING, 511, seq);
    cplx x[NHALF];
    int active[NHALF];
    int na = 0;
    memset(x, 0, sizeof(x));
    for (int k = 1; k < NHALF; k++)
        if (is_active(k)) {
            x[k] = 1.0 - 2.0 * seq[na];
            active[na++] = k;
        }
    double scale = sigma / sqrt(2.0 * na);
    double body[NFFT];
    spectrum_to_body(x, scale, body);
    cplx y[NFFT];
    for (int t = 0; t < NFFT; t++) {
        double drive = body[t] + (model.aco ? 0.0 : 0.5);
        y[t] = (drive < 0 ? 0 : drive > 1 ? 1 : drive) / (NFFT * scale);
    }
    fft_complex(y, NFFT, 0);

    /* Fit the factor, then smooth the remainder like the estimator */
    double cross = 0;
    for (int i = 0; i < na; i++)
        cross += creal(y[active[i]] * conj(x[active[i]]));
    double alpha = cross / na;
    cplx rest[NHALF];
    for (int i = 0; i < na; i++)
        rest[i] = (y[active[i]] - alpha * x[active[i]]) * x[active[i]] / alpha;
    memset(eqt.error, 0, sizeof(eqt.error));
    for (int i = 0; i < na; i++) {
        cplx sum = 0;
        int count = 0;
        for (int j = i - model.smooth; j <= i + model.smooth; j++)
            if (j >= 0 && j < na) {
                sum += rest[j];
                count++;
            }
        sum /= count;
        eqt.error[active[i]] = creal(sum * conj(sum));
    }
    eqt.alpha = alpha;
    eqt.aco = model.aco;
    eqt.smooth = model.smooth;
    eqt.sigma = sigma;
    eqt.ready = 1;
}

static double eq_training_clip(int k, double sigma)
{
    eq_training_prepare(sigma);
    return eqt.error[k];
}

double pvl_model_train_alpha(void)
{
    eq_training_prepare(drive_sigma());
    return eqt.alpha;
}

/*
 * Drift leakage of a training body placed at rate zero, relative to |H|^2 at
 * 100 ppm of either sign: what the estimator's kernel leaves after its
 * correction, and that plus the leakage of an uncorrected body for the
 * header. Bin k of the body is sum_m W[m] K(m - k, m r) over the positive
 * and the mirrored negative frequencies, the kernel takes its sources above
 * k = 511 from the mirror image at their signed frequency, and every source
 * has a random phase, with unit power on the active subcarriers and 1 - 2/pi
 * on the even ones in the ACO build.
 */
#define LEAK_RATE 1e-4

static struct {
    int ready;
    int aco;
    double residual[2][NHALF];
    double header[NHALF];
} leakt;

static cplx drift_kernel(int t, double x)
{
    return cexp(I * M_PI * x * (NFFT - 1) / NFFT) * kernel(t - x) / NFFT;
}

static void leak_prepare(void)
{
    if (leakt.ready && leakt.aco == model.aco)
        return;
    double coeff[LEAK_TAPS + 1];
    for (int t = 1; t <= LEAK_TAPS; t++)
        coeff[t] = leak_coeff(t) / 4096.0;
    memset(leakt.header, 0, sizeof(leakt.header));
    for (int sign = 0; sign < 2; sign++) {
        double rate = sign ? -LEAK_RATE : LEAK_RATE;
        double residual[NHALF], plain[NHALF];
        memset(residual, 0, sizeof(residual));
        memset(plain, 0, sizeof(plain));
        for (int m = 1; m < NHALF; m++) {
            double power = model.aco && !(m & 1) ? 1.0 - 2.0 / M_PI : 1.0;

            /* Drive the source with 1 and with j, whose mean covers a random phase */
            for (int probe = 0; probe < 2; probe++) {
                cplx w = probe ? I : 1.0;
                cplx y[NHALF];
                cplx source[NHALF + LEAK_TAPS];
                memset(source, 0, sizeof(source));
                for (int k = 1; k < NHALF; k++) {
                    y[k] = w * drift_kernel(m - k, m * rate) +
                           conj(w) * drift_kernel(-m - k, -m * rate);
                    source[k] = k * rate * y[k];
                }
                for (int j = NHALF + 1; j < NHALF + LEAK_TAPS; j++)
                    source[j] = -conj(source[NFFT - j]);
                for (int k = 1; k < NHALF; k++) {
                    if (!is_active(k))
                        continue;
                    cplx sum = 0;
                    for (int t = 1; t <= LEAK_TAPS; t++)
                        sum += coeff[t] * (source[k + t] - (k - t >= 1 ? source[k - t] : 0));
                    cplx target = k == m ? w : 0;
                    cplx after = y[k] + sum - target;
                    cplx before = y[k] - target;
                    residual[k] += 0.5 * power * creal(after * conj(after));
                    plain[k] += 0.5 * power * creal(before * conj(before));
                }
            }
        }
        for (int k = 1; k < NHALF; k++) {
            leakt.residual[sign][k] = residual[k];
            if (residual[k] + plain[k] > leakt.header[k])
                leakt.header[k] = residual[k] + plain[k];
        }
    }
    leakt.aco = model.aco;
    leakt.ready = 1;
}

/* Kernel residual of a data subcarrier at a rate of ppm, scaled from 100 ppm of the same sign */
static double leak_residual(int k, double ppm)
{
    if (ppm == 0.0 || k < 1 || k >= NHALF)
        return 0.0;
    leak_prepare();
    double scale = ppm * 1e-6 / LEAK_RATE;
    return leakt.residual[ppm < 0][k] * scale * scale;
}

/* Own leakage of the header body plus the kernel residual, scaled like the residual */
static double leak_header(int k, double ppm)
{
    if (ppm == 0.0 || k < 1 || k >= NHALF)
        return 0.0;
    leak_prepare();
    double scale = ppm * 1e-6 / LEAK_RATE;
    return leakt.header[k] * scale * scale;
}

static double eq_snr_terms(int k, double *clip, double *noise, double *interp,
                           double *estimate)
{
    *clip = *noise = *interp = *estimate = 0.0;
    if (k < 1 || k >= NHALF || !is_active(k))
        return 0.0;
    double data_sigma = drive_sigma() * eq_data_gain();
    double train_sigma = drive_sigma();
    double alpha_data, alpha_train, clip_train;
    eq_clip_terms(data_sigma, &alpha_data, clip);
    eq_clip_terms(train_sigma, &alpha_train, &clip_train);
    *noise = eq_noise_term(k, data_sigma, alpha_data);

    /* Scale the Farrow error from its mean over |d| <= 1/16 to the drift of the body */
    double ppm = model.built || model.sco_set ? model.sco_ppm : model.channel.sco_ppm;
    if (ppm != 0.0) {
        load_farrow_error();
        double reach = 16.0 * 511.5 * fabs(ppm) * 1e-6;
        *interp = farrow_error[k] * reach * reach + leak_residual(k, ppm);
    }

    /*
     * Average the training noise over two symbols and the smoothing window.
     * The training clips identically in both symbols, and its low crest
     * factor clips it far less than a Gaussian body, so its clipping error
     * is taken from the known symbol itself.
     */
    int index = 0, count = 0;
    for (int j = 1; j < k; j++)
        index += is_active(j);
    for (int j = index - model.smooth; j <= index + model.smooth; j++)
        count += j >= 0 && j < active_count();
    (void)clip_train;
    *estimate = 0.5 * eq_noise_term(k, train_sigma, alpha_train) / count +
                eq_training_clip(k, train_sigma);
    return 1.0 / (*clip + *noise + *interp + *estimate);
}

/* Effective SNR of a subcarrier in dB, and its four terms relative to the point */
double pvl_model_rx_snr_db(int k, double *clip, double *noise, double *interp, double *estimate)
{
    double snr = eq_snr_terms(k, clip, noise, interp, estimate);
    return snr > 0.0 ? 10.0 * log10(snr) : -99.0;
}

double pvl_model_rx_evm_zf_db(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f || pvl_model_rx_frame(frame))
        return 0.0;
    return f->evm_zf_db;
}

double pvl_model_rx_evm_mmse_db(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f || pvl_model_rx_frame(frame))
        return 0.0;
    return f->evm_mmse_db;
}

/* Mean error of Y / Heff on one subcarrier over the data symbols of a frame, in dB */
double pvl_model_rx_k_error_db(int frame, int k)
{
    frame_t *f = frame_of(frame);
    if (!f || k < 1 || k >= NHALF || pvl_model_rx_frame(frame) || !f->k_count[k])
        return 0.0;
    return 10.0 * log10(f->k_error[k] / f->k_count[k] + 1e-30);
}

/* Mean relative error e / x of one subcarrier over the data symbols of a frame */
int pvl_model_rx_k_common(int frame, int k, double *re, double *im)
{
    frame_t *f = frame_of(frame);
    *re = 0.0;
    *im = 0.0;
    if (!f || k < 1 || k >= NHALF || pvl_model_rx_frame(frame) || !f->k_count[k])
        return -1;
    *re = creal(f->k_common[k]) / f->k_count[k];
    *im = cimag(f->k_common[k]) / f->k_count[k];
    return 0;
}

/* Leakage residual that the rate term of a data subcarrier carries, in dB */
double pvl_model_rx_leak_db(int k)
{
    ensure_init();
    double ppm = model.built || model.sco_set ? model.sco_ppm : model.channel.sco_ppm;
    double x = is_active(k) ? leak_residual(k, ppm) : 0.0;
    return x > 0.0 ? 10.0 * log10(x) : -999.0;
}

/*
 * Effective SNR of a header subcarrier in dB and its terms: the header is
 * equalized with rho = 1 and its rate term is the header body's own drift
 * leakage plus the kernel's residual. clip is the Bussgang clipping noise of
 * the training drive, which the header's SNR leaves out.
 */
double pvl_model_rx_header_snr_db(int k, double *clip, double *noise, double *drift,
                                  double *estimate)
{
    double data_noise, interp;
    *clip = *noise = *drift = *estimate = 0.0;
    if (k < 1 || k >= NHALF || !is_active(k))
        return -99.0;
    eq_snr_terms(k, clip, &data_noise, &interp, estimate);
    double alpha;
    eq_clip_terms(drive_sigma(), &alpha, clip);
    *noise = eq_noise_term(k, drive_sigma(), alpha);
    double ppm = model.built || model.sco_set ? model.sco_ppm : model.channel.sco_ppm;
    *drift = leak_header(k, ppm);
    return -10.0 * log10(*clip + *noise + *drift + *estimate);
}

/*
 * Error that the header's pilot gain and slope leave at subcarrier k,
 * relative to the point. Of the noise at pilots 0 to 13 the gain keeps 1/14,
 * and the slope from the six pairs 256 subcarriers apart an angle variance
 * of 1/6, which grows with the distance from the pilots' centre at k = 225.
 * The header body's own leakage adds 126 |rate| RMS to the gain and 125
 * |rate| samples RMS to the slope, as the channel estimation section states.
 */
double pvl_model_rx_header_pilot(int k)
{
    double clip, noise, drift, estimate, mean = 0.0;
    if (k < 1 || k >= NHALF || !is_active(k))
        return 0.0;
    for (int m = 0; m < 14; m++) {
        pvl_model_rx_header_snr_db(17 + 32 * m, &clip, &noise, &drift, &estimate);
        mean += (clip + noise + estimate) / 14.0;
    }
    double span = (k - 225.0) / 256.0;
    double ppm = model.built || model.sco_set ? model.sco_ppm : model.channel.sco_ppm;
    double rate = fabs(ppm) * 1e-6;
    double gain = 126.0 * rate;
    double slope = 2.0 * M_PI * k * 125.0 * rate / NFFT;
    return mean * (1.0 / 14.0 + span * span / 6.0) + gain * gain + slope * slope;
}

/* Share of the header pilot term that the noise at the pilots leaves */
double pvl_model_rx_header_pilot_noise(int k)
{
    double clip, noise, drift, estimate, mean = 0.0;
    if (k < 1 || k >= NHALF || !is_active(k))
        return 0.0;
    for (int m = 0; m < 14; m++) {
        pvl_model_rx_header_snr_db(17 + 32 * m, &clip, &noise, &drift, &estimate);
        mean += (clip + noise + estimate) / 14.0;
    }
    double span = (k - 225.0) / 256.0;
    return mean * (1.0 / 14.0 + span * span / 6.0);
}

static struct {
    const frame_t *frame;
    uint64_t header;
    double ppm;
    int aco;
    double error[NHALF];
} hleak;

/*
 * Drift error of one frame's own header, relative to the point, without
 * noise: the header body's bins drift as in leak_prepare, with the frame's
 * clipped drive as the sources instead of random ones, and the pilot gain
 * and slope are then measured on the drifted bins and removed as
 * rx_pilot_estimate does. The channel is taken as flat. The residual that the
 * kernel leaves in H from the training is not included.
 */
static void header_leak_prepare(const frame_t *f)
{
    double ppm = model.built || model.sco_set ? model.sco_ppm : model.channel.sco_ppm;
    if (hleak.frame == f && hleak.header == f->header && hleak.ppm == ppm &&
        hleak.aco == model.aco)
        return;
    memset(hleak.error, 0, sizeof(hleak.error));
    hleak.frame = f;
    hleak.header = f->header;
    hleak.ppm = ppm;
    hleak.aco = model.aco;
    if (!f->spec || !f->body || ppm == 0.0)
        return;

    /* Take the sources from the clipped drive of the header body */
    const cplx *x = f->spec + (size_t)PVL_SYM_HEADER * NHALF;
    const double *body = f->body + (size_t)PVL_SYM_HEADER * NFFT;
    double scale = f->scale[PVL_SYM_HEADER];
    double bias = model.aco ? 0.0 : 0.5;
    cplx w[NFFT];
    for (int t = 0; t < NFFT; t++) {
        double drive = bias + body[t];
        drive = drive < 0 ? 0 : drive > 1 ? 1 : drive;
        w[t] = led_curve(drive) / (NFFT * scale);
    }
    fft_complex(w, NFFT, 0);

    /* Drift every bin over the positive and mirrored negative frequencies */
    double rate = ppm * 1e-6;
    cplx y[NHALF];
    for (int k = 1; k < NHALF; k++) {
        cplx sum = 0;
        for (int m = 1; m < NHALF; m++)
            sum += w[m] * drift_kernel(m - k, m * rate) +
                   conj(w[m]) * drift_kernel(-m - k, -m * rate);
        y[k] = sum;
    }

    /* Measure and remove the pilot gain and slope, as for a data symbol */
    cplx h[NHALF];
    for (int k = 0; k < NHALF; k++)
        h[k] = 1.0;
    cplx gain;
    double slope;
    rx_pilot_estimate(h, y, x, &gain, &slope);
    for (int k = 1; k < NHALF; k++) {
        if (!is_active(k) || creal(x[k] * conj(x[k])) == 0.0)
            continue;
        cplx e = y[k] / (gain * cexp(I * slope * k)) - x[k];
        hleak.error[k] = creal(e * conj(e)) / creal(x[k] * conj(x[k]));
    }
}

/* Drift error of one frame's own header subcarrier in dB, relative to the point */
double pvl_model_rx_header_leak_db(int frame, int k)
{
    frame_t *f = frame_of(frame);
    if (!f || k < 1 || k >= NHALF)
        return -999.0;
    header_leak_prepare(f);
    return hleak.error[k] > 0.0 ? 10.0 * log10(hleak.error[k]) : -999.0;
}

/* Transmitted point of a header subcarrier, 0 where the header sends none */
int pvl_model_header_point(int frame, int k, double *re, double *im)
{
    frame_t *f = frame_of(frame);
    *re = 0.0;
    *im = 0.0;
    if (!f || !f->spec || k < 1 || k >= NHALF || is_pilot(k))
        return 0;
    cplx x = f->spec[(size_t)PVL_SYM_HEADER * NHALF + k];
    *re = creal(x);
    *im = cimag(x);
    return cabs(x) > 0.0;
}

/* Mean error of one subcarrier with the specified pilot gain and slope, in dB */
double pvl_model_rx_k_error_pilot_db(int frame, int k)
{
    frame_t *f = frame_of(frame);
    if (!f || k < 1 || k >= NHALF || pvl_model_rx_frame(frame) || !f->k_count[k])
        return 0.0;
    return 10.0 * log10(f->k_error_pilot[k] / f->k_count[k] + 1e-30);
}

/* EVM of a frame with the specified pilot gain and slope */
double pvl_model_rx_evm_pilot_db(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f || pvl_model_rx_frame(frame))
        return 0.0;
    return f->evm_pilot_db;
}

/*
 * Mean inverse SNR of one subcarrier over the data symbols of a frame, in dB,
 * as the equalizer's formula gives it from this receiver's noise estimate and
 * pilot gain: the noise alone for zero forcing, and with MMSE the estimation
 * error of the window, the clipping noise of each symbol's own drive sigma
 * and the interpolation error.
 */
double pvl_model_rx_k_claim_db(int frame, int k, int mmse)
{
    frame_t *f = frame_of(frame);
    if (!f || k < 1 || k >= NHALF || pvl_model_rx_frame(frame) || !f->k_count[k])
        return 0.0;
    return 10.0 * log10(f->k_claim[mmse ? 1 : 0][k] / f->k_count[k] + 1e-30);
}

/* Weights of the trackers at DATA symbol n, for the depth in use */
static double track_weight(int table, int n)
{
    track_make_tables();
    int j = track_index(n, eqf.depth);
    if (j == 0)
        return table == TRACK_WR ? 0.0 : 1.0;
    return track_tables[table][j] / 32768.0;
}

static double track_gain_weight(int n)
{
    return track_weight(TRACK_WG, n);
}

static double track_offset_weight(int n)
{
    return track_weight(TRACK_WO, n);
}

static double track_rate_weight(int n)
{
    return track_weight(TRACK_WR, n);
}

/*
 * Expected error of the tracked pilot gain and slope. Each DATA symbol's raw
 * gain (at k = 0, derotated by its own slope) and raw slope are linear in its
 * pilots' errors, so the covariance of the trackers follows from the weights
 * alone. The errors that change from symbol to symbol (noise, clipping noise
 * and the Farrow error) are averaged, while the channel estimate's error at
 * the pilots and the kernel's residual are the same in every symbol of a
 * frame and pass the trackers unchanged.
 */
typedef struct {
    double gain[2][2];
    double slope;
    double cross;
    double center;
    double own_im;
    double own_cross;
} pilot_cov_t;

static void track_pilot_cov(int fixed, pilot_cov_t *c)
{
    double alpha[NUM_PILOTS], beta[NUM_PILOTS], s[NUM_PILOTS], power[NUM_PILOTS];
    double energy = 0.0, pairs = 0.0, center = 0.0;
    memset(c, 0, sizeof(*c));
    memset(beta, 0, sizeof(beta));
    double ppm = model.built || model.sco_set ? model.sco_ppm : model.channel.sco_ppm;
    for (int m = 0; m < NUM_PILOTS; m++) {
        int k = 17 + 32 * m;
        double clip, noise, interp, estimate;
        eq_snr_terms(k, &clip, &noise, &interp, &estimate);
        double residual = leak_residual(k, ppm);
        s[m] = fixed ? estimate + residual : clip + noise + interp - residual;
        power[m] = eq_channel_power(k);
    }
    for (int m = 0; m < TRACK_PILOTS; m++) {
        energy += power[m];
        center += power[m] * (17 + 32 * m);
    }
    for (int m = 8; m < TRACK_PILOTS; m++)
        pairs += power[m] * power[m - 8];
    for (int m = 0; m < TRACK_PILOTS; m++)
        alpha[m] = power[m] / energy;
    for (int m = 8; m < TRACK_PILOTS; m++) {
        beta[m] += power[m] * power[m - 8] / pairs;
        beta[m - 8] -= power[m] * power[m - 8] / pairs;
    }
    c->center = center / energy;

    /* Each pilot's relative error has s / 2 in each component */
    double re = 0.0, im = 0.0, angle = 0.0, cross = 0.0;
    for (int m = 0; m < TRACK_PILOTS; m++) {
        re += alpha[m] * alpha[m] * s[m] / 2.0;
        im += alpha[m] * alpha[m] * s[m] / 2.0;
        angle += beta[m] * beta[m] * s[m] / 2.0;
        cross += alpha[m] * beta[m] * s[m] / 2.0;
    }

    /* The gain at k = 0 takes -center / 256 of the slope's angle error */
    double lever = c->center / 256.0;
    c->own_im = im;
    c->own_cross = cross;
    c->gain[0][0] = re;
    c->gain[1][1] = im - 2.0 * lever * cross + lever * lever * angle;
    c->slope = angle;
    c->cross = cross - lever * angle;
}

/*
 * One tracker step as x' = A x + B u, with the state (gain re, gain im, slope
 * offset, slope rate) and the inputs (the raw gain's own error, re and im,
 * and the slope's angle error), the slope in radians of the lag-256 angle.
 * The gain is the average at the pilots' centre k = 225: the raw gain's error
 * holds -centre / 256 of its slope's angle error, and its turn to k = 225 by
 * its own slope adds 225 / 256 of it. At the floor of the weights the kept
 * average is moved by 225 / 256 of the previous rate, the delay's predicted
 * change. The output gain at
 * k = 0 takes -225 / 256 of the offset, so the error at k pivots at 225.
 */
static void track_matrices(int n, double centre, double a[4][4], double b[4][3])
{
    double wg = track_gain_weight(n);
    double wo = track_offset_weight(n);
    double wr = track_rate_weight(n);
    double turn = 225.0 / 256.0;
    double own = centre / 256.0;
    memset(a, 0, sizeof(double) * 16);
    memset(b, 0, sizeof(double) * 12);
    a[0][0] = 1.0 - wg;
    a[1][1] = 1.0 - wg;
    if (n > 0 && track_index(n, eqf.depth) == track_clamped_depth(eqf.depth) - 1)
        a[1][3] = (1.0 - wg) * turn;
    a[2][2] = 1.0 - wo;
    a[2][3] = 1.0 - wo;
    a[3][2] = -wr;
    a[3][3] = 1.0 - wr;
    b[0][0] = wg;
    b[1][1] = wg;
    b[1][2] = wg * (turn - own);
    b[2][2] = wo;
    b[3][2] = wr;
}

/*
 * Covariance of the tracked values at DATA symbol n: state (gain re, gain im,
 * slope offset, slope rate) with the slope in radians of the lag-256 angle.
 */
static struct {
    int ready;
    int count;
    double key[4];
    double *state;
    double fixed[4];
} trkc;

/* Settings that the cached covariances depend on */
static double track_key_value(int i)
{
    double ppm = model.built || model.sco_set ? model.sco_ppm : model.channel.sco_ppm;
    switch (i) {
    case 0:
        return ppm + 1000.0 * model.aco + 1e4 * model.channel.led_corner;
    case 1:
        return eq_noise_var();
    case 2:
        return eqf.depth;
    default:
        return drive_sigma() * eq_data_gain() + 10.0 * model.smooth;
    }
}

static int track_prepare(int count)
{
    double key[4];
    for (int i = 0; i < 4; i++)
        key[i] = track_key_value(i);
    if (trkc.ready && trkc.count >= count && !memcmp(key, trkc.key, sizeof(key)))
        return 0;
    if (count < 256)
        count = 256;
    free(trkc.state);
    trkc.state = calloc((size_t)count * 16, sizeof(double));
    if (!trkc.state)
        return -1;
    pilot_cov_t v, f;
    track_pilot_cov(0, &v);
    track_pilot_cov(1, &f);

    /* Input covariance of the raw gain's own error (re, im) and the slope's angle error */
    double q[3][3] = {{v.gain[0][0], 0.0, 0.0},
                      {0.0, v.own_im, v.own_cross},
                      {0.0, v.own_cross, v.slope}};
    double p[4][4];
    memset(p, 0, sizeof(p));
    for (int n = 0; n < count; n++) {
        double a[4][4], b[4][3];
        track_matrices(n, v.center, a, b);
        double ap[4][4], next[4][4];
        memset(ap, 0, sizeof(ap));
        for (int i = 0; i < 4; i++)
            for (int j = 0; j < 4; j++)
                for (int l = 0; l < 4; l++)
                    ap[i][j] += a[i][l] * p[l][j];
        for (int i = 0; i < 4; i++)
            for (int j = 0; j < 4; j++) {
                double sum = 0.0;
                for (int l = 0; l < 4; l++)
                    sum += ap[i][l] * a[j][l];
                for (int l = 0; l < 3; l++)
                    for (int m = 0; m < 3; m++)
                        sum += b[i][l] * q[l][m] * b[j][m];
                next[i][j] = sum;
            }
        memcpy(p, next, sizeof(p));
        memcpy(trkc.state + (size_t)n * 16, p, sizeof(p));
    }
    trkc.fixed[0] = f.gain[0][0];
    trkc.fixed[1] = f.gain[1][1];
    trkc.fixed[2] = f.slope;
    trkc.fixed[3] = f.cross;
    trkc.count = count;
    memcpy(trkc.key, key, sizeof(key));
    trkc.ready = 1;
    return 0;
}

/* Averaged part of the error at subcarrier k of DATA symbol n, relative to the point */
static double track_random_term(int n, int k)
{
    const double *p = trkc.state + (size_t)n * 16;
    double lever = (k - 225.0) / 256.0;
    return p[0] + p[5] + 2.0 * lever * p[6] + lever * lever * p[10];
}

/* Fixed part, the same in every symbol of the frame */
static double track_fixed_term(int k)
{
    double lever = k / 256.0;
    return trkc.fixed[0] + trkc.fixed[1] + 2.0 * lever * trkc.fixed[3] + lever * lever * trkc.fixed[2];
}

/* Per-pilot error variances that the terms take: those that change with each symbol, and the fixed ones */
int pvl_model_rx_track_inputs(double *random, double *fixed)
{
    ensure_init();
    double ppm = model.built || model.sco_set ? model.sco_ppm : model.channel.sco_ppm;
    for (int m = 0; m < NUM_PILOTS; m++) {
        int k = 17 + 32 * m;
        double clip, noise, interp, estimate;
        eq_snr_terms(k, &clip, &noise, &interp, &estimate);
        double residual = leak_residual(k, ppm);
        random[m] = clip + noise + interp - residual;
        fixed[m] = estimate + residual;
    }
    return TRACK_PILOTS;
}

/* Entry j of a tracker table: 0 to 6 for WG, WO, WR, TG, TO, SG and SO */
int pvl_model_track_table(int table, int j)
{
    if (table < 0 || table >= TRACK_TABLES || j < 0 || j >= TRACK_ENTRIES)
        return -1;
    track_make_tables();
    return (int)track_tables[table][j];
}

double pvl_model_rx_track_term(int symbol, int k)
{
    ensure_init();
    if (symbol < 0 || k < 1 || k >= NHALF || !is_active(k) || track_prepare(symbol + 1))
        return 0.0;
    return track_random_term(symbol, k) + track_fixed_term(k);
}

/*
 * Mean error power over DATA 0 to count - 1 at subcarrier k, averaged and
 * fixed parts together, with the effective degrees of freedom of that mean
 * (Satterthwaite, from the covariance over the symbols), and the fixed part
 * alone. The real part of the error is driven by the raw gains' real parts,
 * the imaginary part by their imaginary parts and the slopes.
 */
#define TRACK_DOF_SYMBOLS 512

double pvl_model_rx_track_mean(int count, int k, double *dof, double *fixed)
{
    ensure_init();
    *dof = 2.0;
    *fixed = 0.0;
    if (count > TRACK_DOF_SYMBOLS)
        count = TRACK_DOF_SYMBOLS;
    if (count < 1 || k < 1 || k >= NHALF || track_prepare(count))
        return 0.0;
    *fixed = track_fixed_term(k);
    size_t size = (size_t)count * count;
    double *hr = calloc(size * 3, sizeof(double));
    double *hi = calloc(size * 3, sizeof(double));
    double *cr = calloc(size, sizeof(double));
    double *ci = calloc(size, sizeof(double));
    if (!hr || !hi || !cr || !ci) {
        free(hr);
        free(hi);
        free(cr);
        free(ci);
        return 0.0;
    }
    pilot_cov_t v;
    track_pilot_cov(0, &v);
    double q[3][3] = {{v.gain[0][0], 0.0, 0.0},
                      {0.0, v.own_im, v.own_cross},
                      {0.0, v.own_cross, v.slope}};
    double lever = (k - 225.0) / 256.0;
    double fixed_lever = k / 256.0;

    /* Responses of the error at k, real and imaginary, to each input of symbol m */
    for (int m = 0; m < count; m++)
        for (int in = 0; in < 3; in++) {
            double x[4] = {0.0, 0.0, 0.0, 0.0};
            for (int n = m; n < count; n++) {
                double a[4][4], b[4][3], next[4];
                track_matrices(n, v.center, a, b);
                for (int i = 0; i < 4; i++) {
                    next[i] = n == m ? b[i][in] : 0.0;
                    for (int l = 0; l < 4; l++)
                        next[i] += a[i][l] * x[l];
                }
                memcpy(x, next, sizeof(x));
                hr[((size_t)n * count + m) * 3 + in] = x[0];
                hi[((size_t)n * count + m) * 3 + in] = x[1] + lever * x[2];
            }
        }

    /* Covariances of the real and imaginary parts over the symbols, the fixed part in every entry */
    double fixed_re = trkc.fixed[0];
    double fixed_im =
        trkc.fixed[1] + 2.0 * fixed_lever * trkc.fixed[3] + fixed_lever * fixed_lever * trkc.fixed[2];
    for (int n = 0; n < count; n++)
        for (int j = 0; j <= n; j++) {
            double r = fixed_re, i = fixed_im;
            for (int m = 0; m <= j; m++) {
                const double *rn = hr + ((size_t)n * count + m) * 3;
                const double *rj = hr + ((size_t)j * count + m) * 3;
                const double *in_ = hi + ((size_t)n * count + m) * 3;
                const double *ij = hi + ((size_t)j * count + m) * 3;
                for (int a = 0; a < 3; a++)
                    for (int b = 0; b < 3; b++) {
                        r += rn[a] * q[a][b] * rj[b];
                        i += in_[a] * q[a][b] * ij[b];
                    }
            }
            cr[(size_t)n * count + j] = cr[(size_t)j * count + n] = r;
            ci[(size_t)n * count + j] = ci[(size_t)j * count + n] = i;
        }
    double trace = 0.0, square = 0.0;
    for (int n = 0; n < count; n++)
        trace += cr[(size_t)n * count + n] + ci[(size_t)n * count + n];
    for (size_t i = 0; i < size; i++)
        square += cr[i] * cr[i] + ci[i] * ci[i];
    free(hr);
    free(hi);
    free(cr);
    free(ci);
    *dof = square > 0.0 ? trace * trace / square : 2.0;
    return trace / count;
}

/* RMS error of the tracked slope at DATA symbol n in samples, and of the raw slope */
double pvl_model_rx_track_slope(int symbol, double *raw)
{
    ensure_init();
    *raw = 0.0;
    if (symbol < 0 || track_prepare(symbol + 1))
        return 0.0;
    const double *p = trkc.state + (size_t)symbol * 16;
    double scale = NFFT / (2.0 * M_PI * 256.0);
    pilot_cov_t v;
    track_pilot_cov(0, &v);
    *raw = scale * sqrt(v.slope + trkc.fixed[2]);
    return scale * sqrt(p[10] + trkc.fixed[2]);
}

/*
 * Fill a loading table from the effective SNR: the most bits, up to
 * max_bits, whose square QAM needs no more than the SNR less the gap.
 */
int pvl_model_loading_from_snr(int table, double gap_db, int max_bits)
{
    ensure_init();
    if (table < 0 || table >= NUM_TABLES)
        return -1;
    int total = 0;
    for (int k = 0; k < NHALF; k++) {
        int bits = 0;
        if (is_data(k)) {
            double c, n, i, e;
            double snr = eq_snr_terms(k, &c, &n, &i, &e);
            double levels = log2(1.0 + snr / pow(10.0, gap_db / 10.0));
            bits = (int)floor(levels);
            if (bits > max_bits)
                bits = max_bits;
            if (bits < 0)
                bits = 0;
        }
        model.tables[table][k] = (uint8_t)bits;
        total += bits;
    }
    return total;
}

/* Bit-exact equalizer terms: clip unit, SNR float, demapper weight and statistics */

static void eq_set_register(int addr, int value)
{
    switch (addr) {
    case 0x134:
        eqf.clip_low = eqf.shadow_low = ((value & 0xFFFF) ^ 0x8000) - 0x8000;
        eqf.clip_high = eqf.shadow_high = (((value >> 16) & 0xFFFF) ^ 0x8000) - 0x8000;
        break;
    case 0x144:
        eqf.mmse = eqf.shadow_mmse = value & 1;
        eqf.depth = eqf.shadow_depth = (value >> 8) & 63;
        break;
    case 0x008:
        if ((value & 4) && eqf.commits < MAX_COMMITS) {
            eqf.commit_index[eqf.commits] = model.next;
            eqf.commit_mmse[eqf.commits] = eqf.shadow_mmse;
            eqf.commit_depth[eqf.commits] = eqf.shadow_depth;
            eqf.commit_low[eqf.commits] = eqf.shadow_low;
            eqf.commit_high[eqf.commits] = eqf.shadow_high;
            eqf.commits++;
        }
        break;
    default:
        break;
    }
}

/* Take the equalizer settings of the epoch that a frame carries */
static void eq_frame_epoch(int64_t boundary)
{
    for (int i = eqf.commits - 1; i >= 0; i--) {
        if (eqf.commit_index[i] <= boundary - OFS_PREAMBLE) {
            eqf.mmse = eqf.commit_mmse[i];
            eqf.depth = eqf.commit_depth[i];
            eqf.clip_low = eqf.commit_low[i];
            eqf.clip_high = eqf.commit_high[i];
            return;
        }
    }
}

static int eq_active_index(int k)
{
    return model.aco ? (k - 1) / 2 : k - 1;
}

static int64_t eq_snr_float(int k, int64_t noise, int64_t r, int sh, int q, int64_t kq)
{
    const int64_t top = ((int64_t)1 << 36) - 1;

    /* Add the estimation error of the smoothed channel */
    int64_t nt = noise;
    if (eqf.mmse) {
        int i = eq_active_index(k);
        int w = model.smooth;
        int c = (i < w ? i : w) + (active_count() - 1 - i < w ? active_count() - 1 - i : w) + 1;
        int64_t recip = (int64_t)floor(32768.0 / c + 0.5);
        nt = noise + rnd_shift(noise * recip, 16);
    }

    /* Form the inverse SNR in 2^-30 units */
    int64_t a = nt * r;
    int v = 2 * q - sh + 12;
    int64_t ia;
    if (v >= 0)
        ia = a && bit_length((uint64_t)a) + v > 36 ? top : a << v;
    else
        ia = a >> -v;
    if (ia > top)
        ia = top;
    int64_t j = ia + kq;
    if (j > top)
        j = top;
    if (j == 0)
        return 0xFFFF;

    /* Invert it into the float */
    int t = bit_length((uint64_t)j) - 24;
    if (t < 0)
        t = 0;
    int s2;
    int64_t r2;
    fx_recip(j >> t, &s2, &r2);
    int exp;
    int64_t frac = 0;
    if (r2 == 0x8000) {
        exp = 38 - s2 - t;
    } else {
        int64_t f = ((r2 & 0x3FFF) + 4) >> 3;
        if (f == 2048) {
            exp = 38 - s2 - t;
        } else {
            exp = 37 - s2 - t;
            frac = f;
        }
    }
    if (exp > 31)
        return 0xFFFF;
    if (exp < 0)
        exp = 0;
    return ((int64_t)exp << 11) | frac;
}

static void eq_weight(int64_t snr, int64_t scale, int64_t gm, int ge, int64_t *weight, int *shift)
{
    int exp = (int)((snr >> 11) & 31);
    int64_t product = exp ? (2048 + (snr & 2047)) * scale : 0;
    int z = 0;
    int64_t pm = 0;
    if (product) {
        z = 32 - bit_length((uint64_t)product);
        pm = ((product << z) & 0xFFFFFFFFLL) >> 16;
    }
    int64_t k = (pm * gm) >> 16;
    int h = z + ge - exp - 6;
    if (h > 38)
        h = 38;
    if (h < 8 && k != 0) {
        k = 65535;
        h = 8;
    }
    *weight = k;
    *shift = h;
}

static int64_t eq_snr_field(int64_t snr)
{
    int exp = (int)((snr >> 11) & 31);
    if (!exp)
        return 0;
    int m = (int)((snr & 2047) >> 5);
    int64_t t = (int64_t)floor(256.0 * log2(1.0 + m / 64.0) + 0.5);
    return quarter_db(256 * (int64_t)(exp - 8) + t);
}

static int64_t eq_snr_fixed(int64_t snr)
{
    int exp = (int)((snr >> 11) & 31);
    if (!exp)
        return 0;
    int64_t mant = 2048 + (snr & 2047);
    int64_t x = exp >= 13 ? mant << (exp - 13) : mant >> (13 - exp);
    return x > ((int64_t)1 << 30) ? (int64_t)1 << 30 : x;
}

/* Gaussian tail tables in 2^-32 units at x = i / 16 */
static int64_t eq_table(int which, int i)
{
    if (i >= 128)
        return 0;
    double x = i / 16.0;
    double tail = 0.5 * erfc(x / M_SQRT2);
    double pdf = exp(-0.5 * x * x) / sqrt(2.0 * M_PI);
    double value = which == 0 ? tail : which == 1 ? pdf - x * tail : (1.0 + x * x) * tail - x * pdf;
    return (int64_t)floor(4294967296.0 * value + 0.5);
}

static int64_t eq_table_at(int which, int64_t d)
{
    int i = (int)(d >> 8);
    int64_t f = d & 255;
    int64_t a = eq_table(which, i);
    int64_t b = eq_table(which, i + 1);
    return a - (((a - b) * f) >> 8);
}

static int64_t eq_isqrt(int64_t x)
{
    int64_t r = (int64_t)sqrt((double)x);
    while (r * r > x)
        r--;
    while ((r + 1) * (r + 1) <= x)
        r++;
    return r;
}

/* Attenuation (2^-23) and clipping noise (2^-32 of sigma^2) at rail distances in Q3.12 sigma */
static void eq_clip_tables(int64_t up, int64_t low, int64_t *attenuation, int64_t *clip_noise)
{
    int64_t qu = eq_table_at(0, up), m1u = eq_table_at(1, up), m2u = eq_table_at(2, up);
    int64_t ql = eq_table_at(0, low), m1l = eq_table_at(1, low), m2l = eq_table_at(2, low);
    const int64_t top = ((int64_t)1 << 32) - 1;
    int64_t kc;
    if (model.aco) {
        *attenuation = rnd_shift(((int64_t)1 << 31) - qu, 9);
        int64_t s = qu >> 16;
        kc = (m2u >> 1) - s * s;
    } else {
        *attenuation = rnd_shift(((int64_t)1 << 32) - qu - ql, 9);
        int64_t s = (qu + ql) >> 16;
        int64_t m = (int64_t)(ones(m1u - m1l) >> 16);
        kc = m2u + m2l - s * s - m * m;
    }
    *clip_noise = kc < 0 ? 0 : kc > top ? top : kc;
}

/*
 * Attenuation and clipping noise for a window variance. A DCO data symbol
 * refers its clipped variance back to sigma once.
 */
static void eq_clip_eval(int64_t window_var, int refer, int64_t *attenuation,
                         int64_t *clip_noise)
{
    int64_t vd = window_var - eqf.noise;
    if (vd < 0)
        vd = 0;
    int w = bit_length((uint64_t)vd) - 16;
    if (w < 0)
        w = 0;
    int64_t vt = (vd >> w) * eqf.inverse_gain;
    int64_t up = 32767, low = 32767;
    if (vt) {
        int e = w - 12;
        int64_t x = vt;
        int e2 = e;
        if (e & 1) {
            x = vt << 1;
            e2 = e - 1;
        }
        int64_t sq = eq_isqrt(x);
        int ss;
        int64_t rs;
        fx_recip(sq, &ss, &rs);
        int64_t du = eqf.clip_high - model.bias_reg;
        int64_t dl = model.bias_reg - eqf.clip_low;
        du = du < 0 ? 0 : du;
        dl = dl < 0 ? 0 : dl;
        up = rnd_any(du * rs, 3 + ss + e2 / 2);
        low = rnd_any(dl * rs, 3 + ss + e2 / 2);
        up = up > 32767 ? 32767 : up;
        low = low > 32767 ? 32767 : low;
    }
    eq_clip_tables(up, low, attenuation, clip_noise);
    if (!vt || !refer)
        return;

    /* Take the clipped variance over sigma^2, relative to the zero clip's own in ACO */
    const int64_t top = ((int64_t)1 << 32) - 1;
    int64_t r;
    if (model.aco) {
        int64_t m1u = eq_table_at(1, up);
        int64_t m2u = eq_table_at(2, up);
        int64_t gap = (eq_table(1, 0) - m1u) >> 16;
        int64_t x = ((int64_t)1 << 31) - m2u - ((up * (m1u >> 16)) << 5) - gap * gap;
        x = x < 0 ? 0 : x > top ? top : x;
        r = ((x >> 4) * 751) >> 4;
    } else {
        int64_t a = *attenuation >> 7;
        r = a * a + *clip_noise;
    }
    if (r > top)
        r = top;
    int64_t scale = 32768 + (r >> 17);
    eq_clip_tables((up * scale) >> 16, (low * scale) >> 16, attenuation, clip_noise);
}

static void eq_clip_frame(const ival_t *h, const int64_t *noise, int64_t train1_var,
                          int64_t train2_var)
{
    int64_t sum_h = 0, sum_low = 0, sum_n = 0;
    int seen = 0;
    for (int k = 1; k < NHALF; k++) {
        if (!is_active(k))
            continue;
        int64_t e = h[k].re * h[k].re + h[k].im * h[k].im;
        sum_h += e;
        if (seen < 8)
            sum_low += e;
        seen++;
        sum_n += noise[k];
    }
    eqf.frame_valid = 0;
    eqf.train_alpha = 0;
    eqf.noise = rnd_shift(sum_n, model.aco ? 4 : 5);
    if (!sum_h || !sum_low)
        return;
    int t1 = bit_length((uint64_t)sum_h) - 24;
    if (t1 < 0)
        t1 = 0;
    int sh;
    int64_t rh;
    fx_recip(sum_h >> t1, &sh, &rh);
    int u1 = bit_length((uint64_t)sum_low) - 16;
    if (u1 < 0)
        u1 = 0;
    int64_t g = (sum_low >> u1) * rh;
    eqf.inverse_gain = usat(rnd_any((g >> 4) * (model.aco ? 751 : 511), sh + t1 + 2 - u1), 16);
    if (!eqf.inverse_gain)
        return;
    eqf.frame_valid = 1;

    /* Take the training's attenuation from the mean of its two window variances */
    int64_t kc;
    eq_clip_eval(rnd_shift(train1_var + train2_var, 1), 0, &eqf.train_alpha, &kc);
    if (eqf.train_alpha)
        fx_recip(eqf.train_alpha, &eqf.train_shift, &eqf.train_recip);
}

static void eq_clip_symbol(int64_t window_var, int64_t *rho, int64_t *kq)
{
    *rho = 16384;
    *kq = 0;
    if (!eqf.mmse || !eqf.frame_valid || !eqf.train_alpha)
        return;
    int64_t attenuation, kc;
    eq_clip_eval(window_var, 1, &attenuation, &kc);
    *rho = usat(rnd_any((attenuation >> 7) * eqf.train_recip, eqf.train_shift - 6), 16);
    if (!attenuation) {
        *kq = ((int64_t)1 << 36) - 1;
        return;
    }
    int sd;
    int64_t rd;
    fx_recip(attenuation, &sd, &rd);
    int64_t rd2 = rnd_shift(rd * rd, 15);
    int tk = bit_length((uint64_t)kc) - 16;
    if (tk < 0)
        tk = 0;
    int64_t value = rnd_any((kc >> tk) * rd2, 2 * sd - 29 - tk);
    *kq = value > ((int64_t)1 << 36) - 1 ? ((int64_t)1 << 36) - 1 : value;
}

/* Clip levels and bias of the transmitter's drive rails in LUT output units, LUT in bypass */
void pvl_model_clip_levels(int *levels, int *bias)
{
    ensure_init();
    double unit = 4.0 * model.channel.adc_scale;
    double dark = model.channel.ambient;
    double centre = model.aco ? dark : dark + led_curve(0.5);
    double high = dark + led_curve(1.0);
    double low = model.aco ? centre : dark + led_curve(0.0);
    int b = (int)floor(unit * centre + 0.5);
    int u = (int)floor(unit * high + 0.5);
    int l = (int)floor(unit * low + 0.5);
    *levels = (int)(((uint32_t)(u & 0xFFFF) << 16) | ((uint32_t)l & 0xFFFF));
    *bias = b & 0xFFFF;
}


/* Link calibration and frame-start timestamp */
#define CAL_ENTRIES 64
#define CAL_SPACING 8
#define HEADER_SCRAMBLE_SEED 0x1A3

#define CAL_COMMITS 16

/*
 * Until the testbench writes a table of its own, the calibration table is the
 * link's and CAL_EN acts as soon as it is written. Once it writes one, every
 * commit records the shadow table and CAL_EN, and a frame takes those of its
 * epoch, like the LLR scale.
 */
static struct {
    int cal_en;
    int own_table;
    int shadow[CAL_ENTRIES];
    int commits;
    int64_t commit_index[CAL_COMMITS];
    int commit_en[CAL_COMMITS];
    int commit_table[CAL_COMMITS][CAL_ENTRIES];
    int frame_en;
    int frame_table[CAL_ENTRIES];
    int64_t loop_rate;
    int64_t loop_weight;
    int64_t fit;
    int64_t rate;
} timing;

/* Fit before its final rounding (2^-19 sample) and its rate as the report gives it */
static int64_t timing_last_fit(int64_t *reported_rate)
{
    *reported_rate = sat(rnd_shift(timing.rate, 3), 16);
    return timing.fit;
}

/* Loop rate and its weight for the next fit */
static void timing_loop(int64_t rate, int64_t weight)
{
    timing.loop_rate = rate;
    timing.loop_weight = weight;
}

static void timing_reset(void)
{
    memset(&timing, 0, sizeof(timing));
}

static void timing_register(int addr, int value)
{
    if (addr == 0x130)
        timing.cal_en = (value >> 8) & 1;

    /* Record the shadow table and CAL_EN at each commit */
    if (addr == 0x008 && (value & 4) && timing.commits < CAL_COMMITS) {
        timing.commit_index[timing.commits] = model.next;
        timing.commit_en[timing.commits] = timing.cal_en;
        memcpy(timing.commit_table[timing.commits], timing.shadow, sizeof(timing.shadow));
        timing.commits++;
    }
}

void pvl_model_set_cal_entry(int entry, int value)
{
    ensure_init();
    if (entry < 0 || entry >= CAL_ENTRIES)
        return;
    timing.own_table = 1;
    timing.shadow[entry] = (int)(((value & 0xFFFF) ^ 0x8000) - 0x8000);
}

/* Take the table and CAL_EN of the epoch that a frame carries */
static void timing_frame_epoch(int64_t boundary)
{
    timing.frame_en = 0;
    memset(timing.frame_table, 0, sizeof(timing.frame_table));
    for (int i = timing.commits - 1; i >= 0; i--) {
        if (timing.commit_index[i] <= boundary - OFS_PREAMBLE) {
            timing.frame_en = timing.commit_en[i];
            memcpy(timing.frame_table, timing.commit_table[i], sizeof(timing.frame_table));
            break;
        }
    }
}

static int timing_entry(int entry)
{
    return timing.own_table ? timing.frame_table[entry] : pvl_model_cal_entry(entry);
}

/* The calibration acts while CAL_EN is set and the table holds a phase other than zero */
static int timing_calibrated(void)
{
    if (!(timing.own_table ? timing.frame_en : timing.cal_en))
        return 0;
    for (int entry = 0; entry < CAL_ENTRIES; entry++)
        if (timing_entry(entry) != 0)
            return 1;
    return 0;
}

/*
 * Link response at subcarrier k: the LED one-pole, which the channel runs at
 * the receiver's sample rate. The model's front end samples the light
 * directly and adds no phase of its own.
 */
static cplx link_response(int k)
{
    double corner = model.channel.led_corner;
    if (corner <= 0)
        return 1.0;
    double alpha = 1.0 - exp(-2.0 * M_PI * corner);
    return alpha / (1.0 - (1.0 - alpha) * cexp(-I * 2.0 * M_PI * k / NFFT));
}

double pvl_model_link_phase(int k)
{
    return carg(link_response(k));
}

/* Quantize the phase at k = 8 (entry + 1) as the calibration window holds it */
int pvl_model_cal_entry(int entry)
{
    if (entry < 0 || entry >= CAL_ENTRIES)
        return 0;
    double turns = pvl_model_link_phase(CAL_SPACING * (entry + 1)) / (2.0 * M_PI);
    int64_t value = (int64_t)floor(turns * 65536.0 + 0.5) & 0xFFFF;
    return (int)(value >= 0x8000 ? value - 0x10000 : value);
}

/* Phase that the receiver subtracts at k, interpolated from the quantized entries */
double pvl_model_cal_phase(int k)
{
    if (k <= 0 || k > CAL_SPACING * CAL_ENTRIES)
        return 0.0;
    int upper = (k + CAL_SPACING - 1) / CAL_SPACING;
    int lower = upper - 1;
    double high = pvl_model_cal_entry(upper - 1);
    double low = lower > 0 ? pvl_model_cal_entry(lower - 1) : 0.0;
    double weight = (double)(k - CAL_SPACING * lower) / CAL_SPACING;
    return (low + weight * (high - low)) * 2.0 * M_PI / 65536.0;
}

/*
 * True arrival of the frame's first sample (the first short-preamble
 * sample) in receiver samples: the transmitted start mapped through the
 * channel's clock and the frame's own shift. The link's phase response is
 * left out, because the calibration table removes it; the channel set has
 * no flat delay.
 */
double pvl_model_true_first(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f)
        return 0.0;
    return raw_of_tx((double)(f->tx_b - OFS_PREAMBLE) + f->shift);
}

/* Drift since the first training body at raw offset t from it, in samples */
double pvl_model_drift(double offset)
{
    return model.built ? offset * (1.0 / model.ratio - 1.0) : 0.0;
}

/* Calibration phase of subcarrier k as the estimator interpolates it, 2^16 per turn */
static int64_t cal_theta(int k)
{
    if (!timing_calibrated())
        return 0;
    int p = k / CAL_SPACING;
    int f = k % CAL_SPACING;
    int64_t low = p > 0 ? timing_entry(p - 1) : 0;
    int64_t high = p < CAL_ENTRIES ? timing_entry(p) : 0;
    return wrap16(low + rnd_shift(f * wrap16(high - low), 3));
}

/* Lag-32 correlation with both bins calibrated */
static ival_t cal_corr32(const ival_t *y, const int *known)
{
    ival_t sum = {0, 0};
    for (int k = 33; k < NHALF; k++) {
        if (!known[k] || !known[k - 32])
            continue;
        ival_t newer = timing_calibrated() ? fx_rot(y[k], wrap16(-cal_theta(k))) : y[k];
        ival_t older = timing_calibrated() ? fx_rot(y[k - 32], wrap16(-cal_theta(k - 32))) : y[k - 32];
        ival_t term = cmul(newer, cconj(older));
        int64_t sign = (int64_t)known[k] * known[k - 32];
        sum.re += sign * term.re;
        sum.im += sign * term.im;
    }
    return sum;
}

/* Lag-256 correlation with the newer bin turned by the difference of the two phases */
static ival_t cal_corr256(const ival_t *y, const int *known)
{
    ival_t sum = {0, 0};
    for (int k = 257; k < NHALF; k++) {
        if (!known[k] || !known[k - 256])
            continue;
        ival_t newer = y[k];
        if (timing_calibrated())
            newer = fx_rot(y[k], wrap16(-wrap16(cal_theta(k) - cal_theta(k - 256))));
        ival_t term = cmul(newer, cconj(y[k - 256]));
        int64_t sign = (int64_t)known[k] * known[k - 256];
        sum.re += sign * term.re;
        sum.im += sign * term.im;
    }
    return sum;
}

static int64_t wrap_bits(int64_t value, int bits)
{
    int64_t span = (int64_t)1 << bits;
    value &= span - 1;
    return value >= span / 2 ? value - span : value;
}

/* Training angle of one symbol: lag 256 unwrapped around the lag-32 angle and blended */
static int64_t training_angle(const ival_t *y, const int *known)
{
    int64_t a = fx_angle(cal_corr32(y, known));
    int64_t b = fx_angle(cal_corr256(y, known));
    int64_t e = wrap16(b - 8 * a);
    int64_t c = e - (e >> 3);
    return wrap_bits(8 * a + c, 19);
}

/*
 * Fine offset of the frame's first sample in 1/64 sample, from the joint fit
 * over both training symbols and the header replay, and with the preamble
 * fit on over the short preamble body (y0) as well. The loop's rate and its
 * weight come from timing_loop.
 */
static int timing_fine(const ival_t *y0, const ival_t *y1, const ival_t *y2, const ival_t *yh,
                       const int *known, uint64_t header, int hdr_ok)
{
    int64_t y_1 = training_angle(y1, known);
    int64_t y_2 = training_angle(y2, known);
    int64_t t_1 = wrap_bits(-y_1 - 16384 * (int64_t)model.backoff, 19);
    int64_t d_2 = wrap_bits(y_1 - y_2, 19);
    int64_t d_3 = wrap_bits(3 * d_2, 19);
    if (hdr_ok) {
        /* Replay the header with its decided, scrambled bits as the known values */
        int values[NHALF];
        uint8_t pilots[511];
        uint8_t scramble[511];
        pn_sequence(SEED_PILOTS, 511, pilots);
        pn_sequence(HEADER_SCRAMBLE_SEED, 511, scramble);
        int copies = model.aco ? HDR_COPIES_ACO : HDR_COPIES_DCO;
        memset(values, 0, sizeof(values));
        int j = 0;
        for (int k = 1; k < NHALF; k++) {
            if (is_pilot(k)) {
                values[k] = 1 - 2 * pilots[pilot_index(k) % 511];
            } else if (is_data(k)) {
                if (j < 64 * copies) {
                    int bit = (int)((header >> (63 - (j % 64))) & 1) ^ scramble[j];
                    values[k] = 1 - 2 * bit;
                }
                j++;
            }
        }
        int64_t y_3 = wrap_bits(8 * (int64_t)fx_angle(cal_corr32(yh, values)), 19);
        d_3 = wrap_bits(y_1 - y_3, 19);
    }
    int64_t loop_rate = timing.loop_rate;
    int64_t weight = timing.loop_weight;
    int64_t fit_rate;
    int64_t centroid;
    int64_t referral;
    int64_t rate;
    if (y0) {
        /* Short preamble body: the 128 bins k = 4m + 2 with their PN values */
        int preamble[NHALF];
        uint8_t seq[128];
        pn_sequence(SEED_PREAMBLE, 128, seq);
        memset(preamble, 0, sizeof(preamble));
        for (int m = 0; m < 128; m++)
            preamble[4 * m + 2] = 1 - 2 * seq[m];
        int64_t y_0 = training_angle(y0, preamble);
        int64_t d_0 = wrap_bits(y_1 - y_0, 19);

        /* Weights 7 : 7 : 7 : 2 at -1088, 0, 1088 and 3264 samples from TRAIN1 */
        int64_t u = -29 * d_0 + 17 * d_2 + 18 * d_3;
        int64_t v = 7 * d_0 + 7 * d_2 + 2 * d_3;
        fit_rate = sat(rnd_shift(39476 * u, 16), 22);
        rate = fit_rate + rnd_shift(weight * (loop_rate - fit_rate), 15);
        centroid = 32 * t_1 + rnd_shift(364722 * v, 18);
        referral = (rate * (997031 - 512 * (int64_t)model.backoff)) >> 20;
    } else {
        int64_t u = 3 * d_2 + 10 * d_3;
        fit_rate = sat(rnd_shift(119622 * u, 16), 22);
        rate = fit_rate + rnd_shift(weight * (loop_rate - fit_rate), 15);
        centroid = 32 * t_1 + 14 * d_2 + 4 * d_3;
        referral = (rate * (5095 - 2 * (int64_t)model.backoff)) >> 12;
    }
    timing.fit = wrap_bits(centroid - referral, 24);
    timing.rate = rate;
    return (int)rnd_shift(timing.fit, 13);
}

/* Resampler, Farrow interpolator and SCO loop of the bit-exact chain */
#define SCO_STEP_LIMIT 262143

/*
 * The pilot error of DATA n reaches the loop after the first sample of DATA
 * n + 2 has left the resampler: its first pilot bin leaves the FFT 1,135
 * clocks after the last sample of DATA n and pg_valid follows 75 clocks
 * later, while DATA n + 2 begins 1,153 clocks after that sample. The loop
 * applies it at DATA n + 3.
 */
#define SCO_ERROR_DELAY 3
#define SCO_SLOTS_BEFORE_HEADER 2

static struct {
    int loaded;
    int ok;
    int kp;
    int ki;
    int frac[4];
    int64_t c[4][5];
    int64_t weight[64];
    int64_t interp[NHALF];
    int64_t residual[2 * NHALF];
    int64_t header_drift[NHALF];
} scof;

static void sco_model_reset(void)
{
    scof.kp = 1024;
    scof.ki = 64;
}

static void sco_set_register(int addr, int value)
{
    if (addr == 0x12C) {
        scof.kp = value & 0xFFFF;
        scof.ki = (value >> 16) & 0xFFFF;
    }
}

/* Open a generated constant header of the RTL, beside the model or above the working folder */
static FILE *open_rtl_header(const char *name)
{
    char path[8192];
    snprintf(path, sizeof(path), "%s", __FILE__);
    char *slash = strrchr(path, '/');
    if (slash) {
        snprintf(slash, sizeof(path) - (size_t)(slash - path), "/../../rtl/%s", name);
        FILE *file = fopen(path, "r");
        if (file)
            return file;
    }
    char dir[4096];
    if (!getcwd(dir, sizeof(dir)))
        return NULL;
    for (;;) {
        snprintf(path, sizeof(path), "%s/rtl/%s", dir, name);
        FILE *file = fopen(path, "r");
        if (file)
            return file;
        slash = strrchr(dir, '/');
        if (!slash || slash == dir)
            return NULL;
        *slash = 0;
    }
}

/* Read a Verilog number such as -16'sd8192 or 24'd53 */
static int verilog_number(const char *text, int64_t *value)
{
    const char *tick = strchr(text, '\'');
    if (!tick)
        return -1;
    const char *digits = tick + 1;
    while (*digits == 's' || *digits == 'd')
        digits++;
    int sign = strchr(text, '-') && strchr(text, '-') < tick ? -1 : 1;
    *value = sign * strtoll(digits, NULL, 10);
    return 0;
}

/* Load the Farrow coefficients, the rate weights and the interpolation table */
static int sco_load_tables(void)
{
    if (scof.loaded)
        return scof.ok ? 0 : -1;
    scof.loaded = 1;
    char line[256];
    int found = 0;
    FILE *file = open_rtl_header("pvl_farrow_coeffs.vh");
    if (!file) {
        set_error("cannot open pvl_farrow_coeffs.vh");
        return -1;
    }
    while (fgets(line, sizeof(line), file)) {
        int k, t;
        char *name = strstr(line, "FARROW_");
        char *equals = strchr(line, '=');
        if (!name || !equals)
            continue;
        if (sscanf(name, "FARROW_FRAC%d", &k) == 1 && k >= 1 && k <= 3) {
            scof.frac[k] = atoi(equals + 1);
            found++;
        } else if (sscanf(name, "FARROW_C%d_%d", &k, &t) == 2 && k >= 1 && k <= 3 && t >= 0 &&
                   t <= 4 && verilog_number(equals + 1, &scof.c[k][t]) == 0) {
            found++;
        }
    }
    fclose(file);
    if (found != 16) {
        set_error("pvl_farrow_coeffs.vh: %d of 16 values read", found);
        return -1;
    }

    found = 0;
    file = open_rtl_header("pvl_chest_weights.vh");
    if (!file) {
        set_error("cannot open pvl_chest_weights.vh");
        return -1;
    }
    while (fgets(line, sizeof(line), file)) {
        char *mark = strstr(line, "// N = ");
        int64_t value;
        int n;
        if (mark && sscanf(mark, "// N = %d", &n) == 1 && n >= 0 && n < 64 &&
            verilog_number(line, &value) == 0) {
            scof.weight[n] = value;
            found++;
        }
    }
    fclose(file);
    if (found != 64) {
        set_error("pvl_chest_weights.vh: %d of 64 weights read", found);
        return -1;
    }

    found = 0;
    file = open_rtl_header("pvl_eq_interp_table.vh");
    if (!file) {
        set_error("cannot open pvl_eq_interp_table.vh");
        return -1;
    }
    while (fgets(line, sizeof(line), file)) {
        int k;
        int64_t value;
        char *equals = strchr(line, '=');
        if (strstr(line, "interp_error =") && sscanf(line, " 9'd%d:", &k) == 1 && k >= 0 &&
            k < NHALF && equals && verilog_number(equals + 1, &value) == 0) {
            scof.interp[k] = value;
            found++;
        }
    }
    fclose(file);
    if (found != NHALF) {
        set_error("pvl_eq_interp_table.vh: %d of %d entries read", found, NHALF);
        return -1;
    }

    /* Read the build's drift-leakage tables, whose missing entries are zero */
    file = open_rtl_header("pvl_eq_leak_table.vh");
    if (!file) {
        set_error("cannot open pvl_eq_leak_table.vh");
        return -1;
    }
    const char *residual_name = model.aco ? "leak_residual_aco =" : "leak_residual_dco =";
    const char *header_name = model.aco ? "header_drift_aco =" : "header_drift_dco =";
    int residual_found = 0, header_found = 0;
    while (fgets(line, sizeof(line), file)) {
        int k;
        int64_t value;
        char *equals = strchr(line, '=');
        if (sscanf(line, " 10'd%d:", &k) != 1 || !equals || verilog_number(equals + 1, &value))
            continue;
        if (strstr(line, residual_name) && k >= 0 && k < 2 * NHALF) {
            scof.residual[k] = value;
            residual_found++;
        } else if (strstr(line, header_name) && k >= 0 && k < NHALF) {
            scof.header_drift[k] = value;
            header_found++;
        }
    }
    fclose(file);
    if (residual_found == 0 || header_found == 0) {
        set_error("pvl_eq_leak_table.vh: %d residual and %d header entries read", residual_found,
                  header_found);
        return -1;
    }
    scof.ok = 1;
    return 0;
}

/* Sample that enters the resampler: the AFE output, through the LUT when it is enabled */
static int64_t resampler_input(int64_t n)
{
    return model.lut_en ? lut_sample(n) : fx.afe[n];
}

/* Farrow output for body sample j around raw sample x[0] at the rate r */
static int64_t farrow_sample(const int64_t *x, int j, int64_t rate)
{
    int64_t u = rnd_shift(rate * (2 * (int64_t)j - 1023), 12);
    u = u > 32767 ? 32767 : u < -32767 ? -32767 : u;
    int64_t v1 = 0, v3 = 0;
    int64_t v2 = rnd_shift(scof.c[2][0] * x[0], scof.frac[2] - 4);
    for (int t = 1; t <= 4; t++) {
        int64_t a = x[t] - x[-t];
        int64_t s = x[t] + x[-t];
        v1 += rnd_shift(scof.c[1][t] * a, scof.frac[1] - 4);
        v2 += rnd_shift(scof.c[2][t] * s, scof.frac[2] - 4);
        v3 += rnd_shift(scof.c[3][t] * a, scof.frac[3] - 4);
    }
    int64_t h2 = v2 + rnd_shift(u * v3, 15);
    int64_t h1 = v1 + rnd_shift(u * h2, 15);
    return sat(x[0] + rnd_shift(u * h1, 19), 16);
}

/* Resample, centre and transform one DATA body that starts at raw index start */
static void sco_symbol(int64_t start, int64_t rate, int64_t bias, int64_t *mean,
                       int64_t *variance, ival_t *bins)
{
    int64_t raw[NFFT + 2 * LOOKAHEAD];
    int x[NFFT];
    int re[NHALF];
    int im[NHALF];
    int64_t sum = 0;
    int64_t square = 0;

    /* Count LUT clamps on the body samples only, as for the bodies at rate zero */
    for (int i = 0; i < NFFT + 2 * LOOKAHEAD; i++) {
        int64_t clamps = lut_clamp_count;
        raw[i] = resampler_input(start - LOOKAHEAD + i);
        if (i < LOOKAHEAD || i >= NFFT + LOOKAHEAD)
            lut_clamp_count = clamps;
    }
    for (int j = 0; j < NFFT; j++) {
        int64_t sample = farrow_sample(raw + LOOKAHEAD + j, j, rate);
        sum += sample;
        square += sample * sample;
        x[j] = (int)sat(sample - bias, 16);
    }
    *mean = rnd_shift(sum, 10);
    *variance = rnd_shift(square, 10) - *mean * *mean;
    if (*variance < 0)
        *variance = 0;
    pvl_model_fft_fixed(x, re, im);
    for (int k = 0; k < NHALF; k++) {
        bins[k].re = re[k];
        bins[k].im = im[k];
    }
}

/*
 * Slot timing of an LLR drop, in clocks after the ADC takes raw sample p_0 + 4
 * of a body: the body begins at the resampler after RS_INPUT_CLOCKS, its
 * m_first, slip pulse and loop update follow RS_FIRST_CLOCKS later, and the
 * updated rate is out SCO_UPDATE_CLOCKS after that. rs_stop comes one clock
 * and the report two clocks after the drop.
 */
#define RS_INPUT_CLOCKS 2064
#define RS_FIRST_CLOCKS 19
#define SCO_UPDATE_CLOCKS 11

/*
 * The pilot pass of DATA N - 1 begins when its first pilot bin leaves the
 * FFT, 49 clocks after the FFT takes x[1021] of the slot after it, which
 * leaves the resampler 1021 + 19 clocks after that slot begins and the
 * centering 4 clocks later. The final fit follows within FINE_FINAL_CLOCKS.
 */
#define DROP_PASS_CLOCKS (1021 + RS_FIRST_CLOCKS + 4 + 49)

static int drop_slips;
static int drop_inserts;

/* Net slips before each DATA slot of the bit-exact resampler, by frame */
static int16_t chain_net[MAX_FRAMES][MAX_NSYM + 8];

/* Follow an LLR drop at one slot; the first slot begun after rs_stop is the FLUSH */
static void sco_drop_slot(frame_t *f, int n, int64_t start, int step, int update, int64_t rate)
{
    int64_t begin = start + LOOKAHEAD + RS_INPUT_CLOCKS;
    if (n == f->nsym)
        f->chain_drop_pass = begin + DROP_PASS_CLOCKS;
    if (!f->drop_set || f->chain_drop_slot >= 0)
        return;
    int64_t report = f->drop_index + 2;
    int flushed = begin > f->drop_index + 1;
    int counted = !flushed && begin + RS_FIRST_CLOCKS <= report;

    /* Count the slot's slip in this report or carry it to the next */
    if (step > 0) {
        if (counted)
            drop_slips++;
        else
            f->chain_carry_slips++;
    } else if (step < 0) {
        if (counted)
            drop_inserts++;
        else
            f->chain_carry_inserts++;
    }
    if (flushed) {
        f->chain_drop_slot = n;
        f->chain_drop_before = begin - (f->drop_index + 1);
        return;
    }
    f->chain_drop_after = f->drop_index + 1 - begin;
    if (update && begin + RS_FIRST_CLOCKS + SCO_UPDATE_CLOCKS <= report)
        f->chain_drop_rate = rate;
}

/* Place, transform and measure the DATA bodies with the loop running */
static void sco_frame(frame_t *f, int64_t boundary, int nsym, int64_t init_rate, int64_t *bias,
                      int64_t *window_var, ival_t *bins, const ival_t *h, int sp,
                      const uint8_t *pilot_bits, pilot_t *pilots, int64_t *symbol_rate)
{
    const int64_t wrap = (int64_t)1 << 40;
    int64_t r0 = init_rate > SCO_RATE_LIMIT ? SCO_RATE_LIMIT
                 : init_rate < -SCO_RATE_LIMIT ? -SCO_RATE_LIMIT
                                               : init_rate;

    /* Take the late initial rate during the HEADER body (m = 0) */
    int64_t r = r0;
    int64_t phi = r * OFS_DATA0;
    int64_t out_phase = sat(rnd_shift(phi, 16), 24);
    int64_t out_rate = r;
    int64_t net = 0;
    int64_t *error = calloc((size_t)nsym + 1, sizeof(int64_t));
    f->chain_slips = 0;
    f->chain_inserts = 0;
    drop_slips = 0;
    drop_inserts = 0;
    f->chain_drop_rate = r0;
    f->chain_carry_slips = 0;
    f->chain_carry_inserts = 0;
    for (int n = 0; n < nsym; n++) {
        /* Decide the CP before the body from the latched phase */
        int64_t b = out_phase - net * 16384;
        int step = 0;
        if (b > 8192) {
            net++;
            b -= 16384;
            f->chain_slips++;
            step = 1;
        } else if (b < -8192) {
            net--;
            b += 16384;
            f->chain_inserts++;
            step = -1;
        }
        int64_t bulk = sat(b, 16);
        int64_t start = boundary + OFS_DATA0 + (int64_t)SYM_LEN * n - model.backoff + net;
        chain_net[f - model.frames][n] = (int16_t)net;
        int64_t rate = out_rate;

        /* Update the loop at the body's first sample with the error that waits */
        if (n >= SCO_ERROR_DELAY) {
            int64_t e = error[n - SCO_ERROR_DELAY];
            phi += 4 * (int64_t)scof.kp * e;
            int64_t step = rnd_shift((int64_t)scof.ki * e, 9);
            step = step > SCO_STEP_LIMIT ? SCO_STEP_LIMIT : step < -SCO_STEP_LIMIT ? -SCO_STEP_LIMIT : step;
            r += step;
            r = r > SCO_RATE_LIMIT ? SCO_RATE_LIMIT : r < -SCO_RATE_LIMIT ? -SCO_RATE_LIMIT : r;
        }
        phi += r * SYM_LEN;
        phi = ((phi % wrap) + wrap + wrap / 2) % wrap - wrap / 2;
        out_phase = sat(rnd_shift(phi, 16), 24);
        out_rate = r;
        symbol_rate[n] = r;
        sco_drop_slot(f, n, start, step, 1, r);

        /* Transform the body and measure its pilots */
        int64_t mean, rho, kq;
        ival_t *y = bins + (size_t)(3 + n) * NHALF;
        sco_symbol(start, rate, *bias, &mean, &window_var[3 + n], y);
        *bias = mean;
        eq_clip_symbol(window_var[3 + n], &rho, &kq);
        pilots[n] = chain_pilots(y, h, sp, n + 1, pilot_bits, rho);
        pilots[n].slope = sat(pilots[n].tau - bulk, 16);
        pilots[n].bulk = bulk;
        error[n] = pilots[n].slope;
    }

    /*
     * Place the DATA slots that begin before hdr_done as data bodies too. The
     * bin of the header's last LLR leaves the FFT 1,791 (DCO) or 1,725 (ACO)
     * clocks after the header's last sample and DATA 1 begins 1,153 clocks
     * after it, so a one-symbol frame runs DATA 1 and ends with the FLUSH in
     * the slot of DATA 2. No error is applied there.
     */
    int flush_slot = nsym > SCO_SLOTS_BEFORE_HEADER ? nsym : SCO_SLOTS_BEFORE_HEADER;
    for (int n = nsym; n <= flush_slot; n++) {
        int64_t b = out_phase - net * 16384;
        int step = 0;
        if (b > 8192) {
            net++;
            f->chain_slips++;
            step = 1;
        } else if (b < -8192) {
            net--;
            f->chain_inserts++;
            step = -1;
        }
        if (n < MAX_NSYM + 8)
            chain_net[f - model.frames][n] = (int16_t)net;
        sco_drop_slot(f, n, boundary + OFS_DATA0 + (int64_t)SYM_LEN * n - model.backoff + net, step,
                      n < flush_slot, r);
        if (n == flush_slot)
            break;
        phi += r * SYM_LEN;
        phi = ((phi % wrap) + wrap + wrap / 2) % wrap - wrap / 2;
        out_phase = sat(rnd_shift(phi, 16), 24);
    }
    free(error);

    /* A dropped frame counts the slips and inserts pulsed up to its report */
    if (f->drop_set) {
        f->chain_slips = drop_slips;
        f->chain_inserts = drop_inserts;
    }
}

/*
 * Rate term of a DATA bin (header clear) or a HEADER bin. A DATA symbol's
 * first bin reaches the equalizer 1218 clocks after its last sample, after
 * the loop's update at DATA n + 2, so the rate is the one after that update.
 * The HEADER's first bin comes before DATA 1's update with an error, so it
 * reads the initial rate.
 */
static int64_t sco_interp_term(int k, int64_t rate, int header)
{
    if (!eqf.mmse || !model.sco_en)
        return 0;
    int64_t sr = (rate * rate) >> 18;
    if (sr > ((int64_t)1 << 18) - 1)
        sr = ((int64_t)1 << 18) - 1;
    int negative = rate < 0;
    int64_t table = header ? scof.header_drift[k] : scof.interp[k] + scof.residual[NHALF * negative + k];
    return (table * sr) >> 16;
}

/* Weight of the loop's end-of-frame rate in the fine-offset fit */
static int64_t sco_rate_weight(int nsym, int hdr_ok)
{
    if (!hdr_ok)
        return 0;
    return scof.weight[nsym < 63 ? nsym : 63];
}

int pvl_model_fixed_sco(int frame, int *rate, int *slips, int *inserts)
{
    frame_t *f = frame_of(frame);
    int carried_slips, carried_inserts;
    if (!f || !chain_ready(f) || pvl_model_fixed_carried(frame, &carried_slips, &carried_inserts))
        return -1;
    *rate = (int)f->chain_rate;
    *slips = f->chain_slips + carried_slips;
    *inserts = f->chain_inserts + carried_inserts;
    return 0;
}

/* Slips and inserts that the frame's report counts from a drop of the frame before */
int pvl_model_fixed_carried(int frame, int *slips, int *inserts)
{
    frame_t *before = frame_of(frame - 1);
    *slips = 0;
    *inserts = 0;
    if (!before || !before->drop_set || !model.sco_en)
        return 0;
    if (!chain_ready(before))
        return -1;
    *slips = before->chain_carry_slips;
    *inserts = before->chain_carry_inserts;
    return 0;
}

/* Clocks from the last body begun to rs_stop, and from rs_stop to the FLUSH */
int pvl_model_fixed_drop_margin(int frame, int *after, int *before)
{
    frame_t *f = frame_of(frame);
    if (!f || !f->drop_set || !chain_ready(f) || f->chain_drop_slot < 0)
        return -1;
    *after = (int)f->chain_drop_after;
    *before = (int)f->chain_drop_before;
    return 0;
}

/*
 * Raw sample p_0 + 4 of DATA slot n in the bit-exact chain, whose acceptance
 * clock is a_n of the interface specification (Dropped frames), or -1
 */
int64_t pvl_model_fixed_slot_sample(int frame, int symbol)
{
    frame_t *f = frame_of(frame);
    int64_t boundary;
    int background, fine_gain, ambient;
    if (!f || symbol < 0 || symbol >= MAX_NSYM + 8 || !chain_ready(f) ||
        pvl_model_fixed_frame(frame, &boundary, &background, &fine_gain, &ambient))
        return -1;
    int64_t net = model.sco_en ? chain_net[frame][symbol] : 0;
    return boundary + OFS_DATA0 + (int64_t)SYM_LEN * symbol - model.backoff + net + LOOKAHEAD;
}

/* First DATA slot that an LLR drop turned into a FLUSH, or -1 */
int pvl_model_fixed_drop_slot(int frame)
{
    frame_t *f = frame_of(frame);
    if (!f || !f->drop_set || !chain_ready(f))
        return -1;
    return f->chain_drop_slot;
}

/*
 * First-order noise of one symbol's delay as the estimator forms it. The
 * angle of a correlation sum S moves by Im(g N) for the noise N of a bin, and
 * g collects the bin's place at both ends of every pair. Returns the gradient
 * of the delay in samples per unit noise, bin by bin.
 */
static void delay_gradient(const frame_t *f, const int *known, int lag, double scale, cplx *gradient)
{
    cplx sum = 0;
    for (int k = lag + 1; k < NHALF; k++)
        if (known[k] && known[k - lag])
            sum += f->h[k] * conj(f->h[k - lag]);
    double power = creal(sum * conj(sum));
    if (power <= 0)
        return;
    for (int k = lag + 1; k < NHALF; k++) {
        if (!known[k] || !known[k - lag])
            continue;
        cplx c = conj(f->h[k - lag]) * conj(sum) / power;
        cplx d = f->h[k] * conj(sum) / power;
        gradient[k] += scale * c;
        gradient[k - lag] -= scale * conj(d);
    }
}

static double gradient_variance(const frame_t *f, const cplx *gradient)
{
    double variance = 0;
    for (int k = 1; k < NHALF; k++)
        variance += creal(gradient[k] * conj(gradient[k])) * f->noise[k] / 2.0;
    return variance;
}

/*
 * RMS of the fine offset's error that the joint fit's own variance predicts,
 * in samples, from the double-precision receiver's channel and noise, the
 * rate weight that the fit uses and the loop's linear model at its gains.
 * The 1/64 rounding of the result is not part of it.
 */
double pvl_model_fine_rms(int frame, double *train_rms)
{
    frame_t *f = frame_of(frame);
    *train_rms = 0.0;
    if (!f || pvl_model_rx_frame(frame) || sco_load_tables())
        return -1.0;
    uint8_t seq[511];
    uint8_t pilots[511];
    pn_sequence(SEED_TRAINING, 511, seq);
    pn_sequence(SEED_PILOTS, 511, pilots);
    int known[NHALF];
    int header_known[NHALF];
    memset(known, 0, sizeof(known));
    memset(header_known, 0, sizeof(header_known));
    int copies = model.aco ? HDR_COPIES_ACO : HDR_COPIES_DCO;
    int j = 0;
    for (int k = 1; k < NHALF; k++) {
        known[k] = is_active(k);
        if (is_pilot(k))
            header_known[k] = 1;
        else if (is_data(k))
            header_known[k] = j++ < 64 * copies;
    }

    /* Blend 1/8 of the lag-32 delay with 7/8 of the lag-256 delay */
    cplx gradient[NHALF];
    memset(gradient, 0, sizeof(gradient));
    delay_gradient(f, known, 32, -NFFT / (2.0 * M_PI * 32.0) / 8.0, gradient);
    delay_gradient(f, known, 256, -NFFT / (2.0 * M_PI * 256.0) * 7.0 / 8.0, gradient);
    double train = gradient_variance(f, gradient);
    memset(gradient, 0, sizeof(gradient));
    delay_gradient(f, header_known, 32, -NFFT / (2.0 * M_PI * 32.0), gradient);
    double header = gradient_variance(f, gradient);
    *train_rms = sqrt(train);

    /*
     * The short preamble body carries the bins k = 4m + 2 at the amplitude of
     * its own scale. Its noise per bin is taken as the training symbol's, and
     * in the ACO build, which estimates only odd bins, H and the noise of an
     * even bin are the means of its two neighbours.
     */
    double preamble = 0.0;
    if (model.preamble_fit) {
        frame_t sp = *f;
        int sp_known[NHALF];
        double amplitude = f->scale[0] / f->scale[1];
        memset(sp_known, 0, sizeof(sp_known));
        for (int k = 2; k < NHALF; k += 4) {
            sp_known[k] = 1;
            cplx h = f->h[k];
            double noise = f->noise[k];
            if (!is_active(k)) {
                int high = k + 1 < NHALF ? k + 1 : k - 1;
                h = 0.5 * (f->h[k - 1] + f->h[high]);
                noise = 0.5 * (f->noise[k - 1] + f->noise[high]);
            }
            sp.h[k] = amplitude * h;
            sp.noise[k] = noise;
        }
        memset(gradient, 0, sizeof(gradient));
        delay_gradient(&sp, sp_known, 32, -NFFT / (2.0 * M_PI * 32.0) / 8.0, gradient);
        delay_gradient(&sp, sp_known, 256, -NFFT / (2.0 * M_PI * 256.0) * 7.0 / 8.0, gradient);
        preamble = gradient_variance(&sp, gradient);
    }

    /* Fit coefficients of the sources: TRAIN1, TRAIN2, header, then the DATA pilots */
    int hdr_ok = f->hdr_error == PVL_HDR_GOOD;
    int nsym = hdr_ok ? f->nsym : 0;
    int sources = 3 + nsym + model.preamble_fit;
    double *variance = calloc((size_t)sources, sizeof(double));
    double *rate = calloc((size_t)sources, sizeof(double));
    double *phase = calloc((size_t)sources, sizeof(double));
    double *errors = calloc((size_t)sources * (size_t)(nsym + 1), sizeof(double));
    double *fine = calloc((size_t)sources, sizeof(double));
    variance[0] = variance[1] = train;
    variance[2] = hdr_ok ? header : 0.0;
    for (int n = 0; n < nsym; n++)
        variance[3 + n] = 32.0 * train;
    double centroid[4] = {7.0 / 16.0, 7.0 / 16.0, 2.0 / 16.0, 0.0};
    double fit_rate[4] = {-13.0 / 35904.0, 3.0 / 35904.0, 10.0 / 35904.0, 0.0};
    double reach = OFS_PREAMBLE + 511.5 - model.backoff + 884.0;
    if (model.preamble_fit) {
        /* Weights 7 : 7 : 7 : 2 with the preamble source last */
        variance[3 + nsym] = preamble;
        centroid[0] = 7.0 / 23.0;
        centroid[1] = 7.0 / 23.0;
        centroid[2] = 2.0 / 23.0;
        centroid[3] = 7.0 / 23.0;
        fit_rate[0] = -6.0 / 108800.0;
        fit_rate[1] = 17.0 / 108800.0;
        fit_rate[2] = 18.0 / 108800.0;
        fit_rate[3] = -29.0 / 108800.0;
        reach = OFS_PREAMBLE + 511.5 - model.backoff + 6528.0 / 23.0;
        if (!hdr_ok) {
            centroid[0] = 3.0 / 23.0;
            centroid[1] = 13.0 / 23.0;
            centroid[2] = 0.0;
            fit_rate[0] = -42.0 / 108800.0;
            fit_rate[1] = 71.0 / 108800.0;
            fit_rate[2] = 0.0;
        }
    } else if (!hdr_ok) {
        /* d_3 = 3 d_2 stands in for the header */
        centroid[0] = (7.0 + 2.0 * -2.0) / 16.0;
        centroid[1] = (7.0 + 2.0 * 3.0) / 16.0;
        centroid[2] = 0.0;
        fit_rate[0] = (-3.0 - 30.0) / 35904.0;
        fit_rate[1] = (3.0 + 30.0) / 35904.0;
        fit_rate[2] = 0.0;
    }
    double weight = model.sco_en ? (double)sco_rate_weight(nsym, hdr_ok) / 32768.0 : 1.0;

    /* Follow the loop's rate from the training rate through the pilot errors */
    rate[0] = -1.0 / SYM_LEN;
    rate[1] = 1.0 / SYM_LEN;
    for (int i = 0; i < sources; i++)
        phase[i] = OFS_DATA0 * rate[i];
    for (int n = 0; n < nsym; n++) {
        if (n >= SCO_ERROR_DELAY) {
            const double *e = errors + (size_t)(n - SCO_ERROR_DELAY) * sources;
            for (int i = 0; i < sources; i++) {
                phase[i] += scof.kp / 16384.0 * e[i];
                rate[i] += scof.ki / 33554432.0 * e[i];
            }
        }
        if (n >= 1)
            for (int i = 0; i < sources; i++)
                phase[i] += SYM_LEN * rate[i];
        double *e = errors + (size_t)n * sources;
        for (int i = 0; i < sources; i++)
            e[i] = (i == 3 + n ? 1.0 : 0.0) - phase[i];
    }
    for (int i = 0; i < sources; i++) {
        int fitted = i < 3 ? i : i == 3 + nsym ? 3 : -1;
        double own = fitted >= 0 ? fit_rate[fitted] : 0.0;
        double loop = model.sco_en ? rate[i] : 0.0;
        fine[i] = (fitted >= 0 ? centroid[fitted] : 0.0) - reach * (own + weight * (loop - own));
    }
    double total = 0.0;
    for (int i = 0; i < sources; i++)
        total += fine[i] * fine[i] * variance[i];
    free(variance);
    free(rate);
    free(phase);
    free(errors);
    free(fine);
    return sqrt(total);
}

/* Fine offset before its final rounding, in 1/64 sample */
int pvl_model_fixed_fine_fit(int frame, double *fit)
{
    frame_t *f = frame_of(frame);
    if (!f || !chain_ready(f) || !f->chain_drop_fine_known)
        return -1;
    *fit = (double)f->chain_fit / 8192.0;
    return 0;
}

/* Fit rate of report beat 0 in 2^-27 samples per sample */
int pvl_model_fixed_fine_rate(int frame, int *rate)
{
    frame_t *f = frame_of(frame);
    if (!f || !chain_ready(f) || !f->chain_drop_fine_known)
        return -1;
    *rate = (int)f->chain_fine_rate;
    return 0;
}
