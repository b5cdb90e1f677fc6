/* Bit-exact reference of the pilot tracker, written from the datapath specification */
#include <math.h>
#include <stdint.h>

int model_recip(int value);
int model_sincos(int angle);

enum { TYPE_HEADER = 2, TYPE_DATA = 3 };

static int64_t gain_state[2];
static int64_t offset_state;
static int64_t rate_state;
static int64_t bulk_last;
static uint64_t power_sum;
static uint64_t noise_sum;

static int64_t fixed(double value, double scale) { return (int64_t)floor(value * scale + 0.5); }

static int64_t rnd(int64_t value, int shift) { return (value + ((int64_t)1 << (shift - 1))) >> shift; }

static int64_t sat(int64_t value, int bits)
{
    int64_t high = ((int64_t)1 << (bits - 1)) - 1;
    int64_t low = -((int64_t)1 << (bits - 1));
    return value > high ? high : (value < low ? low : value);
}

static int64_t wrap14(int64_t value)
{
    int64_t low = value & 0x3FFF;
    return low >= 0x2000 ? low - 0x4000 : low;
}

static int bitlen(uint64_t value)
{
    int length = 0;
    while (value) {
        length++;
        value >>= 1;
    }
    return length;
}

/* Weights and variance factors in closed form, entry j */
static int64_t weight_gain(int j) { return fixed(1.0 / (j + 1), 32768.0); }
static int64_t weight_offset(int j) { return fixed(2.0 * (2 * j + 1) / ((j + 1.0) * (j + 2.0)), 32768.0); }
static int64_t weight_rate(int j) { return fixed(6.0 / ((j + 1.0) * (j + 2.0)), 32768.0); }
static int64_t growing_gain(int j) { return fixed(1.0 / (j + 1) / 14.0, 65536.0); }
static int64_t growing_offset(int j)
{
    return fixed(2.0 * (2 * j + 1) / ((j + 1.0) * (j + 2.0)) / 6.0, 65536.0);
}
static int64_t steady_gain(int j)
{
    double w = 1.0 / (j + 1);
    return fixed(w / (2.0 - w) / 14.0, 65536.0);
}
static int64_t steady_offset(int j)
{
    double a = 2.0 * (2 * j + 1) / ((j + 1.0) * (j + 2.0));
    double b = 6.0 / ((j + 1.0) * (j + 2.0));
    return fixed((2.0 * a * a + 2.0 * b - 3.0 * a * b) / (a * (4.0 - 2.0 * a - b)) / 6.0, 65536.0);
}

void track_reset(void)
{
    gain_state[0] = gain_state[1] = 0;
    offset_state = rate_state = bulk_last = 0;
    power_sum = noise_sum = 0;
}

/* One forwarded bin; only HEADER bins at the gain pilots count */
void track_bin(int type, int k, int h_re, int h_im, int noise, int first)
{
    if (type != TYPE_HEADER) {
        return;
    }
    if (first) {
        power_sum = 0;
        noise_sum = 0;
    }
    if (k % 32 == 17 && k <= 17 + 32 * 13) {
        power_sum += (uint64_t)((int64_t)h_re * h_re + (int64_t)h_im * h_im);
        noise_sum += (uint64_t)noise;
    }
}

static uint64_t pilot_term(void)
{
    if (power_sum == 0) {
        return 0;
    }
    int length = bitlen(power_sum);
    int trim = length > 24 ? length - 24 : 0;
    int result = model_recip((int)(power_sum >> trim));
    uint64_t recip = (uint64_t)(result & 0xFFFF);
    int shift = (result >> 16) + trim - 19;
    uint64_t product = noise_sum * recip;
    uint64_t value = shift >= 0 ? product >> shift : product << -shift;
    return value > 0xFFFFFFFFull ? 0xFFFFFFFFull : value;
}

