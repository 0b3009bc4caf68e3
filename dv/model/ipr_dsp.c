#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "ipr_internal.h"

int ipr_mod_inverse(int a, int m)
{
    long long t = 0;
    long long new_t = 1;
    long long r = m;
    long long new_r = ((a % m) + m) % m;

    while (new_r != 0) {
        long long q = r / new_r;
        long long tmp = t - q * new_t;
        t = new_t;
        new_t = tmp;
        tmp = r - q * new_r;
        r = new_r;
        new_r = tmp;
    }
    if (r != 1)
        return 0;
    return (int)((t % m + m) % m);
}

/* phase index m of exp(-j*pi*m/L), reduced modulo 2L to keep it exact */
static int zc_phase(int length, int u, int i)
{
    long long m = (long long)u * i % (2 * length);
    return (int)(m * (i + 1) % (2 * length));
}

void ipr_zc_time(int length, int u, ipr_cplx *x)
{
    int i;

    for (i = 0; i < length; i++) {
        double a = -IPR_PI * zc_phase(length, u, i) / length;
        x[i].re = cos(a);
        x[i].im = sin(a);
    }
}

/* X_u(k) = X_u(0) conj(x_u(q k mod L)) with q the inverse of u */
void ipr_zc_freq(int length, int u, ipr_cplx *x)
{
    long double s_re = 0.0L;
    long double s_im = 0.0L;
    int q = ipr_mod_inverse(u, length);
    int i;

    for (i = 0; i < length; i++) {
        long double a = -3.141592653589793238462643383279L * zc_phase(length, u, i) / length;
        s_re += cosl(a);
        s_im += sinl(a);
    }
    for (i = 0; i < length; i++) {
        int n = (int)((long long)q * i % length);
        double a = IPR_PI * zc_phase(length, u, n) / length;
        double c = cos(a);
        double s = sin(a);
        x[i].re = (double)s_re * c - (double)s_im * s;
        x[i].im = (double)s_re * s + (double)s_im * c;
    }
}

void ipr_dft(const ipr_cplx *x, ipr_cplx *y, int n, int inverse)
{
    double sign = inverse ? 1.0 : -1.0;
    int k;
    int i;

    for (k = 0; k < n; k++) {
        long double re = 0.0L;
        long double im = 0.0L;
        for (i = 0; i < n; i++) {
            long long m = (long long)i * k % n;
            double a = sign * 2.0 * IPR_PI * (double)m / n;
            double c = cos(a);
            double s = sin(a);
            re += x[i].re * c - x[i].im * s;
            im += x[i].re * s + x[i].im * c;
        }
        y[k].re = (double)re;
        y[k].im = (double)im;
    }
}

/* mixed radix, decimation in time; radix 2, 3, or a direct transform */
static void fft_rec(const ipr_cplx *in, int stride, ipr_cplx *out, int n, double sign, ipr_cplx *work)
{
    int p;
    int m;
    int j;
    int k;
    int r;

    if (n == 1) {
        out[0] = in[0];
        return;
    }
    if (n % 4 == 0 && n > 4)
        p = 4;
    else if (n % 2 == 0)
        p = 2;
    else if (n % 3 == 0)
        p = 3;
    else
        p = n;
    m = n / p;

    for (r = 0; r < p; r++)
        fft_rec(in + r * stride, stride * p, work + r * m, m, sign, out);

    for (k = 0; k < m; k++) {
        ipr_cplx t[8];
        ipr_cplx *tt = p <= 8 ? t : NULL;

        if (tt == NULL) {
            /* direct transform for an odd prime length */
            for (j = 0; j < p; j++) {
                long double re = 0.0L;
                long double im = 0.0L;
                for (r = 0; r < p; r++) {
                    double a = sign * 2.0 * IPR_PI * (double)(((long long)r * j) % p) / p;
                    re += work[r].re * cos(a) - work[r].im * sin(a);
                    im += work[r].re * sin(a) + work[r].im * cos(a);
                }
                out[j].re = (double)re;
                out[j].im = (double)im;
            }
            return;
        }

        for (r = 0; r < p; r++) {
            double a = sign * 2.0 * IPR_PI * (double)r * k / n;
            double c = cos(a);
            double s = sin(a);
            ipr_cplx v = work[r * m + k];
            tt[r].re = v.re * c - v.im * s;
            tt[r].im = v.re * s + v.im * c;
        }
        for (j = 0; j < p; j++) {
            double re = 0.0;
            double im = 0.0;
            for (r = 0; r < p; r++) {
                int e = (r * j) % p;
                double c;
                double s;
                if (p == 4) {
                    static const double c4[4] = {1.0, 0.0, -1.0, 0.0};
                    static const double s4[4] = {0.0, 1.0, 0.0, -1.0};
                    c = c4[e];
                    s = sign * s4[e];
                } else if (p == 2) {
                    c = e ? -1.0 : 1.0;
                    s = 0.0;
                } else {
                    double a = sign * 2.0 * IPR_PI * e / p;
                    c = cos(a);
                    s = sin(a);
                }
                re += tt[r].re * c - tt[r].im * s;
                im += tt[r].re * s + tt[r].im * c;
            }
            out[k + j * m].re = re;
            out[k + j * m].im = im;
        }
    }
}

void ipr_fft(ipr_cplx *x, int n, int inverse)
{
    ipr_cplx *in = malloc(sizeof(ipr_cplx) * (size_t)n);
    ipr_cplx *work = malloc(sizeof(ipr_cplx) * (size_t)n);

    if (in == NULL || work == NULL) {
        free(in);
        free(work);
        return;
    }
    memcpy(in, x, sizeof(ipr_cplx) * (size_t)n);
    fft_rec(in, 1, x, n, inverse ? 1.0 : -1.0, work);
    free(in);
    free(work);
}
