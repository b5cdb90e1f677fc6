/* Demapper reference model */
#include <math.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Per-b constants: E, F, C, GE, GM, PA */
static const int64_t constants[11][6] = {
    {0, 0, 0, 0, 0, 0},
    {1, 12, 32768, 27, 32768, 1048576},
    {2, 11, 23170, 27, 32768, 741455},
    {6, 10, 20066, 28, 43691, 428079},
    {10, 10, 25905, 29, 52429, 331589},
    {26, 9, 20886, 29, 40330, 205643},
    {42, 9, 26545, 30, 49932, 161799},
    {106, 8, 21085, 30, 39569, 101847},
    {170, 8, 26703, 31, 49345, 80422},
    {426, 7, 21135, 31, 39383, 50804},
    {682, 7, 26742, 32, 49200, 40152},
};

static int64_t rnd(int64_t value, int shift)
{
    return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

static int64_t clamp(int64_t value, int64_t low, int64_t high)
{
    return value < low ? low : (value > high ? high : value);
}

static int axis_bits(int b, int axis)
{
    return axis == 0 ? (b + 1) / 2 : b / 2;
}

static int64_t slice(int b, int m, int x, int64_t *y_out)
{
    int64_t f = constants[b][1];
    int64_t y = rnd((int64_t)x * constants[b][2], 15);
    int64_t levels = (int64_t)1 << m;
    *y_out = y;
    return clamp((y + ((int64_t)1 << (m + f))) >> (f + 1), 0, levels - 1);
}

/* Signed distance product D of bit l of one axis */
static int64_t distance(int b, int m, int l, int x)
{
    int64_t y;
    int64_t i = slice(b, m, x, &y);
    int64_t f = constants[b][1];
    int64_t levels = (int64_t)1 << m;
    int p = m - 1 - l;
    int64_t value = ((i >> p) & 1) ^ ((i >> (p + 1)) & 1);
    int64_t high = i & ~((((int64_t)2) << p) - 1);
    int64_t opposite = ((i >> p) & 1) ? (high | ((((int64_t)1) << p) - 1)) : (high | ((int64_t)1 << p));
    int64_t n = i - opposite;
    int64_t mid = (2 * i - levels + 1) + (2 * opposite - levels + 1);
    int64_t t = 2 * y - mid * ((int64_t)1 << f);
    return value ? -(n * t) : n * t;
}

/* Count of distance products that differ from a search over every level */
static int search_mismatches;

/* Difference of squared distances by search, in grid units */
static double searched_difference(int m, int l, double y)
{
    int levels = 1 << m;
    double best[2] = {1e300, 1e300};
    for (int i = 0; i < levels; i++) {
        int gray = i ^ (i >> 1);
        int bit = (gray >> (m - 1 - l)) & 1;
        double d = y - (2.0 * i - levels + 1);
        if (d * d < best[bit])
            best[bit] = d * d;
    }
    return best[1] - best[0];
}

int dm_model_search_mismatches(void)
{
    return search_mismatches;
}

/* Weight and shift from the Q10.6 product of the zero-forcing release */
static void weight_q106(int b, uint32_t snr, uint32_t scale, int64_t *weight, int64_t *shift)
{
    uint64_t product = (uint64_t)snr * scale;
    int zeros = 0;
    int64_t mantissa = 0;
    if (product != 0) {
        while (((product << zeros) & 0x80000000u) == 0)
            zeros++;
        mantissa = (int64_t)(((product << zeros) & 0xFFFFFFFFu) >> 16);
    }
    *weight = (mantissa * constants[b][4]) >> 16;
    *shift = zeros + constants[b][3] - 19;
    if (*shift > 38)
        *shift = 38;
}

/* Weight and shift from the SNR float */
static void weight_float(int b, uint32_t snr, uint32_t scale, int64_t *weight, int64_t *shift)
{
    uint32_t exponent = (snr >> 11) & 31;
    uint32_t fraction = snr & 2047;
    uint64_t product = exponent ? (uint64_t)(2048 + fraction) * scale : 0;
    int zeros = 0;
    int64_t mantissa = 0;
    if (product != 0) {
        while (((product << zeros) & 0x80000000u) == 0)
            zeros++;
        mantissa = (int64_t)(((product << zeros) & 0xFFFFFFFFu) >> 16);
    }
    *weight = (mantissa * constants[b][4]) >> 16;
    *shift = zeros + constants[b][3] - (int64_t)exponent - 6;
    if (*shift > 38)
        *shift = 38;
    if (*shift < 8 && *weight != 0) {
        *weight = 65535;
        *shift = 8;
    }
}

static int weight_mismatches;

/* Check the float weight against the Q10.6 weight wherever the SNR is a Q10.6 value */
static void check_q106(int b, uint32_t snr, uint32_t scale, int64_t weight, int64_t shift, int64_t d)
{
    uint32_t exponent = (snr >> 11) & 31;
    uint32_t fraction = snr & 2047;
    uint64_t value;
    if (exponent == 0)
        value = 0;
    else if (exponent >= 13)
        value = (uint64_t)(2048 + fraction) << (exponent - 13);
    else if (((2048 + fraction) & ((1u << (13 - exponent)) - 1)) == 0)
        value = (2048 + fraction) >> (13 - exponent);
    else
        return;
    if (value > 65535)
        return;
    int64_t old_weight;
    int64_t old_shift;
    weight_q106(b, (uint32_t)value, scale, &old_weight, &old_shift);
    if (clamp(rnd(old_weight * d, (int)old_shift), -127, 127) != clamp(rnd(weight * d, (int)shift), -127, 127))
        weight_mismatches++;
}

int dm_model_weight_mismatches(void)
{
    return weight_mismatches;
}

/* LLR of bit l of axis (0 for I, 1 for Q), snr the SNR float */
int dm_model_llr(int b, int axis, int l, int x, int snr, int scale)
{
    int m = axis_bits(b, axis);
    int64_t weight;
    int64_t shift;
    int64_t llr;

    if (m == 0 || l >= m)
        return 0;
    weight_float(b, (uint32_t)snr & 0xFFFF, (uint32_t)scale & 0xFFFF, &weight, &shift);
    {
        int64_t y;
        int64_t d = distance(b, m, l, x);
        int f = (int)constants[b][1];
        (void)slice(b, m, x, &y);
        if (fabs(ldexp((double)d, 1 - f) - searched_difference(m, l, ldexp((double)y, -f))) > 1e-9)
            search_mismatches++;
        check_q106(b, (uint32_t)snr & 0xFFFF, (uint32_t)scale & 0xFFFF, weight, shift, d);
    }
    llr = rnd(weight * distance(b, m, l, x), (int)shift);
    return (int)clamp(llr, -127, 127);
}

/* Error energy against the decided point, in 2^-32 units */
long long dm_model_error(int b, int re, int im)
{
    int64_t total = 0;
    for (int axis = 0; axis < 2; axis++) {
        int m = axis_bits(b, axis);
        int x = axis == 0 ? re : im;
        int64_t point = 0;
        if (m > 0) {
            int64_t y;
            int64_t i = slice(b, m, x, &y);
            int64_t level = 2 * i - ((int64_t)1 << m) + 1;
            point = rnd(level * constants[b][5], 4);
        }
        int64_t error = 16 * (int64_t)x - point;
        int64_t magnitude = clamp(error < 0 ? -error : error, 0, 262144);
        total += magnitude * magnitude;
    }
    return (long long)total;
}

#ifdef __cplusplus
}
#endif