/* One pilot estimate; out holds gain re, gain im, slope, KG and KO */
void track_update(int type, int symbol, int bulk, int depth, int gain_re, int gain_im, int slope,
                  long long *out)
{
    if (type != TYPE_DATA) {
        out[0] = gain_re;
        out[1] = gain_im;
        out[2] = slope;
        out[3] = 0;
        out[4] = 0;
        return;
    }
    int limited = depth < 8 ? 8 : (depth > 32 ? 32 : depth);
    int j = (symbol == 0 || depth == 0) ? 0 : (symbol < limited - 1 ? symbol : limited - 1);
    int64_t factor_gain;
    int64_t factor_offset;
    if (j == 0 || symbol <= limited - 1) {
        factor_gain = growing_gain(j);
        factor_offset = growing_offset(j);
    } else if (symbol < 2 * limited) {
        factor_gain = growing_gain(limited - 1);
        factor_offset = growing_offset(limited - 1);
    } else {
        factor_gain = steady_gain(limited - 1);
        factor_offset = steady_offset(limited - 1);
    }
    /* Line fit first */
    int64_t predict = 256 * (int64_t)slope;
    int64_t move = j > 0 ? offset_state : predict;
    if (j == 0) {
        offset_state = 256 * (int64_t)slope;
        rate_state = 0;
    } else {
        int64_t step = wrap14((int64_t)bulk - bulk_last);
        predict = sat(offset_state + rate_state - 256 * step, 24);
        if (j == limited - 1) {
            move = predict;
        }
        int64_t diff_slope = sat(256 * (int64_t)slope - predict, 24);
        offset_state = predict + rnd(weight_offset(j) * diff_slope, 15);
        rate_state = sat(rate_state + rnd(weight_rate(j) * diff_slope, 15), 24);
    }
    bulk_last = bulk;

    /* Kept average turned from the prediction, raw gain from its own slope, both to the new offset */
    int64_t weight = weight_gain(j);
    int angle_raw = (int)(rnd(-225 * 256 * (int64_t)slope, 16) & 0xFFFF);
    int angle_out = (int)(rnd(-225 * offset_state, 16) & 0xFFFF);
    int angle_predict = (int)(rnd(-225 * move, 16) & 0xFFFF);
    int sincos = model_sincos((angle_predict - angle_out) & 0xFFFF);
    int64_t sine = (int16_t)(sincos & 0xFFFF);
    int64_t cosine = (int16_t)((sincos >> 16) & 0xFFFF);
    int64_t keep_re = rnd((32768 - weight) * cosine, 15);
    int64_t keep_im = rnd((32768 - weight) * sine, 15);
    sincos = model_sincos((angle_raw - angle_out) & 0xFFFF);
    sine = (int16_t)(sincos & 0xFFFF);
    cosine = (int16_t)((sincos >> 16) & 0xFFFF);
    int64_t turn_re = rnd(weight * cosine, 15);
    int64_t turn_im = rnd(weight * sine, 15);
    int64_t kept_re = rnd(gain_state[0] * keep_re - gain_state[1] * keep_im, 14);
    int64_t kept_im = rnd(gain_state[0] * keep_im + gain_state[1] * keep_re, 14);
    int64_t sum_re = 64 * kept_re + (int64_t)gain_re * turn_re - (int64_t)gain_im * turn_im;
    int64_t sum_im = 64 * kept_im + (int64_t)gain_re * turn_im + (int64_t)gain_im * turn_re;
    gain_state[0] = sat(rnd(sum_re, 6), 24);
    gain_state[1] = sat(rnd(sum_im, 6), 24);

    uint64_t term = pilot_term();
    out[0] = sat(rnd(sum_re, 14), 16);
    out[1] = sat(rnd(sum_im, 14), 16);
    out[2] = sat(rnd(offset_state, 8), 16);
    out[3] = (long long)((term * (uint64_t)factor_gain) >> 16);
    out[4] = (long long)((term * (uint64_t)factor_offset) >> 16);
}

/* The state after the last update, for the testbench's range checks */
long long track_state(int which)
{
    switch (which) {
    case 0:
        return gain_state[0];
    case 1:
        return gain_state[1];
    case 2:
        return offset_state;
    default:
        return rate_state;
    }
}
