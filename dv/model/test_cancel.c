#include <math.h>
#include <stdio.h>
#include <string.h>

#include "ipr_detect.h"

static int passed;
static int failed;

static void expect(const char *name, long long got, long long want)
{
    if (got == want) {
        passed++;
    } else {
        failed++;
        printf("FAIL %s: got %lld, expected %lld\n", name, got, want);
    }
}

#define NOISE_DBFS (-40.0)
#define ALPHA 0x300
#define BETA 0xa00

/* signal power of a preamble that lies snr_db above the noise in its band */
static double power_over_noise(const unsigned int *d, double snr_db)
{
    int length = ipr_length_of(ipr_desc_field(d, "LCODE"));
    double band = 10.0 * log10(length * 122.88e6 / ipr_desc_field(d, "NU") / 122.88e6);

    return NOISE_DBFS + band + snr_db;
}

/* one occasion, L = 139 at 30 kHz, ncs 0 gives one preamble a root */
static void desc_139(unsigned int *d, int fdm_log2, int smask, int u0, int ncs, int npre, int k)
{
    int f;

    ipr_desc_build(d, IPR_FMT_A1, 3, 0, 0, fdm_log2, smask, 0x77);
    ipr_desc_set_time(d, 20, 2, 0, 0, 0, -1);
    for (f = 0; f < IPR_MAX_FO; f++)
        ipr_desc_set_bin(d, f, -560 + 140 * f);
    ipr_desc_set_preambles(d, u0, ncs, npre);
    ipr_desc_set_k(d, k);
}

/* delay in samples that puts the peak of preamble p at profile position x (bins) */
static double delay_at(const unsigned int *d, int p, double x)
{
    int length = ipr_length_of(ipr_desc_field(d, "LCODE"));
    int cv = (int)((d[48 + 2 * p] >> 8) & 0x7ff);
    int m_size = length == 139 ? 256 : (length == 1151 ? 2048 : 1024);
    double bin = (double)ipr_desc_field(d, "NU") / m_size;
    double start = (double)((length - cv) % length) * m_size / length;

    return (x - start) * bin;
}

static int entry_count(const unsigned int *rec)
{
    int n = 0;
    int p;

    for (p = 0; p < 64; p++)
        n += ipr_rec_preamble(rec, p, NULL, NULL);
    return n;
}

/* descriptor field K and admission */
static void test_field(void)
{
    unsigned int d[256];
    int k;

    desc_139(d, 0, 1, 1, 0, 2, 0);
    for (k = 0; k < 8; k++) {
        char name[64];
        int rc;
        ipr_desc_set_k(d, k);
        sprintf(name, "field K %d", k);
        expect(name, ipr_desc_field(d, "K"), k);
        expect(name, (int)((d[0] >> 12) & 7), k);
        ipr_model_reset();
        rc = ipr_model_admit(d, 0, 19, 0, 1, NULL, NULL, NULL, NULL);
        sprintf(name, "admission K %d", k);
        expect(name, rc, k > 4 ? IPR_REASON_INVALID : IPR_ACCEPT);
    }
    expect("set K 8", ipr_desc_set_k(d, 8), IPR_ERR_ARG);
    expect("set K -1", ipr_desc_set_k(d, -1), IPR_ERR_ARG);
}

/* with K = 0 the records do not depend on gamma and hold no cancellation fields */
static void test_k0(void)
{
    static unsigned int a[IPR_RECS_WORDS];
    static unsigned int b[IPR_RECS_WORDS];
    unsigned int d[256];
    int mode;
    int p;

    desc_139(d, 1, 0x3, 5, 13, 40, 0);
    ipr_gen_reset(11);
    ipr_gen_set_noise(NOISE_DBFS);
    ipr_gen_add_ue(d, 0, 3, 20.0, power_over_noise(d, 30.0), 0.0, 2, 0x3);
    ipr_gen_add_ue(d, 1, 17, 70.0, power_over_noise(d, 10.0), 0.0, 1, 0x3);
    for (mode = 0; mode < 2; mode++) {
        char name[64];
        int cancelled = 0;
        ipr_model_run(d, 1, ALPHA, BETA, mode, a);
        ipr_model_run_gamma(d, 1, ALPHA, BETA, 1, mode, b);
        sprintf(name, "K 0 mode %d records equal", mode);
        expect(name, memcmp(a, b, sizeof(a)) == 0, 1);
        for (p = 0; p < 64; p++)
            cancelled += ipr_rec_cancelled(&a[0], p) + ipr_rec_cancelled(&a[136], p);
        sprintf(name, "K 0 mode %d no cancelled entry", mode);
        expect(name, cancelled, 0);
        sprintf(name, "K 0 mode %d words 6 and 7", mode);
        expect(name, a[6] | a[7] | a[136 + 6] | a[136 + 7], 0);
        sprintf(name, "K 0 mode %d both preambles", mode);
        expect(name, ipr_rec_preamble(&a[0], 3, NULL, NULL) + ipr_rec_preamble(&a[136], 17, NULL, NULL), 2);
    }
}

