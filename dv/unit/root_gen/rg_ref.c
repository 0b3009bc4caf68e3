#include <math.h>
#include <stdint.h>

#define AMPLITUDE 32767.0
#define CIRCLE 4096

static int bit_length(int value)
{
    int n = 0;
    while (value > 0) {
        n++;
        value >>= 1;
    }
    return n;
}

/* extended euclid, independent of the modular exponentiation in the design */
static int inverse_mod(int u, int len)
{
    int64_t t0 = 0, t1 = 1, r0 = len, r1 = ((u % len) + len) % len;
    while (r1 != 0) {
        int64_t quot = r0 / r1;
        int64_t tmp = r0 - quot * r1;
        r0 = r1;
        r1 = tmp;
        tmp = t0 - quot * t1;
        t0 = t1;
        t1 = tmp;
    }
    if (r0 != 1) {
        return 0;
    }
    return (int)((t0 % len + len) % len);
}

static int phase_index(int r, int len)
{
    int n = bit_length(len);
    int shift = n + 3;
    int64_t recip = (((int64_t)1 << (n + 16)) / len + 1) >> 1;
    int64_t idx = ((int64_t)r * recip + ((int64_t)1 << (shift - 1))) >> shift;
    return (int)(idx & (CIRCLE - 1));
}

/* element k of the generator output for root u, {Q, I} packed as s16 */
int rg_ref_point(int len, int u, int k)
{
    if (k >= len) {
        return 0;
    }
    int q = inverse_mod(u, len);
    int64_t h = (len + 1) / 2;
    int64_t r = ((((int64_t)k * ((int64_t)q * k + 1)) % len) * h) % len;
    int idx = phase_index((int)r, len);
    int quadrant = idx >> 10;
    int offset = idx & 1023;
    double angle = 2.0 * M_PI * offset / CIRCLE;
    int c = (int)floor(AMPLITUDE * cos(angle) + 0.5);
    int s = (int)floor(AMPLITUDE * sin(angle) + 0.5);
    int i_val, q_val;
    switch (quadrant) {
    case 0: i_val = c; q_val = s; break;
    case 1: i_val = -s; q_val = c; break;
    case 2: i_val = -c; q_val = -s; break;
    default: i_val = s; q_val = -c; break;
    }
    return (int)(((uint32_t)(q_val & 0xffff) << 16) | (uint32_t)(i_val & 0xffff));
}
