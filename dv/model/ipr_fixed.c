#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "ipr_fixed.h"

static const int taps_hb[67] = {
    1, 0, -3, 0, 8, 0, -17, 0, 32, 0, -56, 0, 91, 0, -142, 0, 212, 0, -308, 0, 439, 0, -619,
    0, 873, 0, -1257, 0, 1914, 0, -3371, 0, 10395, 16384,
    10395, 0, -3371, 0, 1914, 0, -1257, 0, 873, 0, -619, 0, 439, 0, -308, 0, 212, 0, -142,
    0, 91, 0, -56, 0, 32, 0, -17, 0, 8, 0, -3, 0, 1,
};

static const int taps_d3[89] = {
    1, 2, 0, -4, -6, 0, 11, 14, 0, -21, -26, 0, 38, 46, 0, -64, -75, 0, 101, 116, 0, -152,
    -173, 0, 223, 253, 0, -322, -363, 0, 461, 521, 0, -669, -763, 0, 1014, 1188, 0,
    -1732, -2198, 0, 4486, 9018, 10918,
    9018, 4486, 0, -2198, -1732, 0, 1188, 1014, 0, -763, -669, 0, 521, 461, 0, -363, -322,
    0, 253, 223, 0, -173, -152, 0, 116, 101, 0, -75, -64, 0, 46, 38, 0, -26, -21, 0, 14,
    11, 0, -6, -4, 0, 2, 1,
};

static const int taps_hbs[19] = {
    7, 0, -141, 0, 706, 0, -2403, 0, 10022, 16386, 10022, 0, -2403, 0, 706, 0, -141, 0, 7,
};

const ipr_filter ipr_filter_hb = {2, 33, taps_hb};
const ipr_filter ipr_filter_d3 = {3, 44, taps_d3};
const ipr_filter ipr_filter_hbs = {2, 9, taps_hbs};

static int sat(long long v, int bits)
{
    long long hi = (1LL << (bits - 1)) - 1;
    long long lo = -(1LL << (bits - 1));
    return (int)(v > hi ? hi : (v < lo ? lo : v));
}

int ipr_fx_sine(int k)
{
    return (int)floor(32767.0 * sin(2.0 * IPR_PI * (2 * k + 1) / 8192.0) + 0.5);
}

/* oscillator */
void ipr_fx_mix(unsigned phase, int x_i, int x_q, int *y_i, int *y_q)
{
    static int table[1024];
    static int ready;
    int p = (int)(phase >> 20);
    int q = p >> 10;
    int a = p & 1023;
    int s;
    int c;

    if (!ready) {
        int k;
        for (k = 0; k < 1024; k++)
            table[k] = ipr_fx_sine(k);
        ready = 1;
    }
    switch (q) {
    case 0:
        s = table[a];
        c = table[1023 - a];
        break;
    case 1:
        s = table[1023 - a];
        c = -table[a];
        break;
    case 2:
        s = -table[a];
        c = -table[1023 - a];
        break;
    default:
        s = -table[1023 - a];
        c = table[a];
        break;
    }
    *y_i = sat(((long long)x_i * c + (long long)x_q * s + (1 << 14)) >> 15, 16);
    *y_q = sat(((long long)x_q * c - (long long)x_i * s + (1 << 14)) >> 15, 16);
}

/* one decimation stage: out[m] for m = out_lo .. out_lo + count - 1 */
static void fx_stage(const ipr_filter *f, const short *in, int in_lo, int in_count,
                     short *out, int out_lo, int count)
{
    int n = 2 * f->half + 1;
    int m;
    int j;

    for (m = 0; m < count; m++) {
        long long acc = 0;
        int centre = (out_lo + m) * f->decim + f->half;
        for (j = 0; j < n; j++) {
            int idx = centre - j - in_lo;
            if (idx >= 0 && idx < in_count)
                acc += (long long)f->taps[j] * in[idx];
        }
        out[m] = (short)sat((acc + (1 << 14)) >> 15, 16);
    }
}

static int stage_chain(int dec, const ipr_filter **chain)
{
    switch (dec) {
    case 2:
        chain[0] = &ipr_filter_hb;
        return 1;
    case 3:
        chain[0] = &ipr_filter_d3;
        return 1;
    case 12:
        chain[0] = &ipr_filter_d3;
        chain[1] = &ipr_filter_hbs;
        chain[2] = &ipr_filter_hb;
        return 3;
    default:
        return 0;
    }
}

