#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "ipr_cancel.h"
#include "ipr_internal.h"

#define MAX_L 1151

static int failed;
static int checks;
static double worst_fixed = -400.0;
static double worst_double = -400.0;

static void expect(int ok, const char *what, int length, int root, unsigned pos, double seen)
{
    checks++;
    if (!ok) {
        failed++;
        printf("FAIL %s: L %d root %d pos %u seen %g\n", what, length, root, pos, seen);
    }
}

/* x_u*(q·k mod L) from the closed form of the sequence, not the phase recurrence */
static void zc_element(int length, int root, int k, double *c, double *s)
{
    long long q = ipr_mod_inverse(root, length);
    long long m = q * k % length;
    long long t = (long long)root * m * (m + 1) % (2LL * length);
    double a = IPR_PI * (double)t / length;

    *c = cos(a);
    *s = sin(a);
}

/* gain·X_u[n]·exp(-j·2π·n·x/(256·M)) added to the spectrum */
static void add_preamble(int length, int log2m, int root, double amp, double angle, double pos,
                         double *re, double *im)
{
    double m_size = (double)(1 << log2m);
    int n;

    for (n = 0; n < length; n++) {
        double c;
        double s;
        double a = angle - 2.0 * IPR_PI * n * pos / (256.0 * m_size);

        zc_element(length, root, n, &c, &s);
        re[n] += amp * (c * cos(a) - s * sin(a));
        im[n] += amp * (c * sin(a) + s * cos(a));
    }
}

static double power(int length, const double *re, const double *im)
{
    double p = 0.0;
    int n;

    for (n = 0; n < length; n++)
        p += re[n] * re[n] + im[n] * im[n];
    return p;
}

static double power_int(int length, const int *re, const int *im)
{
    double p = 0.0;
    int n;

    for (n = 0; n < length; n++)
        p += (double)re[n] * re[n] + (double)im[n] * im[n];
    return p;
}

static double rng_state = 12345.0;

static double uniform(void)
{
    rng_state = fmod(rng_state * 16807.0, 2147483647.0);
    return rng_state / 2147483647.0;
}

/* k slots with the given preambles; residual at least 20 dB down, h within 1 % of the gain */
static void run_case(int length, int log2m, int k, const int *root, const double *amp,
                     const double *angle, const unsigned *pos, const int *hit)
{
    static double d_re[MAX_L];
    static double d_im[MAX_L];
    static double in_re[MAX_L];
    static double in_im[MAX_L];
    static int f_re[MAX_L];
    static int f_im[MAX_L];
    double dpos[4];
    double dh_i[4];
    double dh_q[4];
    int fh_i[4];
    int fh_q[4];
    double p_in;
    double p_fixed;
    double p_double;
    int sh_in;
    int sh;
    int n;
    int j;

    for (n = 0; n < length; n++) {
        in_re[n] = 0.0;
        in_im[n] = 0.0;
    }
    for (j = 0; j < k; j++)
        add_preamble(length, log2m, root[j], amp[j], angle[j], (double)pos[j], in_re, in_im);
    for (n = 0; n < length; n++) {
        f_re[n] = (int)floor(in_re[n] + 0.5);
        f_im[n] = (int)floor(in_im[n] + 0.5);
        d_re[n] = in_re[n];
        d_im[n] = in_im[n];
    }
    for (j = 0; j < k; j++)
        dpos[j] = (double)pos[j];
    p_in = power(length, in_re, in_im);
    sh_in = ipr_cancel_shift(length, f_re, f_im);

    sh = ipr_cancel_fixed_est(length, log2m, k, hit, root, pos, f_re, f_im, fh_i, fh_q);
    ipr_cancel_double_est(length, log2m, k, hit, root, dpos, d_re, d_im, dh_i, dh_q);
    p_fixed = power_int(length, f_re, f_im);
    p_double = power(length, d_re, d_im);

    if (10.0 * log10((p_fixed + 1e-30) / p_in) > worst_fixed)
        worst_fixed = 10.0 * log10((p_fixed + 1e-30) / p_in);
    if (10.0 * log10((p_double + 1e-300) / p_in) > worst_double)
        worst_double = 10.0 * log10((p_double + 1e-300) / p_in);
    expect(p_fixed <= 0.01 * p_in, "fixed residual", length, root[0], pos[0],
           10.0 * log10((p_fixed + 1e-30) / p_in));
    expect(p_double <= 0.01 * p_in, "double residual", length, root[0], pos[0],
           10.0 * log10((p_double + 1e-300) / p_in));
    expect(sh == ipr_cancel_shift(length, f_re, f_im), "shift", length, root[0], pos[0], sh);
    expect(sh >= sh_in, "shift not below the input's", length, root[0], pos[0], sh);
    for (j = 0; j < k; j++) {
        double g_i = hit[j] ? amp[j] * cos(angle[j]) : 0.0;
        double g_q = hit[j] ? amp[j] * sin(angle[j]) : 0.0;
        double leak = 0.0;
        double ef;
        double ed;
        double em;
        int i;

        /* other preambles leak into the estimate by about 1/sqrt(L) of their gain */
        for (i = 0; i < k; i++)
            if (i != j)
                leak += 2.0 * amp[i] / sqrt((double)length);
        ef = hypot(fh_i[j] / 4.0 - g_i, fh_q[j] / 4.0 - g_q);
        ed = hypot(dh_i[j] - g_i, dh_q[j] - g_q);
        em = hypot(fh_i[j] / 4.0 - dh_i[j], fh_q[j] / 4.0 - dh_q[j]);
        expect(ef <= 0.01 * amp[j] + leak, "fixed h", length, root[j], pos[j], ef);
        expect(ed <= 1e-6 * amp[j] + leak, "double h", length, root[j], pos[j], ed);
        expect(em <= 0.01 * amp[j] + 1.0, "fixed h against double h", length, root[j], pos[j], em);
    }
}

