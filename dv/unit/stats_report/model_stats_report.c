/* Quarter-dB reference for the report testbench */
#include <math.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Q.8 log2 from the leading one and a 64-entry fraction table */
static int log_q8(unsigned long long value)
{
    int position = 63;
    while (position > 0 && !(value >> position))
        position--;
    unsigned mantissa = (unsigned)(position >= 6 ? (value >> (position - 6)) & 63u : (value << (6 - position)) & 63u);
    int fraction = (int)floor(256.0 * log2(1.0 + mantissa / 64.0) + 0.5);
    return 256 * position + fraction;
}

static long long scale_qdb(int diff)
{
    long long product = (long long)diff * 3083 + 32768;
    return product >= 0 ? product >> 16 : -((-product + 65535) >> 16);
}

static int to_qdb(int diff)
{
    long long scaled = scale_qdb(diff);
    if (scaled < 0)
        return 0;
    if (scaled > 255)
        return 255;
    return (int)scaled;
}

/* Statistics float of an error energy: exponent in bits 28:23, mantissa in 22:0 */
int model_float_of(unsigned long long energy)
{
    int length = 0;
    while (length < 64 && (energy >> length))
        length++;
    int shift = length > 23 ? length - 23 : 0;
    return (shift << 23) | (int)(energy >> shift);
}

/* Sum of two statistics floats, the smaller one truncated to the larger */
int model_float_add(int a, int b)
{
    int exp_a = (a >> 23) & 63, exp_b = (b >> 23) & 63;
    long long mant_a = a & 0x7FFFFF, mant_b = b & 0x7FFFFF;
    int big_exp = exp_a >= exp_b ? exp_a : exp_b;
    long long big = exp_a >= exp_b ? mant_a : mant_b;
    long long small = exp_a >= exp_b ? mant_b : mant_a;
    int shift = exp_a >= exp_b ? exp_a - exp_b : exp_b - exp_a;
    long long total = big + (shift >= 23 ? 0 : small >> shift);
    if (total >= (1 << 23))
        return ((big_exp + 1) << 23) | (int)(total >> 1);
    return (big_exp << 23) | (int)total;
}

/* Q.14 log2 of a statistics float, interpolated between 64 table points */
static long long log_q14(int value)
{
    long long mantissa = value & 0x7FFFFF;
    int top = 22;
    while (top > 0 && !(mantissa >> top))
        top--;
    long long position = ((value >> 23) & 63) + top;
    long long normal = (mantissa << (22 - top)) & 0x3FFFFF;
    int index = (int)(normal >> 16);
    int offset = (int)((normal >> 10) & 63);
    long long base = (long long)floor(16384.0 * log2(1.0 + index / 64.0) + 0.5);
    long long next = (long long)floor(16384.0 * log2(1.0 + (index + 1) / 64.0) + 0.5);
    return 16384 * position + base + (((next - base) * offset) >> 6);
}

/* Arithmetic shift right, rounding towards minus infinity */
static long long shift_down(long long value, int shift)
{
    return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

/* -4 x EVM in dB from the error float over count symbols, energies in 2^-32 units */
int model_evm_qdb(int count, int sum, int touched)
{
    if (!touched || count == 0)
        return 0;
    if (sum == 0)
        return 255;
    long long reference = log_q14(count) + 32 * 16384 + 32;
    return to_qdb((int)shift_down(reference - log_q14(sum), 6));
}

/* 4 x SNR in dB from the SNR float (1 + FRAC / 2^11) 2^(EXP - 8) */
int model_snr_qdb(int snr, int touched)
{
    int exponent = (snr >> 11) & 31;
    int significand = 2048 + (snr & 2047);
    if (!touched || exponent == 0)
        return 0;
    return to_qdb(log_q8((unsigned)significand) + 256 * (exponent - 19));
}

/* The SNR float in 2^-6 units, truncated */
unsigned long long model_snr_fixed(int snr)
{
    int exponent = (snr >> 11) & 31;
    int significand = 2048 + (snr & 2047);
    if (exponent == 0)
        return 0;
    return (unsigned long long)floor(ldexp((double)significand, exponent - 13));
}

/* Mean EVM, 4 x dB, from the error float total over symbols x subcarriers */
int model_mean_evm(int total, int symbols, int count)
{
    if (count == 0)
        return 0;
    if (total == 0)
        return -32768;
    long long diff = log_q14(total) - log_q14(symbols) - log_q14(count) - 32 * 16384 + 32;
    return (int)scale_qdb((int)shift_down(diff, 6));
}

/* Mean SNR, 4 x dB, from the SNR total in 2^-6 units over subcarriers */
int model_mean_snr(unsigned long long total, int count)
{
    if (count == 0)
        return 0;
    if (total == 0)
        return -32768;
    return (int)scale_qdb(log_q8(total) - log_q8((unsigned)count) - 1536);
}

#ifdef __cplusplus
}
#endif