/* S3: a dominant preamble is cancelled and the shift of its spectrum changes */
static void test_dominant(void)
{
    static unsigned int one[IPR_RECS_WORDS];
    static unsigned int zero[IPR_RECS_WORDS];
    unsigned int d[256];
    int mode;

    desc_139(d, 0, 0x1, 5, 13, 20, 1);
    ipr_gen_reset(21);
    ipr_gen_set_noise(NOISE_DBFS);
    ipr_gen_add_ue(d, 0, 2, 150.3, power_over_noise(d, 45.0), 0.0, 1, 0x1);
    ipr_gen_add_ue(d, 0, 14, 40.0, power_over_noise(d, 15.0), 0.0, 1, 0x1);
    for (mode = 0; mode < 2; mode++) {
        char name[80];
        int delay0;
        int delay1;
        unsigned power0;
        unsigned power1;
        int exp0;
        int exp1;
        int exp2;

        ipr_desc_set_k(d, 0);
        ipr_model_run(d, 0, ALPHA, BETA, mode, zero);
        ipr_desc_set_k(d, 1);
        ipr_model_run(d, 0, ALPHA, BETA, mode, one);
        exp0 = (signed char)ipr_rec_field(zero, "EXP");
        exp1 = (signed char)ipr_rec_field(one, "EXP1");
        exp2 = (signed char)ipr_rec_field(one, "EXP");
        sprintf(name, "S3 mode %d first search detects the dominant preamble", mode);
        expect(name, ipr_rec_preamble(zero, 2, &delay0, &power0), 1);
        sprintf(name, "S3 mode %d entry cancelled", mode);
        expect(name, ipr_rec_preamble(one, 2, &delay1, &power1) && ipr_rec_cancelled(one, 2), 1);
        sprintf(name, "S3 mode %d delay of the first search", mode);
        expect(name, delay1, delay0);
        sprintf(name, "S3 mode %d power of the first search", mode);
        expect(name, power1, power0);
        sprintf(name, "S3 mode %d EXP1 is the first exponent", mode);
        expect(name, exp1, exp0);
        sprintf(name, "S3 mode %d NOISE1 is the first noise", mode);
        expect(name, ipr_rec_field(one, "NOISE1"), ipr_rec_field(zero, "NOISE"));
        sprintf(name, "S3 mode %d exponent falls after cancellation", mode);
        expect(name, exp2 < exp1, 1);
        printf("S3 mode %d: EXP1 %d, EXP %d, POWER %u at EXP1 is %.1f dB over NOISE1, "
               "%.1f dB over NOISE at EXP\n",
               mode, exp1, exp2, power1, 10.0 * log10((double)power1 / ipr_rec_field(one, "NOISE1")),
               10.0 * log10(ldexp((double)power1, exp2 - exp1) / ipr_rec_field(one, "NOISE")));
        sprintf(name, "S3 mode %d weak preamble still found", mode);
        expect(name, ipr_rec_preamble(one, 14, NULL, NULL) && !ipr_rec_cancelled(one, 14), 1);
        sprintf(name, "S3 mode %d NDET", mode);
        expect(name, ipr_rec_field(one, "NDET"), entry_count(one));
    }
}