int ipr_fx_band_extract(const ipr_desc_t *d, int seq_start, int stream,
                        short *out_i, short *out_q)
{
    const ipr_filter *chain[3];
    int stages = stage_chain(d->dec, chain);
    int kept = d->nrep * d->fft_n;
    int lead = ipr_arm_lead(d->dec);
    int span = lead + kept * d->dec + ipr_filter_support(d->dec);
    short *buf_i = malloc(sizeof(short) * (size_t)span);
    short *buf_q = malloc(sizeof(short) * (size_t)span);
    int lo = -lead;
    int count = span;
    int n;
    int k;

    if (buf_i == NULL || buf_q == NULL) {
        free(buf_i);
        free(buf_q);
        return IPR_ERR_FULL;
    }

    /* mixer over arm point to last kept sample plus support */
    for (n = 0; n < span; n++) {
        int t = ipr_time_wrap((long long)seq_start + lo + n);
        unsigned w = ipr_gen_sample(stream, ipr_time_sfn(t), ipr_time_fsample(t));
        unsigned phase = (unsigned)(lo + n) * d->nco;
        int y_i;
        int y_q;
        ipr_fx_mix(phase, (short)(w & 0xffffu), (short)(w >> 16), &y_i, &y_q);
        buf_i[n] = (short)y_i;
        buf_q[n] = (short)y_q;
    }

    /* decimation stages, each on an index range centred on seq_start */
    for (k = 0; k < stages; k++) {
        const ipr_filter *f = chain[k];
        int out_lo = -((-lo) / f->decim);
        int out_hi = (lo + count - 1) / f->decim;
        int out_count = out_hi - out_lo + 1;
        short *next_i = malloc(sizeof(short) * (size_t)out_count);
        short *next_q = malloc(sizeof(short) * (size_t)out_count);

        if (next_i == NULL || next_q == NULL) {
            free(next_i);
            free(next_q);
            free(buf_i);
            free(buf_q);
            return IPR_ERR_FULL;
        }
        fx_stage(f, buf_i, lo, count, next_i, out_lo, out_count);
        fx_stage(f, buf_q, lo, count, next_q, out_lo, out_count);
        free(buf_i);
        free(buf_q);
        buf_i = next_i;
        buf_q = next_q;
        lo = out_lo;
        count = out_count;
    }

    for (n = 0; n < kept; n++) {
        out_i[n] = buf_i[n - lo];
        out_q[n] = buf_q[n - lo];
    }
    free(buf_i);
    free(buf_q);
    return 0;
}

/* twiddle table */
void ipr_fx_twiddle(int e, int *c, int *s)
{
    static int tc[1025];
    static int ts[1025];
    static int ready;
    int q = (e >> 11) & 3;
    int r = e & 2047;
    int c0;
    int s0;

    if (!ready) {
        int k;
        for (k = 0; k <= 1024; k++) {
            tc[k] = (int)floor(32768.0 * cos(2.0 * IPR_PI * k / 8192.0) + 0.5);
            ts[k] = (int)floor(32768.0 * sin(2.0 * IPR_PI * k / 8192.0) + 0.5);
        }
        ready = 1;
    }
    if (r <= 1024) {
        c0 = tc[r];
        s0 = ts[r];
    } else {
        c0 = ts[2048 - r];
        s0 = tc[2048 - r];
    }
    switch (q) {
    case 0:
        *c = c0;
        *s = s0;
        break;
    case 1:
        *c = -s0;
        *s = c0;
        break;
    case 2:
        *c = -c0;
        *s = -s0;
        break;
    default:
        *c = s0;
        *s = -c0;
        break;
    }
}

static long long rnd1(long long v)
{
    return (v + 1) >> 1;
}

static long long rnd15(long long v)
{
    return (v + (1 << 14)) >> 15;
}

static void tw(long long *a, long long *b, int e)
{
    int c;
    int s;
    long long re;
    long long im;

    ipr_fx_twiddle(e, &c, &s);
    re = rnd15(*a * c + *b * s);
    im = rnd15(*b * c - *a * s);
    *a = re;
    *b = im;
}

