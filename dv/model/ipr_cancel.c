#include <math.h>
#include <stdlib.h>

#include "ipr_cancel.h"
#include "ipr_detect.h"
#include "ipr_fixed.h"

static long long asr(long long v, int s)
{
    return v >= 0 ? v >> s : -((-v - 1) >> s) - 1;
}

static int sat(long long v, int bits)
{
    long long hi = (1LL << (bits - 1)) - 1;
    long long lo = -(1LL << (bits - 1));

    return (int)(v > hi ? hi : (v < lo ? lo : v));
}

/* (c·r + 2^(s - 1)) >> s without a 70-bit product, for s >= 25 */
static long long mul_round(long long c, long long r, int s)
{
    long long lo = (long long)((unsigned long long)c & 0xffffffULL);
    long long hi = (c - lo) / (1LL << 24);
    long long b = lo * r + (1LL << (s - 1));

    return asr(hi * r + (b >> 24), s - 24);
}

/* quarter-wave table of the root generator */
static void quarter_wave(int i, int *t_i, int *t_q)
{
    static int cos_tab[1024];
    static int sin_tab[1024];
    static int ready;
    int f = i & 1023;

    if (!ready) {
        int k;
        for (k = 0; k < 1024; k++) {
            cos_tab[k] = (int)floor(32767.0 * cos(2.0 * IPR_PI * k / 4096.0) + 0.5);
            sin_tab[k] = (int)floor(32767.0 * sin(2.0 * IPR_PI * k / 4096.0) + 0.5);
        }
        ready = 1;
    }
    switch ((i >> 10) & 3) {
    case 0:
        *t_i = cos_tab[f];
        *t_q = sin_tab[f];
        break;
    case 1:
        *t_i = -sin_tab[f];
        *t_q = cos_tab[f];
        break;
    case 2:
        *t_i = -cos_tab[f];
        *t_q = -sin_tab[f];
        break;
    default:
        *t_i = sin_tab[f];
        *t_q = -cos_tab[f];
        break;
    }
}

void ipr_cancel_ramp(int log2m, unsigned pos, int n, int *e_i, int *e_q)
{
    unsigned long long modulus = 1ULL << (log2m + 8);
    unsigned long long phase = ((unsigned long long)n * (pos & (modulus - 1))) & (modulus - 1);
    int i = (int)(((phase + (1ULL << (log2m - 5))) >> (log2m - 4)) & 4095);
    int t_i;
    int t_q;

    quarter_wave(i, &t_i, &t_q);
    *e_i = t_i;
    *e_q = -t_q;
}

void ipr_cancel_reference(int length, int log2m, int root, unsigned pos, int *g_i, int *g_q)
{
    int *x_i = (int *)malloc(sizeof(int) * (size_t)length);
    int *x_q = (int *)malloc(sizeof(int) * (size_t)length);
    int n;

    if (x_i == NULL || x_q == NULL)
        abort();
    ipr_fx_root(length, root, x_i, x_q);
    for (n = 0; n < length; n++) {
        int e_i;
        int e_q;
        long long p_i;
        long long p_q;

        ipr_cancel_ramp(log2m, pos, n, &e_i, &e_q);
        p_i = (long long)x_i[n] * e_i - (long long)x_q[n] * e_q;
        p_q = (long long)x_i[n] * e_q + (long long)x_q[n] * e_i;
        g_i[n] = sat(asr(p_i + (1LL << 14), 15), 16);
        g_q[n] = sat(asr(p_q + (1LL << 14), 15), 16);
    }
    free(x_i);
    free(x_q);
}

int ipr_cancel_shift(int length, const int *re, const int *im)
{
    unsigned orv = 0;
    int n;

    for (n = 0; n < length; n++) {
        orv |= (unsigned)(re[n] >= 0 ? re[n] : -re[n] - 1);
        orv |= (unsigned)(im[n] >= 0 ? im[n] : -im[n] - 1);
    }
    return 17 - ipr_len_bits((int)orv);
}

