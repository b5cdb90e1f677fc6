/* Clip unit reference for the equalizer testbench, written from the datapath specification */
#include <math.h>
#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TABLE_ENTRIES 129

static int64_t tail_table[TABLE_ENTRIES];
static int64_t moment1_table[TABLE_ENTRIES];
static int64_t moment2_table[TABLE_ENTRIES];
static int tables_ready;
static int recip_seed[256];

/* Frame values */
static int frame_aco;
static int64_t frame_noise;
static int64_t frame_gain;
static int frame_valid;
static int64_t train_alpha;
static int64_t train_recip;
static int train_shift;

/* Worst errors against the double-precision Bussgang terms */
static double worst_alpha;
static double worst_clip;
static double worst_ratio;
static int bound_misses;

static double tail(double x)
{
    return 0.5 * erfc(x / sqrt(2.0));
}

static double density(double x)
{
    return exp(-0.5 * x * x) / sqrt(2.0 * M_PI);
}

static void make_tables(void)
{
    if (tables_ready)
        return;
    for (int i = 0; i < TABLE_ENTRIES; i++) {
        double x = i / 16.0;
        double scale = 4294967296.0;
        tail_table[i] = (int64_t)floor(scale * tail(x) + 0.5);
        moment1_table[i] = (int64_t)floor(scale * (density(x) - x * tail(x)) + 0.5);
        moment2_table[i] = (int64_t)floor(scale * ((1.0 + x * x) * tail(x) - x * density(x)) + 0.5);
    }
    for (int i = 0; i < 256; i++)
        recip_seed[i] = (int)floor(4096.0 / (1.0 + (i + 0.5) / 256.0) + 0.5);
    tables_ready = 1;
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

/* rnd(a, n); a shift below one is a left shift */
static uint64_t rnd(uint64_t value, int shift)
{
    if (shift <= 0)
        return value << -shift;
    return (value + ((uint64_t)1 << (shift - 1))) >> shift;
}

/* pvl_recip of a nonzero 24-bit value, as in the shared section */
static void reciprocal(uint64_t value, int64_t *recip, int *shift)
{
    int s = bit_length(value) - 1;
    uint64_t mant = (value << (23 - s)) & 0xFFFFFF;
    uint64_t x = mant >> 5;
    uint64_t y0 = (uint64_t)recip_seed[(mant >> 15) & 255];
    uint64_t p = x * y0;
    uint64_t e = ((~p) & 0x7FFFFFFFull) >> 12;
    uint64_t q = y0 * e;
    uint64_t r = (q + (1u << 14)) >> 15;
    *recip = (int64_t)(r > 0x8000 ? 0x8000 : r);
    *shift = s;
}

static int64_t lookup(const int64_t *table, int64_t d)
{
    int64_t i = d >> 8;
    int64_t f = d & 255;
    return table[i] - (((table[i] - table[i + 1]) * f) >> 8);
}

static int64_t usat16(uint64_t value)
{
    return value > 65535 ? 65535 : (int64_t)value;
}

/* Frame values from the HEADER sums; returns 1 when they are valid */
int eq_clip_frame(long long power_sum, long long band_sum, long long noise_sum, int aco)
{
    make_tables();
    frame_aco = aco;
    frame_noise = (int64_t)rnd((uint64_t)noise_sum, aco ? 4 : 5);
    frame_valid = 0;
    frame_gain = 0;
    if (power_sum == 0 || band_sum == 0)
        return 0;
    int t1 = bit_length((uint64_t)power_sum) > 24 ? bit_length((uint64_t)power_sum) - 24 : 0;
    int64_t recip;
    int shift;
    reciprocal((uint64_t)power_sum >> t1, &recip, &shift);
    int u1 = bit_length((uint64_t)band_sum) > 16 ? bit_length((uint64_t)band_sum) - 16 : 0;
    uint64_t g = ((uint64_t)band_sum >> u1) * (uint64_t)recip;
    uint64_t scaled = (g >> 4) * (uint64_t)(aco ? 751 : 511);
    frame_gain = usat16(rnd(scaled, shift + t1 + 2 - u1));
    frame_valid = frame_gain != 0;
    return frame_valid;
}

long long eq_clip_frame_noise(void)
{
    return frame_noise;
}

int eq_clip_frame_gain(void)
{
    return (int)frame_gain;
}

/* Attenuation (2^-23) and clipping noise (2^-32) of one symbol, with its double-precision check */
static void symbol_terms(int64_t variance, int upper, int lower, int bias, int refine, int64_t *alpha,
                         int64_t *clip)
{
    int64_t vd = variance - frame_noise;
    if (vd < 0)
        vd = 0;
    int w = bit_length((uint64_t)vd) > 16 ? bit_length((uint64_t)vd) - 16 : 0;
    int64_t vt = (vd >> w) * frame_gain;
    int64_t du = upper - bias;
    int64_t dl = bias - lower;
    int64_t d_upper = 32767;
    int64_t d_lower = 32767;
    double sigma = 0.0;
    if (du < 0)
        du = 0;
    if (dl < 0)
        dl = 0;
    if (vt != 0) {
        int e = w - 12;
        int64_t x = vt;
        int e2 = e;
        if (e & 1) {
            x = vt << 1;
            e2 = e - 1;
        }
        int64_t root = (int64_t)floor(sqrt((double)x));
        while (root * root > x)
            root--;
        while ((root + 1) * (root + 1) <= x)
            root++;
        sigma = ldexp((double)root, e2 / 2);
        int64_t recip;
        int shift;
        reciprocal((uint64_t)root, &recip, &shift);
        int j = 3 + shift + e2 / 2;
        uint64_t a = rnd((uint64_t)(du * recip), j);
        uint64_t b = rnd((uint64_t)(dl * recip), j);
        d_upper = a > 32767 ? 32767 : (int64_t)a;
        d_lower = b > 32767 ? 32767 : (int64_t)b;
    }
    int64_t kc = 0;
    for (int pass = 0; pass < 2; pass++) {
        int64_t qu = lookup(tail_table, d_upper);
        int64_t ql = lookup(tail_table, d_lower);
        int64_t m1u = lookup(moment1_table, d_upper);
        int64_t m1l = lookup(moment1_table, d_lower);
        int64_t m2u = lookup(moment2_table, d_upper);
        int64_t m2l = lookup(moment2_table, d_lower);
        if (!frame_aco) {
            int64_t qs = qu + ql;
            int64_t dm = m1u - m1l;
            if (dm < 0)
                dm = -1 - dm;
            *alpha = (int64_t)rnd((uint64_t)(((int64_t)1 << 32) - qs), 9);
            kc = m2u + m2l - (qs >> 16) * (qs >> 16) - (dm >> 16) * (dm >> 16);
        } else {
            *alpha = (int64_t)rnd((uint64_t)(((int64_t)1 << 31) - qu), 9);
            kc = (m2u >> 1) - (qu >> 16) * (qu >> 16);
        }
        if (kc < 0)
            kc = 0;
        if (kc > 0xFFFFFFFFll)
            kc = 0xFFFFFFFFll;

        /* Refine once: scale both distances by about the root of the clipped variance ratio */
        if (pass == 1 || !refine || vt == 0)
            break;
        int64_t r;
        if (!frame_aco) {
            r = (*alpha >> 7) * (*alpha >> 7) + kc;
        } else {
            int64_t e = moment1_table[0] - m1u;
            r = ((int64_t)1 << 31) - m2u - ((d_upper * (m1u >> 16)) << 5) - (e >> 16) * (e >> 16);
            if (r < 0)
                r = 0;
            if (r > 0xFFFFFFFFll)
                r = 0xFFFFFFFFll;
            r = ((r >> 4) * 751) >> 4;
        }
        if (r > 0xFFFFFFFFll)
            r = 0xFFFFFFFFll;
        int64_t scale = 32768 + (r >> 17);
        d_upper = (d_upper * scale) >> 16;
        d_lower = (d_lower * scale) >> 16;
        sigma = sigma * 65536.0 / (double)scale;
    }
    *clip = kc;

    /* Compare with the double-precision terms of a Gaussian drive with the same sigma */
    if (sigma > 0.0) {
        double b = du / sigma;
        double a = dl / sigma;
        double ref_alpha;
        double ref_clip;
        if (!frame_aco) {
            double q = tail(a) + tail(b);
            double m1 = (density(b) - b * tail(b)) - (density(a) - a * tail(a));
            double m2 = ((1 + b * b) * tail(b) - b * density(b)) + ((1 + a * a) * tail(a) - a * density(a));
            ref_alpha = 1.0 - q;
            ref_clip = m2 - q * q - m1 * m1;
        } else {
            double q = tail(b);
            ref_alpha = 0.5 - q;
            ref_clip = ((1 + b * b) * q - b * density(b)) / 2.0 - q * q;
        }
        double err_alpha = fabs(ldexp((double)*alpha, -23) - ref_alpha);
        double err_clip = fabs(ldexp((double)kc, -32) - ref_clip);
        double nearest = frame_aco ? b : (a < b ? a : b);
        double bound_clip = 0.02 * ref_clip + (nearest >= 1.0 ? ldexp(1.0, -30) : 1e-3);
        if (err_alpha / 5e-4 > worst_alpha)
            worst_alpha = err_alpha / 5e-4;
        if (err_clip / bound_clip > worst_clip)
            worst_clip = err_clip / bound_clip;
        if (err_alpha > 5e-4 || err_clip > bound_clip) {
            bound_misses++;
            printf("clip model: sigma %f distances %f %f alpha %f (%f) kc %e (%e)\n", sigma, a, b,
                   ldexp((double)*alpha, -23), ref_alpha, ldexp((double)kc, -32), ref_clip);
        }
    }
}

/* Training terms; returns the attenuation in 2^-23 units */
int eq_clip_train(long long variance, int upper, int lower, int bias)
{
    int64_t clip;
    symbol_terms(variance, upper, lower, bias, 0, &train_alpha, &clip);
    if (train_alpha != 0)
        reciprocal((uint64_t)train_alpha, &train_recip, &train_shift);
    return (int)train_alpha;
}

/* Ratio (Q2.14) and clip term (2^-30) of a DATA symbol */
void eq_clip_data(long long variance, int upper, int lower, int bias, int mmse, int *ratio, long long *kq)
{
    int64_t alpha;
    int64_t clip;
    symbol_terms(variance, upper, lower, bias, 1, &alpha, &clip);
    if (!mmse || !frame_valid || train_alpha == 0) {
        *ratio = 16384;
        *kq = 0;
        return;
    }
    *ratio = (int)usat16(rnd((uint64_t)(alpha >> 7) * (uint64_t)train_recip, train_shift - 6));
    double exact = (double)alpha / (double)train_alpha;
    double err = fabs(*ratio / 16384.0 - exact);
    if (exact < 3.9 && err / 1e-3 > worst_ratio)
        worst_ratio = err / 1e-3;
    if (exact < 3.9 && err > 1e-3) {
        bound_misses++;
        printf("clip model: ratio %d, exact %f\n", *ratio, exact);
    }
    if (alpha == 0) {
        *kq = (1ll << 36) - 1;
        return;
    }
    int64_t recip;
    int shift;
    reciprocal((uint64_t)alpha, &recip, &shift);
    int64_t square = (int64_t)rnd((uint64_t)(recip * recip), 15);
    int tk = bit_length((uint64_t)clip) > 16 ? bit_length((uint64_t)clip) - 16 : 0;
    uint64_t value = rnd((uint64_t)(clip >> tk) * (uint64_t)square, 2 * shift - 29 - tk);
    *kq = value > (1ull << 36) - 1 ? (long long)((1ull << 36) - 1) : (long long)value;
}

int eq_clip_bound_misses(void)
{
    return bound_misses;
}

double eq_clip_worst_alpha(void)
{
    return worst_alpha;
}

double eq_clip_worst_clip(void)
{
    return worst_clip;
}

double eq_clip_worst_ratio(void)
{
    return worst_ratio;
}

#ifdef __cplusplus
}
#endif
