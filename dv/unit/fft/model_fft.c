/* FFT fixed-point reference model */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

/* Verilator builds this file as C++, so keep the DPI names unmangled */
#ifdef __cplusplus
extern "C" {
#endif

#define NFFT 1024
#define NHALF 512

static int32_t body[NFFT];
static int32_t bin_re[NHALF];
static int32_t bin_im[NHALF];
static int32_t quarter[257];
static int table_ready;
static int bound_errors;

static int64_t rnd(int64_t value, int shift)
{
    return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

static int64_t sat(int64_t value, int bits)
{
    int64_t high = ((int64_t)1 << (bits - 1)) - 1;
    int64_t low = -((int64_t)1 << (bits - 1));
    return value > high ? high : (value < low ? low : value);
}

/* Check that a value fits the width the datapath specification gives it */
static void check_width(int64_t value, int bits, const char *where)
{
    if (value != sat(value, bits)) {
        if (bound_errors < 10)
            fprintf(stderr, "model_fft: %s value %lld exceeds %d bits\n", where, (long long)value, bits);
        bound_errors++;
    }
}

static void make_table(void)
{
    for (int i = 0; i <= 256; i++)
        quarter[i] = (int32_t)floor(16384.0 * cos(M_PI * i / 512.0) + 0.5);
    table_ready = 1;
}

static void twiddle(int m, int64_t *c, int64_t *s)
{
    int i = m & 255;
    switch ((m >> 8) & 3) {
    case 0: *c = quarter[i]; *s = quarter[256 - i]; break;
    case 1: *c = -quarter[256 - i]; *s = quarter[i]; break;
    case 2: *c = -quarter[i]; *s = -quarter[256 - i]; break;
    default: *c = quarter[256 - i]; *s = -quarter[i]; break;
    }
}

static int64_t floor_shift(int64_t value, int shift)
{
    return value >> shift;
}

static void rotate(int64_t *re, int64_t *im, int m)
{
    int64_t c, s;
    twiddle(m, &c, &s);
    int64_t tr = floor_shift(*re * c, 12) + floor_shift(*im * s, 12);
    int64_t ti = floor_shift(*im * c, 12) - floor_shift(*re * s, 12);
    *re = rnd(tr, 2);
    *im = rnd(ti, 2);
}

static int bitrev9(int n)
{
    int r = 0;
    for (int b = 0; b < 9; b++)
        if (n & (1 << b))
            r |= 1 << (8 - b);
    return r;
}

void model_fft_reset(void)
{
    for (int n = 0; n < NFFT; n++)
        body[n] = 0;
}

void model_fft_sample(int index, int value)
{
    body[index & (NFFT - 1)] = value;
}

int model_fft_bound_errors(void)
{
    return bound_errors;
}

void model_fft_run(void)
{
    static const int widths[10] = {16, 18, 19, 20, 21, 21, 21, 21, 21, 21};
    static const int code[4] = {0, 2, 1, 3};
    int64_t re[NHALF], im[NHALF];
    int64_t zs_re[NHALF], zs_im[NHALF];

    if (!table_ready)
        make_table();

    for (int n = 0; n < NHALF; n++) {
        re[n] = body[2 * n];
        im[n] = body[2 * n + 1];
    }

    /* Complex pipeline stages */
    for (int stage = 1; stage <= 9; stage++) {
        int h = 1 << (9 - stage);
        for (int n = 0; n < NHALF; n++) {
            if (n & h)
                continue;
            int64_t ur = re[n], ui = im[n];
            int64_t vr = re[n + h], vi = im[n + h];
            if ((stage % 2 == 0) && (n & (2 * h))) {
                int64_t t = vr;
                vr = vi;
                vi = -t;
            }
            if (stage <= 4) {
                re[n] = ur + vr;
                im[n] = ui + vi;
                re[n + h] = ur - vr;
                im[n + h] = ui - vi;
            } else {
                re[n] = rnd(ur + vr, 1);
                im[n] = rnd(ui + vi, 1);
                re[n + h] = rnd(ur - vr, 1);
                im[n + h] = rnd(ui - vi, 1);
            }
        }
        if (stage % 2 == 0) {
            for (int n = 0; n < NHALF; n++) {
                int q = (n % (4 * h)) / h;
                int m = (256 / h) * (n % h) * code[q];
                rotate(&re[n], &im[n], m);
            }
        }
        for (int n = 0; n < NHALF; n++) {
            check_width(re[n], widths[stage], "pipeline");
            check_width(im[n], widths[stage], "pipeline");
        }
    }

    /* Reorder with saturation to 18 bits */
    for (int n = 0; n < NHALF; n++) {
        zs_re[bitrev9(n)] = sat(re[n], 18);
        zs_im[bitrev9(n)] = sat(im[n], 18);
    }

    /* Split stage */
    bin_re[0] = 0;
    bin_im[0] = 0;
    for (int k = 1; k < NHALF; k++) {
        int64_t ar = zs_re[k], ai = zs_im[k];
        int64_t br = zs_re[NHALF - k], bi = zs_im[NHALF - k];
        int64_t sr = ar + br, si = ai - bi, dr = ar - br, di = ai + bi;
        int64_t c, s;
        twiddle(k, &c, &s);
        int64_t tr = floor_shift(dr * c, 12) + floor_shift(di * s, 12);
        int64_t ti = floor_shift(di * c, 12) - floor_shift(dr * s, 12);
        bin_re[k] = (int32_t)sat((4 * sr + ti + 4) >> 3, 16);
        bin_im[k] = (int32_t)sat((4 * si - tr + 4) >> 3, 16);
    }
}

int model_fft_re(int k)
{
    return bin_re[k & (NHALF - 1)];
}

int model_fft_im(int k)
{
    return bin_im[k & (NHALF - 1)];
}

#ifdef __cplusplus
}
#endif
