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

/* -4 x EVM in dB from the error sum over count symbols */
int model_evm_qdb(int count, int sum, int touched)
{
    if (!touched || count == 0)
        return 0;
    if (sum == 0)
        return 255;
    return to_qdb(log_q8((unsigned)count) - log_q8((unsigned)sum) + 3072);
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

/* Mean EVM, 4 x dB, from the error total over symbols x subcarriers */
int model_mean_evm(unsigned long long total, int symbols, int count)
{
    if (count == 0)
        return 0;
    if (total == 0)
        return -32768;
    return (int)scale_qdb(log_q8(total) - log_q8((unsigned)symbols) - log_q8((unsigned)count) - 3072);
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