/* full-scale words: every residual word stays in 18 bits */
static void full_scale(int length, int log2m)
{
    static int re[MAX_L];
    static int im[MAX_L];
    int hit = 1;
    int root = 1;
    unsigned pos = 0;
    int n;
    int ok = 1;

    for (n = 0; n < length; n++) {
        re[n] = (n & 1) ? -131072 : 131071;
        im[n] = (n & 2) ? -131072 : 131071;
    }
    ipr_cancel_fixed(length, log2m, 1, &hit, &root, &pos, re, im);
    for (n = 0; n < length; n++)
        if (re[n] < -131072 || re[n] > 131071 || im[n] < -131072 || im[n] > 131071)
            ok = 0;
    expect(ok, "full scale words in 18 bits", length, root, pos, 0);
}

/* an empty slot keeps every word */
static void empty_slot(int length, int log2m)
{
    static int re[MAX_L];
    static int im[MAX_L];
    static int keep_re[MAX_L];
    static int keep_im[MAX_L];
    int hit = 0;
    int root = 5;
    unsigned pos = 300;
    int h_i = 1;
    int h_q = 1;
    int same = 1;
    int n;

    for (n = 0; n < length; n++) {
        re[n] = keep_re[n] = (int)(uniform() * 200000.0) - 100000;
        im[n] = keep_im[n] = (int)(uniform() * 200000.0) - 100000;
    }
    ipr_cancel_fixed_est(length, log2m, 1, &hit, &root, &pos, re, im, &h_i, &h_q);
    for (n = 0; n < length; n++)
        if (re[n] != keep_re[n] || im[n] != keep_im[n])
            same = 0;
    expect(same && h_i == 0 && h_q == 0, "empty slot", length, root, pos, 0);
}

int main(void)
{
    static const int lengths[4] = {139, 571, 839, 1151};
    static const int log2ms[4] = {8, 10, 10, 11};
    int c;

    for (c = 0; c < 4; c++) {
        int length = lengths[c];
        int log2m = log2ms[c];
        unsigned top = 256u << log2m;
        unsigned places[6];
        int p;

        places[0] = 0;
        places[1] = 1;
        places[2] = 255;
        places[3] = top / 3 + 77;
        places[4] = top - 256;
        places[5] = top - 1;
        for (p = 0; p < 6; p++) {
            int root = 1 + (int)(uniform() * (length - 1));
            int hit = 1;
            double amp = 1000.0 + uniform() * 60000.0;
            double angle = 2.0 * IPR_PI * uniform();

            run_case(length, log2m, 1, &root, &amp, &angle, &places[p], &hit);
        }

        /* two roots, two slots, one empty slot between */
        {
            int root[3] = {1 + (int)(uniform() * (length - 1)), 0, 0};
            double amp[3] = {40000.0, 0.0, 9000.0};
            double angle[3] = {1.0, 0.0, -2.5};
            unsigned pos[3] = {(unsigned)(uniform() * top), 0, (unsigned)(uniform() * top)};
            int hit[3] = {1, 0, 1};

            root[1] = root[0];
            root[2] = root[0] % (length - 1) + 1;
            run_case(length, log2m, 3, root, amp, angle, pos, hit);
        }
        full_scale(length, log2m);
        empty_slot(length, log2m);
    }
    printf("worst residual: fixed %.1f dB, double %.1f dB\n", worst_fixed, worst_double);
    printf("%d checks, %d failed\n", checks, failed);
    return failed != 0;
}