/* S4: gamma is compared with the noise of the preamble's own profile */
static void test_gamma(void)
{
    static unsigned int r[IPR_RECS_WORDS];
    unsigned int d[256];
    int gamma = (int)ceil(4.0 * 139.0 / 3.0 * 256.0) + 256;
    int mode;

    desc_139(d, 0, 0x1, 7, 0, 4, 1);
    expect("S4 four roots", ipr_desc_field(d, "NROOT"), 4);
    ipr_gen_reset(31);
    ipr_gen_set_noise(NOISE_DBFS);
    ipr_gen_add_ue(d, 0, 1, 35.0, power_over_noise(d, 40.0), 0.0, 1, 0x1);
    for (mode = 0; mode < 2; mode++) {
        char name[64];
        double other = 0.0;
        int k;
        ipr_model_run_gamma(d, 0, ALPHA, BETA, gamma, mode, r);
        for (k = 0; k < 4; k++)
            if (k != 1)
                other += (mode ? ipr_first_double[0][k].noise : ipr_first_fixed[0][k].noise) / 3.0;
        printf("S4 mode %d: gamma %.2f, own noise %.4g, other roots' noise %.4g, peak %.4g\n", mode,
               gamma / 256.0, mode ? ipr_first_double[0][1].noise : ipr_first_fixed[0][1].noise,
               other, mode ? ipr_first_double[0][1].power[1] : ipr_first_fixed[0][1].power[1]);
        sprintf(name, "S4 mode %d selected above 4L/3", mode);
        expect(name, ipr_rec_preamble(r, 1, NULL, NULL) && ipr_rec_cancelled(r, 1), 1);
        sprintf(name, "S4 mode %d leakage level below gamma", mode);
        expect(name, (mode ? ipr_first_double[0][1].power[1] : ipr_first_fixed[0][1].power[1]) <
                         gamma / 256.0 * other, 1);
    }
}

/* S1: skirt of a cancelled path and a second path one bin later */
static void test_skirt(void)
{
    static unsigned int r[IPR_RECS_WORDS];
    static unsigned int zero[IPR_RECS_WORDS];
    unsigned int d[256];
    int step;

    /* window 1 ends on bin 255 a whole bin before its fractional end, window 0 starts on bin 0 */
    desc_139(d, 0, 0x1, 5, 13, 10, 1);
    for (step = -2; step <= 2; step++) {
        double x = 255.0 + step / 8.0;
        int mode;

        ipr_gen_reset(41 + step);
        ipr_gen_set_noise(NOISE_DBFS);
        ipr_gen_add_ue(d, 0, 1, delay_at(d, 1, x), power_over_noise(d, 30.0), 0.0, 2, 0x1);
        ipr_gen_set_path(0, 1, 16.0, -6.0);
        for (mode = 0; mode < 2; mode++) {
            char name[80];
            const ipr_det_result *first;
            ipr_desc_set_k(d, 0);
            ipr_model_run(d, 0, ALPHA, BETA, mode, zero);
            ipr_desc_set_k(d, 1);
            ipr_model_run(d, 0, ALPHA, BETA, mode, r);
            first = mode ? &ipr_first_double[0][0] : &ipr_first_fixed[0][0];
            printf("S1 mode %d: path at %.3f bins, estimate %.3f bins, error %+.3f bin, "
                   "entry 0 with K 0 %d, with K 1 %d\n",
                   mode, x, first->x256[1] / 256.0, first->x256[1] / 256.0 - x,
                   ipr_rec_preamble(zero, 0, NULL, NULL), ipr_rec_preamble(r, 0, NULL, NULL));
            sprintf(name, "S1 mode %d offset %d/8 cancelled", mode, step);
            expect(name, ipr_rec_preamble(r, 1, NULL, NULL) && ipr_rec_cancelled(r, 1), 1);
            sprintf(name, "S1 mode %d offset %d/8 no entry for the next preamble", mode, step);
            expect(name, ipr_rec_preamble(r, 0, NULL, NULL), 0);
            sprintf(name, "S1 mode %d offset %d/8 entries", mode, step);
            expect(name, entry_count(r), 1);
        }
    }
}

