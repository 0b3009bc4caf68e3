/* Bit-exact model of the transform core, written from the arithmetic
 * chapter. Called from the testbench over DPI-C and from check_fft.py. */

#include <math.h>
#include <stdint.h>

#define REF_MAX_N 8192
#define TABLE_N 8192

typedef struct {
    int64_t re;
    int64_t im;
} ref_cplx;

static ref_cplx ref_in[REF_MAX_N];
static ref_cplx ref_out[REF_MAX_N];
static int64_t octant_cos[TABLE_N / 8 + 1];
static int64_t octant_sin[TABLE_N / 8 + 1];
static int table_ready;

static int64_t asr(int64_t v, int s)
{
    /* arithmetic shift that does not rely on the compiler's choice */
    return v >= 0 ? v >> s : -((-v - 1) >> s) - 1;
}

static int64_t rnd1(int64_t v) { return asr(v + 1, 1); }

static int64_t rnd15(int64_t v) { return asr(v + (1 << 14), 15); }

static void build_table(void)
{
    const double pi = 3.14159265358979323846;
    for (int r = 0; r <= TABLE_N / 8; r++) {
        double angle = 2.0 * pi * r / TABLE_N;
        octant_cos[r] = (int64_t)floor(32768.0 * cos(angle) + 0.5);
        octant_sin[r] = (int64_t)floor(32768.0 * sin(angle) + 0.5);
    }
    table_ready = 1;
}

static void twiddle(int e, int64_t *c, int64_t *s)
{
    int q = (e >> 11) & 3;
    int r = e & 2047;
    int64_t c0, s0;
    if (r <= 1024) {
        c0 = octant_cos[r];
        s0 = octant_sin[r];
    } else {
        c0 = octant_sin[2048 - r];
        s0 = octant_cos[2048 - r];
    }
    switch (q) {
    case 0: *c = c0; *s = s0; break;
    case 1: *c = -s0; *s = c0; break;
    case 2: *c = -c0; *s = -s0; break;
    default: *c = s0; *s = -c0; break;
    }
}

static ref_cplx tw(ref_cplx v, int e)
{
    int64_t c, s;
    ref_cplx out;
    twiddle(e, &c, &s);
    out.re = rnd15(v.re * c + v.im * s);
    out.im = rnd15(v.im * c - v.re * s);
    return out;
}

static ref_cplx half_sum(ref_cplx a, ref_cplx b)
{
    ref_cplx out = { rnd1(a.re + b.re), rnd1(a.im + b.im) };
    return out;
}

static ref_cplx half_diff(ref_cplx a, ref_cplx b)
{
    ref_cplx out = { rnd1(a.re - b.re), rnd1(a.im - b.im) };
    return out;
}

static int bit_reverse(int t, int bits)
{
    int r = 0;
    for (int i = 0; i < bits; i++) {
        if (t & (1 << i))
            r |= 1 << (bits - 1 - i);
    }
    return r;
}

static int64_t max_magnitude;

static void track(ref_cplx v)
{
    int64_t a = v.re < 0 ? -v.re : v.re;
    int64_t b = v.im < 0 ? -v.im : v.im;
    if (a > max_magnitude) max_magnitude = a;
    if (b > max_magnitude) max_magnitude = b;
}

void fft_ref_load(int index, int re, int im)
{
    if (index >= 0 && index < REF_MAX_N) {
        ref_in[index].re = re;
        ref_in[index].im = im;
    }
}

/* returns 0, or -1 for a size outside 256 to 8192 */
int fft_ref_run(int log2n, int inverse)
{
    static ref_cplx lane[4][REF_MAX_N / 4];
    int n = 1 << log2n;
    int l = log2n - 2;
    int m = n / 4;

    if (log2n < 8 || log2n > 13)
        return -1;
    if (!table_ready)
        build_table();
    max_magnitude = 0;

    for (int j = 0; j < 4; j++) {
        for (int i = 0; i < m; i++) {
            ref_cplx x = ref_in[4 * i + j];
            if (inverse) {
                int64_t t = x.re;
                x.re = x.im;
                x.im = t;
            }
            lane[j][i] = x;
        }
    }

    /* lane transforms, decimation in frequency */
    for (int j = 0; j < 4; j++) {
        for (int h = m / 2; h >= 1; h /= 2) {
            for (int g = 0; g < m; g += 2 * h) {
                for (int i = 0; i < h; i++) {
                    ref_cplx a = lane[j][g + i];
                    ref_cplx b = lane[j][g + i + h];
                    lane[j][g + i] = half_sum(a, b);
                    lane[j][g + i + h] = tw(half_diff(a, b), i * (4096 / h));
                    track(lane[j][g + i]);
                    track(lane[j][g + i + h]);
                }
            }
        }
    }

    /* radix-4 step and output */
    for (int t = 0; t < m; t++) {
        int kp = bit_reverse(t, l);
        int f = bit_reverse(t, 11);
        ref_cplx z[4], a[4], y[4], d;
        z[0] = lane[0][t];
        for (int j = 1; j < 4; j++)
            z[j] = tw(lane[j][t], j * f);
        a[0] = half_sum(z[0], z[2]);
        a[1] = half_diff(z[0], z[2]);
        a[2] = half_sum(z[1], z[3]);
        a[3] = half_diff(z[1], z[3]);
        d.re = a[3].im;
        d.im = -a[3].re;
        y[0] = half_sum(a[0], a[2]);
        y[2] = half_diff(a[0], a[2]);
        y[1] = half_sum(a[1], d);
        y[3] = half_diff(a[1], d);
        for (int q = 0; q < 4; q++) {
            ref_cplx o = { rnd1(y[q].re), rnd1(y[q].im) };
            track(y[q]);
            if (inverse) {
                int64_t tmp = o.re;
                o.re = o.im;
                o.im = tmp;
            }
            ref_out[q * m + kp] = o;
        }
    }
    return 0;
}

int fft_ref_out_re(int bin) { return (int)ref_out[bin & (REF_MAX_N - 1)].re; }

int fft_ref_out_im(int bin) { return (int)ref_out[bin & (REF_MAX_N - 1)].im; }

/* largest intermediate component of the last run, for the range check */
int fft_ref_peak(void) { return (int)max_magnitude; }

int fft_ref_out_exp(int in_exp, int log2n) { return (int8_t)(uint8_t)(in_exp + log2n + 1); }