static int bit_reverse(int t, int bits)
{
    int r = 0;
    int k;

    for (k = 0; k < bits; k++)
        if ((t >> k) & 1)
            r |= 1 << (bits - 1 - k);
    return r;
}

int ipr_fx_fft(const int *in_i, const int *in_q, int log2n, int inverse,
               int *out_i, int *out_q)
{
    int n = 1 << log2n;
    int l = log2n - 2;
    int m = n / 4;
    long long *re = malloc(sizeof(long long) * (size_t)n);
    long long *im = malloc(sizeof(long long) * (size_t)n);
    int j;
    int t;
    int h;

    if (re == NULL || im == NULL) {
        free(re);
        free(im);
        return IPR_ERR_FULL;
    }

    /* lanes, lane j at re[j * m + i] = x[4 i + j] */
    for (t = 0; t < n; t++) {
        long long a = in_i[t];
        long long b = in_q[t];
        int lane = t & 3;
        int pos = t >> 2;
        re[lane * m + pos] = inverse ? b : a;
        im[lane * m + pos] = inverse ? a : b;
    }

    for (j = 0; j < 4; j++) {
        long long *ur = re + j * m;
        long long *ui = im + j * m;
        for (h = m / 2; h >= 1; h /= 2) {
            int g;
            int i;
            for (g = 0; g < m; g += 2 * h)
                for (i = 0; i < h; i++) {
                    long long ar = ur[g + i];
                    long long ai = ui[g + i];
                    long long br = ur[g + i + h];
                    long long bi = ui[g + i + h];
                    long long dr = rnd1(ar - br);
                    long long di = rnd1(ai - bi);
                    ur[g + i] = rnd1(ar + br);
                    ui[g + i] = rnd1(ai + bi);
                    tw(&dr, &di, i * 4096 / h);
                    ur[g + i + h] = dr;
                    ui[g + i + h] = di;
                }
        }
    }

    /* radix-4 step across the lanes */
    for (t = 0; t < m; t++) {
        int kp = bit_reverse(t, l);
        int f = bit_reverse(t, 11);
        long long zr[4];
        long long zi[4];
        long long a0r;
        long long a0i;
        long long a1r;
        long long a1i;
        long long a2r;
        long long a2i;
        long long a3r;
        long long a3i;
        long long yr[4];
        long long yi[4];
        int q;

        for (j = 0; j < 4; j++) {
            zr[j] = re[j * m + t];
            zi[j] = im[j * m + t];
            if (j > 0)
                tw(&zr[j], &zi[j], j * f);
        }
        a0r = rnd1(zr[0] + zr[2]);
        a0i = rnd1(zi[0] + zi[2]);
        a1r = rnd1(zr[0] - zr[2]);
        a1i = rnd1(zi[0] - zi[2]);
        a2r = rnd1(zr[1] + zr[3]);
        a2i = rnd1(zi[1] + zi[3]);
        a3r = rnd1(zr[1] - zr[3]);
        a3i = rnd1(zi[1] - zi[3]);
        yr[0] = rnd1(a0r + a2r);
        yi[0] = rnd1(a0i + a2i);
        yr[2] = rnd1(a0r - a2r);
        yi[2] = rnd1(a0i - a2i);
        /* d = -j a3 = a3i - j a3r */
        yr[1] = rnd1(a1r + a3i);
        yi[1] = rnd1(a1i - a3r);
        yr[3] = rnd1(a1r - a3i);
        yi[3] = rnd1(a1i + a3r);

        for (q = 0; q < 4; q++) {
            int bin = q * m + kp;
            long long orr = rnd1(yr[q]);
            long long oi = rnd1(yi[q]);
            out_i[bin] = (int)(inverse ? oi : orr);
            out_q[bin] = (int)(inverse ? orr : oi);
        }
    }
    free(re);
    free(im);
    return log2n + 1;
}

/* entry for the numpy cross-check */
int ipr_check_fixed_fft(const int *in_i, const int *in_q, int log2n, int inverse,
                        int *out_i, int *out_q)
{
    return ipr_fx_fft(in_i, in_q, log2n, inverse, out_i, out_q);
}