/* two preambles 20 dB apart on one root */
static void test_two(void)
{
    static unsigned int r[IPR_RECS_WORDS];
    static unsigned int zero[IPR_RECS_WORDS];
    unsigned int d[256];
    int level;
    int mode;

    desc_139(d, 0, 0x3, 9, 13, 10, 2);
    ipr_gen_reset(51);
    ipr_gen_set_noise(NOISE_DBFS);
    ipr_gen_add_ue(d, 0, 1, 60.0, power_over_noise(d, 35.0), 0.0, 1, 0x3);
    ipr_gen_add_ue(d, 0, 6, 100.0, power_over_noise(d, 15.0), 0.0, 1, 0x3);

    /* the weak one is a candidate only below the default level, because the skirt of the strong one sets its noise */
    for (level = 0; level < 2; level++) {
        int gamma = level ? 4 * 256 : IPR_GAMMA_RESET;
        for (mode = 0; mode < 2; mode++) {
            char name[80];
            int delay;
            int p;
            ipr_desc_set_k(d, 0);
            ipr_model_run(d, 0, ALPHA, BETA, mode, zero);
            ipr_desc_set_k(d, 2);
            ipr_model_run_gamma(d, 0, ALPHA, BETA, gamma, mode, r);
            for (p = 0; p < 2; p++) {
                const ipr_det_result *first = mode ? &ipr_first_double[0][0] : &ipr_first_fixed[0][0];
                int pre = p ? 6 : 1;
                printf("two gamma %.0f mode %d: preamble %d at %.1f dB over its noise, %s\n", gamma / 256.0,
                       mode, pre, 10.0 * log10(first->power[pre] / first->noise),
                       ipr_rec_cancelled(r, pre) ? "cancelled" : "second search");
            }
            sprintf(name, "two gamma %d mode %d strong one cancelled", level, mode);
            expect(name, ipr_rec_preamble(r, 1, NULL, NULL) && ipr_rec_cancelled(r, 1), 1);
            sprintf(name, "two gamma %d mode %d strong one as in the first search", mode, level);
            expect(name, r[9 + 2] == zero[9 + 2] && r[8 + 2] == (zero[8 + 2] | 2u), 1);
            sprintf(name, "two gamma %d mode %d weak one found", level, mode);
            expect(name, ipr_rec_preamble(r, 6, &delay, NULL), 1);
            sprintf(name, "two gamma %d mode %d weak one cancelled", level, mode);
            expect(name, ipr_rec_cancelled(r, 6), level);
            sprintf(name, "two gamma %d mode %d weak delay within 1 sample", level, mode);
            expect(name, delay >= 1600 - 16 && delay <= 1600 + 16, 1);
            sprintf(name, "two gamma %d mode %d entries", level, mode);
            expect(name, entry_count(r), 2);
            sprintf(name, "two gamma %d mode %d NDET", level, mode);
            expect(name, ipr_rec_field(r, "NDET"), 2);
            sprintf(name, "two gamma %d mode %d slots", level, mode);
            expect(name, ipr_sic_probe[mode][0].nsel, 1 + level);
        }
    }
}

/* bound of an isolated occasion from the formulas of the latency chapter */
static long long formula_bound(const unsigned int *d, int k)
{
    int length = ipr_length_of(ipr_desc_field(d, "LCODE"));
    int scs = ipr_desc_field(d, "SCS");
    int wide = ipr_desc_field(d, "WIDE");
    int dec = scs == 0 ? 12 : (scs == 1 ? (wide ? 3 : 12) : (wide ? 1 : 2));
    long long n_fft = scs == 0 ? 8192 : (scs == 1 ? (wide ? 8192 : 2048) : (scs == 2 ? (wide ? 8192 : 4096) : (wide ? 4096 : 2048)));
    long long m = length == 139 ? 256 : (length == 1151 ? 2048 : 1024);
    long long s = 0;
    long long f = 1LL << ipr_desc_field(d, "FDM_LOG2");
    long long r = ipr_desc_field(d, "NROOT");
    long long npre = ipr_desc_field(d, "NPRE");
    long long p = f * r;
    long long c = m / 4;
    long long w = p * c;
    long long j = n_fft / 4 + 16;
    long long t_fe = dec <= 2 ? 192 : 1152;
    long long t_fl = n_fft / 4 + 72;
    long long windows[64] = {0};
    long long w_max = 0;
    long long x;
    long long y;
    long long c_d;
    long long t_ds;
    long long t_dl;
    long long e = 0;
    long long a;
    long long c_end;
    long long s_end;
    long long d_end;
    long long q;
    long long store;
    long long gen;
    long long n_l = 0;
    long long t_x;
    int i;

    for (i = 0; i < 8; i++)
        s += (ipr_desc_field(d, "SMASK") >> i) & 1;
    for (i = 0; i < npre; i++)
        windows[d[48 + 2 * i] & 0x3f] += 1 + (d[49 + 2 * i] & 3);
    for (i = 0; i < 64; i++)
        w_max = windows[i] > w_max ? windows[i] : w_max;
    x = w_max + 12 - m / 4 > 0 ? w_max + 12 - m / 4 : 0;
    y = w_max + 24 - m / 4 > 0 ? w_max + 24 - m / 4 : 0;
    c_d = m / 4 + 4 + x;
    t_ds = m / 2 + 32 + y;
    t_dl = 104 + 3 * (x > 0 ? w_max : windows[r - 1]);

    a = e + t_fe;
    c_end = a + t_fl + 112 + j + w + (s - 1) * (j > w ? j : w);
    s_end = c_end + (m / 4 + 72) + t_ds + (p - 1) * (c_d - c);
    d_end = s_end + t_dl;
    if (k > 0) {
        for (q = length; q > 0; q >>= 1)
            n_l++;
        store = (length + 3) / 4 + 1;
        gen = (length + 3) / 4 > 20 + 5 * n_l ? (length + 3) / 4 : 20 + 5 * n_l;
        gen = gen > store ? gen : store;
        t_x = 24 + 5 * n_l + f * (gen + (s - 1) * store + 40) +
              f * k * (gen + ((s > 2 ? s : 2) - 1) * store + 40) + store + 64;
        c_end = d_end + 48 + t_x + 112 + s * w;
        s_end = c_end + (m / 4 + 72) + t_ds + (p - 1) * (c_d - c);
        d_end = s_end + t_dl + 16;
    }
    return d_end + f * 48 - e + 4096;
}