int ipr_cancel_fixed_est(int length, int log2m, int k, const int *hit, const int *root,
                         const unsigned *pos, int *re, int *im, int *h_i, int *h_q)
{
    int *g_i = (int *)malloc(sizeof(int) * (size_t)length);
    int *g_q = (int *)malloc(sizeof(int) * (size_t)length);
    int n_l = ipr_len_bits(length);
    long long r_l = ipr_len_r(length);
    int j;
    int n;

    if (g_i == NULL || g_q == NULL)
        abort();
    for (j = 0; j < k; j++) {
        long long c_i = 0;
        long long c_q = 0;
        int est_i;
        int est_q;

        if (h_i != NULL)
            h_i[j] = 0;
        if (h_q != NULL)
            h_q[j] = 0;
        if (!hit[j])
            continue;

        /* estimate */
        ipr_cancel_reference(length, log2m, root[j], pos[j], g_i, g_q);
        for (n = 0; n < length; n++) {
            c_i += (long long)re[n] * g_i[n] + (long long)im[n] * g_q[n];
            c_q += (long long)im[n] * g_i[n] - (long long)re[n] * g_q[n];
        }
        est_i = sat(mul_round(c_i, r_l, n_l + 36), 21);
        est_q = sat(mul_round(c_q, r_l, n_l + 36), 21);
        if (h_i != NULL)
            h_i[j] = est_i;
        if (h_q != NULL)
            h_q[j] = est_q;

        /* subtraction */
        for (n = 0; n < length; n++) {
            long long s_i = (long long)est_i * g_i[n] - (long long)est_q * g_q[n];
            long long s_q = (long long)est_i * g_q[n] + (long long)est_q * g_i[n];
            re[n] = sat(re[n] - asr(s_i + (1LL << 16), 17), 18);
            im[n] = sat(im[n] - asr(s_q + (1LL << 16), 17), 18);
        }
    }
    free(g_i);
    free(g_q);
    return ipr_cancel_shift(length, re, im);
}

int ipr_cancel_fixed(int length, int log2m, int k, const int *hit, const int *root,
                     const unsigned *pos, int *re, int *im)
{
    return ipr_cancel_fixed_est(length, log2m, k, hit, root, pos, re, im, NULL, NULL);
}

void ipr_cancel_double_est(int length, int log2m, int k, const int *hit, const int *root,
                           const double *pos, double *re, double *im, double *h_i,
                           double *h_q)
{
    double *g_i = (double *)malloc(sizeof(double) * (size_t)length);
    double *g_q = (double *)malloc(sizeof(double) * (size_t)length);
    double m_size = (double)(1 << log2m);
    int j;
    int n;

    if (g_i == NULL || g_q == NULL)
        abort();
    for (j = 0; j < k; j++) {
        int q;
        long long h = (length + 1) / 2;
        double c_i = 0.0;
        double c_q = 0.0;
        double est_i;
        double est_q;

        if (h_i != NULL)
            h_i[j] = 0.0;
        if (h_q != NULL)
            h_q[j] = 0.0;
        if (!hit[j])
            continue;

        /* reference */
        q = ipr_mod_inverse(root[j] % length, length);
        for (n = 0; n < length; n++) {
            long long r = (long long)n * (((long long)q * n + 1) % length) % length * h % length;
            double a = 2.0 * IPR_PI * (double)r / length - 2.0 * IPR_PI * n * pos[j] / (256.0 * m_size);
            g_i[n] = cos(a);
            g_q[n] = sin(a);
        }

        /* estimate */
        for (n = 0; n < length; n++) {
            c_i += re[n] * g_i[n] + im[n] * g_q[n];
            c_q += im[n] * g_i[n] - re[n] * g_q[n];
        }
        est_i = c_i / length;
        est_q = c_q / length;
        if (h_i != NULL)
            h_i[j] = est_i;
        if (h_q != NULL)
            h_q[j] = est_q;

        /* subtraction */
        for (n = 0; n < length; n++) {
            re[n] -= est_i * g_i[n] - est_q * g_q[n];
            im[n] -= est_i * g_q[n] + est_q * g_i[n];
        }
    }
    free(g_i);
    free(g_q);
}

void ipr_cancel_double(int length, int log2m, int k, const int *hit, const int *root,
                       const double *pos, double *re, double *im)
{
    ipr_cancel_double_est(length, log2m, k, hit, root, pos, re, im, NULL, NULL);
}
