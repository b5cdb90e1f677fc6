/* Bit-exact reference of the shared arithmetic units */
#include <math.h>
#include <stdint.h>

static int64_t round_half_up(double value) { return (int64_t)floor(value + 0.5); }

static int recip_seed(int index) { return (int)round_half_up(4096.0 / (1.0 + (index + 0.5) / 256.0)); }

/* Return m_recip in the low 16 bits and m_shift above them */
int model_recip(int value)
{
    uint32_t v = (uint32_t)value & 0xFFFFFFu;
    int shift = 0;
    for (int bit = 0; bit < 24; bit++) {
        if (v & (1u << bit)) {
            shift = bit;
        }
    }
    uint32_t mant = (v << (23 - shift)) & 0xFFFFFFu;
    uint64_t x = mant >> 5;
    uint64_t seed = (uint64_t)recip_seed((mant >> 15) & 0xFF);
    uint64_t product = x * seed;
    uint64_t error = ((~product) & 0x7FFFFFFFull) >> 12;
    uint64_t q = seed * error;
    uint64_t r = (q + 16384u) >> 15;
    if (r > 0x8000u) {
        r = 0x8000u;
    }
    return (int)(r | ((uint64_t)shift << 16));
}

static const int64_t arctangent[16] = {262144, 154753, 81767, 41506, 20834, 10427, 5215, 2608,
                                       1304,   652,    326,   163,   81,    41,    20,    10};

static int sign_bits(int value)
{
    int count = 0;
    int sign = (value >> 15) & 1;
    for (int bit = 14; bit >= 0; bit--) {
        if (((value >> bit) & 1) != sign) {
            break;
        }
        count++;
    }
    return count;
}

/* Return the angle in the low 16 bits and the magnitude above them */
long long model_cordic(int x_in, int y_in)
{
    int32_t x = (int16_t)x_in;
    int32_t y = (int16_t)y_in;
    int nx = sign_bits(x & 0xFFFF);
    int ny = sign_bits(y & 0xFFFF);
    int shift = nx < ny ? nx : ny;
    int32_t xn = (int16_t)(x * (1 << shift));
    int32_t yn = (int16_t)(y * (1 << shift));
    int64_t cx, cy, cz;
    if (xn >= 0) {
        cx = xn;
        cy = yn;
        cz = 0;
    } else if (yn >= 0) {
        cx = yn;
        cy = -(int64_t)xn;
        cz = 1 << 19;
    } else {
        cx = -(int64_t)yn;
        cy = xn;
        cz = -(1 << 19);
    }
    cx *= 32;
    cy *= 32;
    int64_t x14 = 0;
    for (int i = 0; i < 16; i++) {
        int64_t nx_value, ny_value;
        /* Arithmetic shift right rounds toward minus infinity */
        int64_t ys = cy >= 0 ? cy >> i : -((-cy + (1LL << i) - 1) >> i);
        int64_t xs = cx >= 0 ? cx >> i : -((-cx + (1LL << i) - 1) >> i);
        if (cy >= 0) {
            nx_value = cx + ys;
            ny_value = cy - xs;
            cz += arctangent[i];
        } else {
            nx_value = cx - ys;
            ny_value = cy + xs;
            cz -= arctangent[i];
        }
        cx = nx_value;
        cy = ny_value;
        if (i == 13) {
            x14 = cx;
        }
    }
    int64_t angle_full = cz + 16;
    int64_t angle = (angle_full >= 0 ? angle_full >> 5 : -((-angle_full + 31) >> 5)) & 0xFFFF;
    int64_t product = x14 * 39797;
    int64_t magnitude = ((product >> (20 + shift)) + 1) >> 1;
    return (long long)(angle | (magnitude << 16));
}

static int64_t sine_entry(int index) { return round_half_up(65536.0 * sin(index * M_PI / 1024.0)); }
static int64_t slope_entry(int index)
{
    return round_half_up(16777216.0 * (M_PI / 32768.0) * sin(index * M_PI / 1024.0));
}

/* Return sin in the low 16 bits and cos above them */
int model_sincos(int angle)
{
    int quadrant = (angle >> 14) & 3;
    int coarse = (angle >> 5) & 511;
    int fine = angle & 31;
    int64_t s = (sine_entry(coarse) * 256 + fine * slope_entry(512 - coarse) + 512) >> 10;
    int64_t c = (sine_entry(512 - coarse) * 256 - fine * slope_entry(coarse) + 512) >> 10;
    int64_t sin_out, cos_out;
    switch (quadrant) {
    case 0:
        sin_out = s;
        cos_out = c;
        break;
    case 1:
        sin_out = c;
        cos_out = -s;
        break;
    case 2:
        sin_out = -s;
        cos_out = -c;
        break;
    default:
        sin_out = -c;
        cos_out = s;
        break;
    }
    return (int)((sin_out & 0xFFFF) | ((cos_out & 0xFFFF) << 16));
}