static void test_bounds(void)
{
    static const int worked[2] = {53693, 18724};
    unsigned int d[256];
    int k;
    int p;
    int roots;
    int bound;
    char name[80];

    /* format 0, one frequency occasion, 8 streams, 8 roots */
    ipr_desc_build(d, IPR_FMT_0, 0, 2, 0, 0, 0xff, 1);
    ipr_desc_set_time(d, 30, 3, 0, 0, 0, -1);
    roots = ipr_desc_set_preambles(d, 22, 104, 64);
    expect("bound format 0 roots", roots, 8);
    for (k = 0; k <= 4; k += 4) {
        ipr_desc_set_k(d, k);
        ipr_model_reset();
        bound = ipr_model_bound(d);
        printf("bound format 0, FDM 1, 8 streams, 8 roots, K %d: %d clocks (formula %lld, limit 73728)\n",
               k, bound, formula_bound(d, k));
        sprintf(name, "bound format 0 K %d formula", k);
        expect(name, bound, formula_bound(d, k));
        if (k == 4) {
            sprintf(name, "bound format 0 K %d worked number", k);
            expect(name, bound, worked[0]);
        }
        sprintf(name, "bound format 0 K %d within 73728", k);
        expect(name, bound <= 73728, 1);
    }

    /* L = 139 at 30 kHz, two frequency occasions, 8 streams, 4 roots */
    desc_139(d, 1, 0xff, 1, 0, 4, 0);
    for (p = 0; p < 64; p++)
        ipr_desc_set_preamble(d, p, p / 16, 8 * (p % 16), 8, 0, 0, 0);
    d[1] = (d[1] & ~0x7f7fu) | 4u | (64u << 8);
    roots = ipr_desc_field(d, "NROOT");
    expect("bound 139 roots", roots, 4);
    for (k = 0; k <= 4; k += 4) {
        ipr_desc_set_k(d, k);
        ipr_model_reset();
        bound = ipr_model_bound(d);
        printf("bound L 139, 30 kHz, FDM 2, 8 streams, 4 roots, K %d: %d clocks (formula %lld, limit 24576)\n",
               k, bound, formula_bound(d, k));
        sprintf(name, "bound 139 K %d formula", k);
        expect(name, bound, formula_bound(d, k));
        if (k == 4) {
            sprintf(name, "bound 139 K %d worked number", k);
            expect(name, bound, worked[1]);
        }
        sprintf(name, "bound 139 K %d within 24576", k);
        expect(name, bound <= 24576, 1);
    }
}

/* store halves and the release rule */
static void test_halves(void)
{
    unsigned int d[256];
    int sfn;
    int rc;
    int k;
    int limit = 0xfffff;

    /* L = 139: halves alternate */
    ipr_model_reset();
    ipr_model_set_active(0, limit, limit, 4096);
    expect("halves none before accept", ipr_model_last_half(), -1);
    for (k = 0; k < 4; k++) {
        char name[64];
        desc_139(d, 0, 0x1, 1, 0, 2, 1);
        ipr_desc_set_time(d, 20 + k, 2, 0, 0, 0, -1);
        rc = ipr_model_admit(d, 0, 19, 0, 1, NULL, NULL, NULL, NULL);
        sprintf(name, "halves accept %d", k);
        expect(name, rc, IPR_ACCEPT);
        sprintf(name, "halves alternate %d", k);
        expect(name, ipr_model_last_half(), k & 1);
    }

    /* L = 839 with FDM 8 takes both, and the next starts with half 0 */
    ipr_desc_build(d, IPR_FMT_0, 0, 2, 0, 3, 0x1, 1);
    ipr_desc_set_time(d, 40, 3, 0, 0, 0, -1);
    for (k = 0; k < 8; k++)
        ipr_desc_set_bin(d, k, -3400 + 845 * k);
    ipr_desc_set_preambles(d, 22, 0, 1);
    rc = ipr_model_admit(d, 0, 39, 0, 1, NULL, NULL, NULL, NULL);
    expect("halves FDM 8 accept", rc, IPR_ACCEPT);
    expect("halves FDM 8 both", ipr_model_last_half(), 2);
    desc_139(d, 0, 0x1, 1, 0, 2, 1);
    ipr_desc_set_time(d, 50, 2, 0, 0, 0, -1);
    expect("halves after both accept", ipr_model_admit(d, 0, 49, 0, 1, NULL, NULL, NULL, NULL), IPR_ACCEPT);
    expect("halves after both", ipr_model_last_half(), 0);

    /* occasions one symbol apart behind a long correlator queue */
    ipr_model_reset();
    ipr_model_set_active(0, limit, limit, 4096);
    for (sfn = 0; sfn < 3; sfn++) {
        char name[64];
        desc_139(d, 2, 0xff, 1, 0, 64, 0);
        ipr_desc_set_time(d, 60, 2, 0, 3 * sfn, 0, -1);
        rc = ipr_model_admit(d, 0, 59, 0, 1, NULL, NULL, NULL, NULL);
        sprintf(name, "halves queue occasion %d", sfn);
        expect(name, rc, sfn < 2 ? IPR_ACCEPT : IPR_REASON_BUDGET);
    }
    expect("halves rejected keeps the alternation", ipr_model_last_half(), 1);
    ipr_model_set_active(0, 24576, 73728, 4096);
}

/* a preamble held only by its alias window is no candidate */
static void test_alias(void)
{
    static unsigned int r[IPR_RECS_WORDS];
    static unsigned int zero[IPR_RECS_WORDS];
    unsigned int d[256];
    int f;
    int mode;

    ipr_desc_build(d, IPR_FMT_C2, 3, 0, 0, 0, 0x1, 0x78);
    ipr_desc_set_time(d, 20, 2, 0, 0, 0, -1);
    for (f = 0; f < IPR_MAX_FO; f++)
        ipr_desc_set_bin(d, f, -560 + 140 * f);
    ipr_desc_set_preambles(d, 5, 13, 1);
    ipr_desc_set_preamble(d, 0, 0, 0, 13, 1, 119, 0);
    ipr_gen_reset(61);
    ipr_gen_set_noise(NOISE_DBFS);
    ipr_gen_add_ue(d, 0, 0, 25.3 * 4096.0 / 139.0, power_over_noise(d, 30.0), 0.0, 1, 0x1);
    for (mode = 0; mode < 2; mode++) {
        char name[64];
        const ipr_det_result *first;
        ipr_desc_set_k(d, 0);
        ipr_model_run(d, 0, ALPHA, BETA, mode, zero);
        ipr_desc_set_k(d, 1);
        ipr_model_run(d, 0, ALPHA, BETA, mode, r);
        first = mode ? &ipr_first_double[0][0] : &ipr_first_fixed[0][0];
        sprintf(name, "alias mode %d held by the alias window", mode);
        expect(name, first->det[0] && first->kind[0] == 1, 1);
        sprintf(name, "alias mode %d not selected", mode);
        expect(name, ipr_sic_probe[mode][0].nsel, 0);
        sprintf(name, "alias mode %d reported by the second search", mode);
        expect(name, ipr_rec_preamble(r, 0, NULL, NULL) && !ipr_rec_cancelled(r, 0), 1);
        sprintf(name, "alias mode %d entry as with K 0", mode);
        expect(name, r[8] == zero[8] && r[9] == zero[9], 1);
    }
}

/* random occasions: the merge against the record of K = 0, and the two modes against each other */
static void test_random(void)
{
    static const int modes[][5] = {
        {IPR_FMT_A1, 3, 0, 0, 139}, {IPR_FMT_A2, 2, 0, 0, 139}, {IPR_FMT_C2, 3, 1, 0, 571},
        {IPR_FMT_B4, 2, 3, 1, 1151}, {IPR_FMT_3, 1, 2, 0, 839},
    };
    static unsigned int r[2][IPR_RECS_WORDS];
    static unsigned int zero[IPR_RECS_WORDS];
    unsigned long long state = 0x5851f42d4c957f2dull;
    unsigned int d[256];
    int decisions = 0;
    int agree = 0;
    int cancelled = 0;
    int bad = 0;
    int n;

    for (n = 0; n < 40; n++) {
        int pick[12];
        int c;
        int k;
        int f;
        int nfo;
        int length;
        int mode;
        int u;

        for (c = 0; c < 12; c++) {
            state ^= state << 13;
            state ^= state >> 7;
            state ^= state << 17;
            pick[c] = (int)(state % 1000003ull);
        }
        c = pick[0] % 5;
        length = modes[c][4];
        nfo = 1 + pick[1] % 2;
        k = 1 + pick[2] % 4;
        ipr_desc_build(d, modes[c][0], modes[c][1], modes[c][2], modes[c][3], nfo - 1, 0x3 << (pick[3] % 3), n);
        ipr_desc_set_time(d, pick[4] % 1024, pick[5] % 10, 0, 0, 0, -1);
        for (f = 0; f < nfo; f++)
            ipr_desc_set_bin(d, f, -length - 3 + f * (length + 7));
        ipr_desc_set_preambles(d, 1 + pick[6] % (length / 3), 13 + 20 * (pick[7] % 2), 24);
        ipr_desc_set_k(d, k);
        ipr_gen_reset(700 + n);
        ipr_gen_set_noise(NOISE_DBFS);
        for (u = 0; u < 2 + pick[8] % 5; u++) {
            state ^= state << 13;
            state ^= state >> 7;
            state ^= state << 17;
            ipr_gen_add_ue(d, (int)(state % (unsigned)nfo), (int)((state >> 8) % 24), (double)((state >> 20) % 300),
                           power_over_noise(d, (double)((state >> 32) % 40)), 0.0, 1 + (int)((state >> 40) % 2), 0xff);
        }

        for (mode = 0; mode < 2; mode++) {
            ipr_desc_set_k(d, 0);
            ipr_model_run(d, n, ALPHA, BETA, mode, zero);
            ipr_desc_set_k(d, k);
            ipr_model_run(d, n, ALPHA, BETA, mode, r[mode]);
            for (f = 0; f < nfo; f++) {
                const unsigned int *rec = &r[mode][f * IPR_REC_WORDS];
                const unsigned int *ref = &zero[f * IPR_REC_WORDS];
                int count = 0;
                int p;
                if (rec[6] != ref[4] || rec[7] != ref[5])
                    bad++;
                for (p = 0; p < 64; p++) {
                    if (!ipr_rec_cancelled(rec, p))
                        continue;
                    count++;
                    if (rec[8 + 2 * p] != (ref[8 + 2 * p] | 2u) || rec[9 + 2 * p] != ref[9 + 2 * p])
                        bad++;
                }
                if (count > k || count != ipr_sic_probe[mode][f].nsel ||
                    (int)ipr_rec_field(rec, "NDET") != entry_count(rec))
                    bad++;
                cancelled += count;
            }
        }
        for (f = 0; f < nfo; f++) {
            int p;
            for (p = 0; p < 64; p++) {
                decisions++;
                agree += (r[0][f * IPR_REC_WORDS + 8 + 2 * p] & 3u) == (r[1][f * IPR_REC_WORDS + 8 + 2 * p] & 3u);
            }
        }
    }
    printf("random: %d cancelled entries, fixed and double agree on %d of %d entries (%.2f%%)\n", cancelled,
           agree, decisions, 100.0 * agree / decisions);
    expect("random merges as the record of K 0", bad, 0);
    expect("random cancelled entries", cancelled > 40, 1);
    expect("random agreement of the modes at least 99%", 100 * agree >= 99 * decisions, 1);
}

int main(void)
{
    test_field();
    test_k0();
    test_dominant();
    test_gamma();
    test_skirt();
    test_two();
    test_bounds();
    test_halves();
    test_alias();
    test_random();
    printf("test_cancel: %d passed, %d failed\n", passed, failed);
    return failed != 0;
}
