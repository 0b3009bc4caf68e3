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

static const int lengths[4] = {139, 571, 839, 1151};

/* frequency occasions side by side around DC */
static void spread_bins(unsigned int *d, int length, int fdm_log2)
{
    int nfo = 1 << fdm_log2;
    int f;

    for (f = 0; f < nfo; f++)
        ipr_desc_set_bin(d, f, -(nfo * length) / 2 + length * f);
}

static void short_desc(unsigned int *d, int format, int scs, int lcode, int wide, int fdm_log2,
                       int smask, int nroot)
{
    ipr_desc_build(d, format, scs, lcode, wide, fdm_log2, smask, 0x55);
    ipr_desc_set_time(d, 10, 1, 0, 0, 0, -1);
    ipr_desc_set_preambles(d, 1, 0, nroot);
    spread_bins(d, lengths[lcode], fdm_log2);
}

static void set_counts(unsigned int *d, int nroot, int npre)
{
    d[1] = (d[1] & ~0x7f7fu) | (unsigned)nroot | ((unsigned)npre << 8);
}

/* nroot roots with the same number of preambles each */
static void grid_table(unsigned int *d, int length, int nroot, int per_root)
{
    int r;
    int k;

    for (r = 0; r < nroot; r++) {
        ipr_desc_set_root(d, r, 1 + r);
        for (k = 0; k < per_root; k++)
            ipr_desc_set_preamble(d, r * per_root + k, r, k * (length / per_root),
                                  length / per_root, 0, 0, 0);
    }
    set_counts(d, nroot, nroot * per_root);
}

static unsigned long long rng_state = 0x2545f4914f6cdd1dull;

static int pick(int lo, int hi)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return lo + (int)(rng_state % (unsigned long long)(hi - lo + 1));
}

/* bound and schedule, kept apart from the model */
#define SPEC_NEVER (-(1LL << 50))

typedef struct {
    long long fft_free;
    int fft_prev;
    long long corr_free;
    long long det_free;
    long long rec_free;
    long long rec_pend;
    long long d_end_det;
} spec_sched;

typedef struct {
    int dec;
    int fft_n;
    int ifft_n;
    int streams;
    int nfo;
    int nroot;
    int last_windows;
    int most_windows;
} spec_occ;

static long long max_ll(long long a, long long b)
{
    return a > b ? a : b;
}

static void spec_clear(spec_sched *s)
{
    s->fft_free = SPEC_NEVER;
    s->fft_prev = 0;
    s->corr_free = SPEC_NEVER;
    s->det_free = SPEC_NEVER;
    s->rec_free = SPEC_NEVER;
    s->rec_pend = 0;
    s->d_end_det = 0;
}

static long long spec_bound(spec_sched *s, const spec_occ *o, long long e, int fabric, int commit)
{
    long long t_fe = o->dec <= 2 ? 192 : 1152;
    long long job = o->fft_n / 4 + 16;
    long long t_fl = o->fft_n / 4 + 72;
    long long t_cs = 112;
    long long corr = o->ifft_n / 4;
    long long t_cl = o->ifft_n / 4 + 72;
    long long excess = max_ll(0, o->most_windows + 12 - o->ifft_n / 4);
    long long det = o->ifft_n / 4 + 4 + excess;
    long long t_ds = o->ifft_n / 2 + 32 + max_ll(0, o->most_windows + 24 - o->ifft_n / 4);
    long long t_dl = 104 + 3LL * (excess > 0 ? o->most_windows : o->last_windows);
    long long profiles = (long long)o->nfo * o->nroot;
    long long work = profiles * corr;
    long long s_end;
    long long a = max_ll(e + t_fe, s->fft_free);
    long long c_end;
    long long d_end;
    long long r_end;

    /* a job of another size waits until the previous one has left the core */
    if (s->fft_prev != 0 && s->fft_prev != o->fft_n)
        a = max_ll(e + t_fe, s->fft_free + s->fft_prev / 4 + 72);
    c_end = max_ll(s->corr_free + o->streams * work,
                   a + t_fl + t_cs + job + work + (o->streams - 1) * max_ll(job, work));
    s_end = max_ll(s->det_free + profiles * det,
                   c_end + t_cl + t_ds + (profiles - 1) * (det - corr));
    d_end = s_end + t_dl;
    r_end = max_ll(max_ll(d_end, s->rec_free + s->rec_pend), e + s->rec_pend) +
            (long long)o->nfo * 48;

    s->d_end_det = s->det_free + profiles * det > c_end + t_cl + t_ds + (profiles - 1) * (det - corr);
    if (commit) {
        s->fft_free = a + o->streams * job;
        s->fft_prev = o->fft_n;
        s->corr_free = c_end;
        s->det_free = d_end - t_dl;
        s->rec_free = r_end;
        s->rec_pend = 0;
    }
    return r_end - e + fabric;
}

/* windows of the last root, from the raw preamble table */
static int spec_last_windows(const unsigned int *d)
{
    int nroot = d[1] & 0x7f;
    int npre = (d[1] >> 8) & 0x7f;
    int count = 0;
    int p;

    for (p = 0; p < npre; p++)
        if ((int)(d[48 + 2 * p] & 0x3f) == nroot - 1)
            count += 1 + (int)(d[49 + 2 * p] & 3);
    return count;
}

/* largest number of windows of one root */
static int spec_most_windows(const unsigned int *d)
{
    int npre = (d[1] >> 8) & 0x7f;
    int count[64] = {0};
    int most = 0;
    int p;

    for (p = 0; p < npre; p++) {
        int root = d[48 + 2 * p] & 0x3f;
        count[root] += 1 + (int)(d[49 + 2 * p] & 3);
        if (count[root] > most)
            most = count[root];
    }
    return most;
}

static int popcount8(int mask)
{
    int n = 0;
    int k;

    for (k = 0; k < 8; k++)
        n += (mask >> k) & 1;
    return n;
}

/* last kept sample from the occasion timing rules, no timing offset */
static long long spec_last(const unsigned int *d)
{
    int scs = d[0] & 3;
    int mu = scs == 3 ? 1 : 0;
    int nrep = (d[0] >> 8) & 0xf;
    int sfn = d[2] & 0x3ff;
    int subframe = (d[2] >> 10) & 0xf;
    int l = ((d[2] >> 16) & 0xf) + ((d[2] >> 20) & 7) * ((d[2] >> 24) & 0xf) + 14 * ((d[2] >> 14) & 1);
    int cp = d[3] & 0x1ffff;
    int nu = d[4] & 0x1ffff;
    long long t0 = (long long)l * ((8192 >> mu) + (576 >> mu));
    int k;

    for (k = 0; k < l; k++)
        if (k == 0 || k == 7 << mu)
            t0 += 64;
    if (scs >= 2)
        for (k = 0; k <= 2; k++)
            if (61440LL * k >= t0 && 61440LL * k <= t0 + cp + (long long)nrep * nu)
                cp += 64;
    return (long long)sfn * 1228800 + 122880LL * subframe + t0 + cp + (long long)nrep * nu - 1;
}

/* admission with the timing offset that puts the arm point on target */
static int admit_limited(const unsigned int *d, int target, int now, int limit, int *last,
                         int *bound)
{
    int arm;
    int offset;
    int placed;
    int rc;

    target = ipr_time(0, target);
    ipr_occasion_times(d, 0, NULL, NULL, NULL, NULL, NULL, &arm);
    offset = ipr_time_diff(target, arm);
    if (offset < -131072 || offset > 131071) {
        expect("testbench: arm point within the timing offset range", offset, 0);
        return -1;
    }
    ipr_model_set_active(offset, limit, 73728, 4096);
    rc = ipr_model_admit(d, 0, ipr_time_sfn(now), ipr_time_fsample(now), 1, NULL, last, &placed,
                         bound);
    ipr_model_set_active(0, 24576, 73728, 4096);
    if (placed != target)
        expect("testbench: arm point placed", placed, target);
    return rc;
}

static int admit_at_arm(const unsigned int *d, int target, int now, int *last, int *bound)
{
    return admit_limited(d, target, now, 24576, last, bound);
}

/* prefix extension */
static void test_prefix(void)
{
    unsigned int d[256];
    int lsym;
    int tsym;
    int cp;
    int seq;
    int last;
    int arm;

    ipr_desc_build(d, IPR_FMT_C0, 3, 0, 0, 0, 1, 0);
    ipr_desc_set_preambles(d, 1, 0, 1);
    ipr_desc_set_time(d, 3, 2, 1, 0, 0, -1);
    expect("c0 l14 decode", ipr_occasion_times(d, 0, &lsym, &tsym, &cp, &seq, &last, &arm), 0);
    expect("c0 l14 symbol", lsym, 14);
    expect("c0 l14 start", tsym, 61440);
    expect("c0 l14 prefix", cp, 2544);
    expect("c0 l14 seq", seq, 3 * 1228800 + 2 * 122880 + 61440 + 2544);
    expect("c0 l14 last", last, seq + 4096 - 1);
    expect("c0 l14 arm", arm, seq - 256);

    ipr_desc_build(d, IPR_FMT_A2, 2, 0, 0, 0, 1, 0);
    ipr_desc_set_preambles(d, 1, 0, 1);
    ipr_desc_set_time(d, 0, 0, 0, 4, 0, -1);
    ipr_occasion_times(d, 0, &lsym, &tsym, &cp, &seq, &last, &arm);
    expect("a2 l4 start", tsym, 4 * 8768 + 64);
    expect("a2 l4 prefix", cp, 2304 + 64);

    ipr_desc_build(d, IPR_FMT_B4, 2, 0, 0, 0, 1, 0);
    ipr_desc_set_preambles(d, 1, 0, 1);
    ipr_desc_set_time(d, 0, 0, 0, 0, 0, -1);
    ipr_occasion_times(d, -100, &lsym, &tsym, &cp, &seq, &last, &arm);
    expect("b4 l0 prefix", cp, 3744 + 128);
    expect("b4 l0 seq with offset", seq, 3744 + 128 - 100);

    ipr_desc_build(d, IPR_FMT_0, 0, 2, 0, 0, 1, 0);
    ipr_desc_set_preambles(d, 1, 0, 1);
    ipr_desc_set_time(d, 1023, 9, 0, 0, 0, -1);
    ipr_occasion_times(d, 0, &lsym, &tsym, &cp, &seq, &last, &arm);
    expect("fmt0 prefix", cp, 12672);
    expect("fmt0 arm", arm, 1023 * 1228800 + 9 * 122880 + 12672 - 2048);
    expect("fmt0 last wraps", last, (int)((1023LL * 1228800 + 9 * 122880 + 12672 + 98304 - 1) % (1024LL * 1228800)));
}

/* worked numbers of the latency bound */
static void test_bound(void)
{
    static const spec_occ short_target = {2, 2048, 256, 8, 8, 4, 16, 16};
    static const spec_occ long_target = {12, 8192, 1024, 8, 1, 8, 8, 8};
    static const spec_occ cases[4] = {
        {1, 4096, 1024, 8, 4, 4, 16, 16},
        {1, 8192, 2048, 8, 4, 4, 16, 16},
        {2, 2048, 1024, 8, 4, 4, 16, 16},
        {2, 4096, 2048, 8, 4, 4, 16, 16},
    };
    spec_sched sched;
    unsigned int d[256];
    int seq;
    int last;
    int arm;
    int bound;
    int rc;

    /* helper against the worked numbers */
    spec_clear(&sched);
    expect("spec short target", spec_bound(&sched, &short_target, 0, 4096, 0), 22852);
    expect("spec long target", spec_bound(&sched, &long_target, 0, 4096, 0), 27116);
    expect("spec 571 dec1", spec_bound(&sched, &cases[0], 0, 4096, 0), 40580);
    expect("spec 1151 dec1", spec_bound(&sched, &cases[1], 0, 4096, 0), 76164);
    expect("spec 571 dec2", spec_bound(&sched, &cases[2], 0, 4096, 0), 39556);
    expect("spec 1151 dec2", spec_bound(&sched, &cases[3], 0, 4096, 0), 74116);

    ipr_model_reset();
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 3, 0xff, 4);
    grid_table(d, 139, 4, 16);
    expect("short target windows", spec_last_windows(d), 16);
    expect("short bound", ipr_model_bound(d), 22852);
    rc = ipr_model_admit(d, 0, 9, 0, 1, &seq, &last, &arm, &bound);
    expect("short accept", rc, IPR_ACCEPT);
    expect("short admit bound", bound, 22852);

    ipr_model_reset();
    ipr_desc_build(d, IPR_FMT_0, 0, 2, 0, 0, 0xff, 0);
    ipr_desc_set_time(d, 10, 1, 0, 0, 0, -1);
    grid_table(d, 839, 8, 8);
    expect("long target windows", spec_last_windows(d), 8);
    expect("long bound", ipr_model_bound(d), 27116);

    ipr_model_reset();
    short_desc(d, IPR_FMT_A1, 3, 1, 0, 2, 0xff, 4);
    grid_table(d, 571, 4, 16);
    expect("571 dec2 bound", ipr_model_bound(d), 39556);
    expect("571 dec2 region first", ipr_model_admit(d, 0, 9, 0, 1, &seq, &last, &arm, &bound),
           IPR_REASON_REGION);
    short_desc(d, IPR_FMT_A1, 3, 1, 1, 2, 0xff, 4);
    grid_table(d, 571, 4, 16);
    ipr_model_reset();
    expect("571 dec1 bound", ipr_model_bound(d), 40580);
    expect("571 dec1 budget", ipr_model_admit(d, 0, 9, 0, 1, &seq, &last, &arm, &bound),
           IPR_REASON_BUDGET);
    expect("571 dec1 admit bound", bound, 40580);
    short_desc(d, IPR_FMT_A1, 2, 3, 0, 2, 0xff, 4);
    grid_table(d, 1151, 4, 16);
    expect("1151 dec2 bound", ipr_model_bound(d), 74116);
    short_desc(d, IPR_FMT_A1, 2, 3, 1, 2, 0xff, 4);
    grid_table(d, 1151, 4, 16);
    expect("1151 dec1 bound", ipr_model_bound(d), 76164);

    /* size change: at the order spacing the drain lies before E1 + T_FE, a closer E1 meets it */
    {
        static const spec_occ long_first = {12, 8192, 1024, 8, 1, 1, 1, 1};
        static const spec_occ short_next = {2, 2048, 256, 8, 1, 1, 1, 1};
        unsigned int e[256];
        spec_sched kept;

        spec_clear(&sched);
        spec_bound(&sched, &long_first, 0, 4096, 1);
        expect("size change first transform free", sched.fft_free, 17664);
        expect("size change first correlator free", sched.corr_free, 20152);
        kept = sched;
        expect("spec size change", spec_bound(&sched, &short_next, 21504, 4096, 0), 9723);
        expect("spec size change drain", spec_bound(&sched, &short_next, 18000, 4096, 0), 11315);
        kept.fft_prev = 2048;
        expect("spec same size", spec_bound(&kept, &short_next, 18000, 4096, 0), 9723);

        ipr_model_reset();
        ipr_desc_build(d, IPR_FMT_0, 0, 2, 0, 0, 0xff, 1);
        ipr_desc_set_time(d, 10, 1, 0, 0, 0, -1);
        ipr_desc_set_preambles(d, 1, 0, 1);
        expect("size change first", ipr_model_admit(d, 0, 9, 0, 1, &seq, &last, &arm, &bound),
               IPR_ACCEPT);
        short_desc(e, IPR_FMT_C0, 3, 0, 0, 0, 0xff, 1);
        ipr_desc_set_time(e, 10, 1, 0, 26, 0, -1);
        expect("size change next", admit_at_arm(e, last + 1025, ipr_time(9, 0), NULL, &bound),
               IPR_ACCEPT);
        expect("size change next bound", bound, 9723);
    }
}

/* schedule across occasions */
static void test_schedule(void)
{
    spec_sched sched;
    spec_occ occ;
    unsigned int d[256];
    unsigned int e[256];
    long long first_bound;
    long long second_bound;
    int seq;
    int last;
    int arm;
    int bound;

    ipr_model_reset();
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 3, 0xff, 4);
    expect("first accept", ipr_model_admit(d, 0, 9, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);
    expect("first last", last, spec_last(d));

    /* a heavy occasion right behind another waits for the correlator */
    ipr_model_reset();
    ipr_model_set_active(0, 0xfffff, 73728, 4096);
    short_desc(e, IPR_FMT_A1, 2, 3, 0, 1, 0xff, 16);
    occ = (spec_occ){2, 4096, 2048, 8, 2, 16, spec_last_windows(e), spec_most_windows(e)};
    spec_clear(&sched);
    first_bound = spec_bound(&sched, &occ, 4 * spec_last(e), 4096, 1);
    expect("heavy first", ipr_model_admit(e, 0, 9, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);
    expect("heavy first bound", bound, first_bound);
    ipr_desc_set_time(e, 10, 1, 0, 2, 0, -1);
    second_bound = spec_bound(&sched, &occ, 4 * spec_last(e), 4096, 1);
    expect("heavy second waits", second_bound > first_bound, 1);
    expect("heavy second", ipr_model_admit(e, 1, 9, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);
    expect("heavy second bound", bound, second_bound);

    /* relabelled count: the second occasion keeps its place in the schedule */
    ipr_model_reset();
    ipr_model_set_active(0, 0xfffff, 73728, 4096);
    ipr_desc_set_time(e, 10, 1, 0, 0, 0, -1);
    expect("relabel first", ipr_model_admit(e, 0, 9, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);
    ipr_model_relabel(ipr_time(10, 0), ipr_time(15, 0));
    ipr_model_time_jump();
    ipr_desc_set_time(e, 15, 1, 0, 2, 0, -1);
    expect("relabel second", ipr_model_admit(e, 1, 14, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);
    expect("relabel second bound", bound, second_bound);
    ipr_model_set_active(0, 24576, 73728, 4096);

    /* rejected descriptors hold back the next records */
    ipr_model_reset();
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 3, 0xff, 4);
    occ = (spec_occ){2, 2048, 256, 8, 8, 4, spec_last_windows(d), spec_most_windows(d)};
    spec_clear(&sched);
    memcpy(e, d, sizeof(e));
    e[0] &= ~(0xffu << 16);
    expect("empty mask invalid", ipr_model_admit(e, 0, 9, 0, 1, &seq, &last, &arm, &bound), IPR_REASON_INVALID);
    sched.rec_pend += 8 * 48;
    expect("after reject", ipr_model_admit(d, 1, 9, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);
    expect("after reject bound", bound, spec_bound(&sched, &occ, 4 * spec_last(d), 4096, 1));

    /* sixty rejects of eight records each outlast the detector */
    ipr_model_reset();
    {
        int k;
        for (k = 0; k < 60; k++)
            ipr_model_admit(e, k, 9, 0, 1, NULL, NULL, NULL, NULL);
    }
    expect("pending records bound", ipr_model_bound(d), 60 * 384 + 384 + 4096);
    expect("pending records budget", ipr_model_admit(d, 60, 9, 0, 1, NULL, NULL, NULL, NULL), IPR_REASON_BUDGET);
}

/* reasons in order */
static void test_reasons(void)
{
    unsigned int d[256];
    unsigned int e[256];
    int seq;
    int last;
    int arm;
    int bound;
    int now_sfn = 10;
    int now_fs;

    ipr_model_reset();
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 0, 0x03, 2);
    ipr_occasion_times(d, 0, NULL, NULL, NULL, &seq, &last, &arm);
    now_fs = (arm % 1228800) - 64;

    memcpy(e, d, sizeof(e));
    e[0] = (e[0] & ~0xfu) | 0x1u;
    expect("bad mode", ipr_model_admit(e, 0, now_sfn, now_fs, 1, NULL, NULL, NULL, NULL), IPR_REASON_INVALID);
    memcpy(e, d, sizeof(e));
    e[4] = 8192;
    expect("bad nu", ipr_model_admit(e, 0, now_sfn, now_fs, 1, NULL, NULL, NULL, NULL), IPR_REASON_INVALID);
    memcpy(e, d, sizeof(e));
    e[0] = (e[0] & ~0xf00u) | (13u << 8);
    expect("nrep 13", ipr_model_admit(e, 0, now_sfn, now_fs, 1, NULL, NULL, NULL, NULL), IPR_REASON_INVALID);
    memcpy(e, d, sizeof(e));
    ipr_desc_set_root(e, 1, 139);
    expect("root L", ipr_model_admit(e, 0, now_sfn, now_fs, 1, NULL, NULL, NULL, NULL), IPR_REASON_INVALID);
    memcpy(e, d, sizeof(e));
    ipr_desc_set_preamble(e, 1, 0, 0, 0, 0, 0, 0);
    ipr_desc_set_preamble(e, 0, 1, 0, 0, 0, 0, 0);
    expect("root order", ipr_model_admit(e, 0, now_sfn, now_fs, 1, NULL, NULL, NULL, NULL), IPR_REASON_INVALID);
    memcpy(e, d, sizeof(e));
    ipr_desc_set_preamble(e, 0, 0, 10, 20, 3, 0, 0);
    expect("nalias 3", ipr_model_admit(e, 0, now_sfn, now_fs, 1, NULL, NULL, NULL, NULL), IPR_REASON_INVALID);
    memcpy(e, d, sizeof(e));
    ipr_desc_set_time(e, 10, 1, 0, 0, 6, 5);
    expect("l beyond slot pair", ipr_model_admit(e, 0, now_sfn, now_fs, 1, NULL, NULL, NULL, NULL), IPR_REASON_INVALID);

    /* region before late */
    memcpy(e, d, sizeof(e));
    ipr_desc_set_bin(e, 0, 870 - 138);
    expect("region edge ok", ipr_model_bound(e) > 0, 1);
    ipr_desc_set_bin(e, 0, 870 - 137);
    expect("region", ipr_model_admit(e, 0, now_sfn, now_fs + 1000, 0, NULL, NULL, NULL, NULL), IPR_REASON_REGION);
    ipr_desc_set_bin(e, 0, -871);
    expect("region low", ipr_model_admit(e, 0, now_sfn, now_fs, 1, NULL, NULL, NULL, NULL), IPR_REASON_REGION);

    expect("late by one", ipr_model_admit(d, 0, now_sfn, now_fs + 1, 1, NULL, NULL, NULL, NULL), IPR_REASON_LATE);
    expect("unlocked", ipr_model_admit(d, 0, now_sfn, now_fs, 0, NULL, NULL, NULL, NULL), IPR_REASON_LATE);
    expect("on time", ipr_model_admit(d, 0, now_sfn, now_fs, 1, NULL, NULL, NULL, NULL), IPR_ACCEPT);

    /* next occasion must arm after last + 128 */
    memcpy(e, d, sizeof(e));
    ipr_desc_set_time(e, 10, 1, 0, 1, 0, -1);
    ipr_occasion_times(e, 0, NULL, NULL, NULL, &seq, NULL, &arm);
    expect("order", ipr_model_admit(e, 1, now_sfn, now_fs, 1, NULL, NULL, NULL, NULL),
           arm < last + 129 ? IPR_REASON_ORDER : IPR_ACCEPT);
    ipr_model_time_jump();
    expect("order after jump", ipr_model_admit(e, 1, now_sfn, now_fs, 1, NULL, NULL, NULL, NULL), IPR_ACCEPT);

    /* tight limit */
    ipr_model_reset();
    ipr_model_set_active(0, 5000, 73728, 4096);
    expect("budget", ipr_model_admit(d, 0, now_sfn, now_fs, 1, NULL, NULL, NULL, &bound), IPR_REASON_BUDGET);
    expect("budget bound", bound > 5000, 1);
}

typedef struct {
    int format;
    int scs;
    int lcode;
    int wide;
    int dec;
    int fft_n;
    int ifft_n;
} spec_mode;

static const spec_mode mode_list[] = {
    {IPR_FMT_A1, 3, 0, 0, 2, 2048, 256},   {IPR_FMT_A1, 3, 1, 1, 1, 4096, 1024},
    {IPR_FMT_A1, 3, 1, 0, 2, 2048, 1024},  {IPR_FMT_A1, 2, 3, 0, 2, 4096, 2048},
    {IPR_FMT_A1, 2, 3, 1, 1, 8192, 2048},  {IPR_FMT_A1, 2, 0, 0, 2, 4096, 256},
    {IPR_FMT_0, 0, 2, 0, 12, 8192, 1024},  {IPR_FMT_3, 1, 2, 0, 12, 2048, 1024},
    {IPR_FMT_3, 1, 2, 1, 3, 8192, 1024},
};

#define MODES ((int)(sizeof(mode_list) / sizeof(mode_list[0])))

static int spec_region_limit(int fft_n)
{
    return fft_n == 2048 ? 870 : fft_n == 4096 ? 1740 : 3481;
}

static int spec_overlap(const int *bins, int nfo, int length)
{
    int f;
    int g;

    for (f = 0; f < nfo; f++)
        for (g = f + 1; g < nfo; g++) {
            int lo = bins[f] > bins[g] ? bins[f] : bins[g];
            int hi = (bins[f] < bins[g] ? bins[f] : bins[g]) + length - 1;
            if (lo <= hi)
                return 1;
        }
    return 0;
}

static int spec_out_of_region(const int *bins, int nfo, int length, int limit)
{
    int f;

    for (f = 0; f < nfo; f++)
        if (bins[f] < -limit || bins[f] + length - 1 > limit)
            return 1;
    return 0;
}

/* checks up to LATE only, because an unlocked counter rejects every valid descriptor */
static int admit_unlocked(const unsigned int *d)
{
    return ipr_model_admit(d, 0, 9, 0, 0, NULL, NULL, NULL, NULL);
}

static void two_bins(unsigned int *d, int bin0, int bin1)
{
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 1, 0x01, 1);
    ipr_desc_set_bin(d, 0, bin0);
    ipr_desc_set_bin(d, 1, bin1);
}

/* overlapping frequency occasions */
static void test_overlap(void)
{
    static const int wide_layout[8] = {-870, -593, -454, -315, -176, -37, 102, 241};
    unsigned int d[256];
    unsigned int r[1088];
    int count[IPR_REASON_TIMEJUMP + 1] = {0};
    int bins[IPR_MAX_FO];
    int n;
    int f;

    ipr_model_reset();

    /* neighbours one bin apart and sharing one bin */
    two_bins(d, 0, 139);
    expect("adjacent occasions", admit_unlocked(d), IPR_REASON_LATE);
    two_bins(d, 139, 0);
    expect("adjacent occasions reversed", admit_unlocked(d), IPR_REASON_LATE);
    two_bins(d, 0, 138);
    expect("one shared bin", admit_unlocked(d), IPR_REASON_INVALID);
    two_bins(d, 138, 0);
    expect("one shared bin reversed", admit_unlocked(d), IPR_REASON_INVALID);
    two_bins(d, -500, -500);
    expect("same first bin", admit_unlocked(d), IPR_REASON_INVALID);
    expect("overlap bound", ipr_model_bound(d) < 0, 1);
    expect("overlap times", ipr_occasion_times(d, 0, NULL, NULL, NULL, NULL, NULL, NULL),
           IPR_REASON_INVALID);

    /* first and last of eight */
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 3, 0x01, 1);
    for (f = 0; f < 8; f++)
        ipr_desc_set_bin(d, f, wide_layout[f]);
    expect("eight apart", admit_unlocked(d), IPR_REASON_LATE);
    ipr_desc_set_bin(d, 7, -870 + 138);
    expect("first and last share a bin", admit_unlocked(d), IPR_REASON_INVALID);

    /* bins of occasions at or above 2^FDM_LOG2 are not looked at */
    two_bins(d, 0, 139);
    for (f = 2; f < 8; f++)
        ipr_desc_set_bin(d, f, 0);
    expect("unused bins ignored", admit_unlocked(d), IPR_REASON_LATE);

    /* BIN is signed 16 bits */
    two_bins(d, 32767, -32768);
    expect("signed extremes apart", admit_unlocked(d), IPR_REASON_REGION);
    two_bins(d, -10, 5);
    expect("negative bin overlaps", admit_unlocked(d), IPR_REASON_INVALID);
    two_bins(d, -10, 129);
    expect("negative bin adjacent", admit_unlocked(d), IPR_REASON_LATE);

    /* INVALID comes before REGION */
    two_bins(d, 2000, 2050);
    expect("overlap out of region", admit_unlocked(d), IPR_REASON_INVALID);
    two_bins(d, 2000, 2139);
    expect("apart out of region", admit_unlocked(d), IPR_REASON_REGION);

    /* default bins of the builder */
    ipr_desc_build(d, IPR_FMT_A1, 3, 0, 0, 1, 0x01, 0);
    ipr_desc_set_time(d, 10, 1, 0, 0, 0, -1);
    ipr_desc_set_preambles(d, 1, 0, 1);
    expect("default bins with two occasions", admit_unlocked(d), IPR_REASON_INVALID);
    ipr_desc_build(d, IPR_FMT_A1, 3, 0, 0, 0, 0x01, 0);
    ipr_desc_set_time(d, 10, 1, 0, 0, 0, -1);
    ipr_desc_set_preambles(d, 1, 0, 1);
    expect("default bin with one occasion", admit_unlocked(d), IPR_REASON_LATE);

    /* bins set first survive the other helpers */
    ipr_desc_build(d, IPR_FMT_A1, 3, 0, 0, 3, 0xff, 0);
    spread_bins(d, 139, 3);
    ipr_desc_set_time(d, 10, 1, 0, 0, 0, -1);
    ipr_desc_set_nco(d, 0x01000000);
    ipr_desc_set_preambles(d, 1, 13, 64);
    expect("helpers keep bins", admit_unlocked(d), IPR_REASON_LATE);

    /* error records of an overlapping descriptor */
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 2, 0x01, 1);
    ipr_desc_set_bin(d, 3, 0);
    ipr_desc_set_bin(d, 2, 100);
    n = ipr_model_error_records(d, 5, IPR_REASON_INVALID, r);
    expect("overlap records", n, 4);
    expect("overlap record reason", ipr_rec_field(&r[136 * 3], "REASON"), IPR_REASON_INVALID);
    expect("overlap record lsym", ipr_rec_field(&r[136 * 3], "LSYM"), 0);

    /* random layouts against the intersection rule */
    for (n = 0; n < 4000; n++) {
        const spec_mode *m = &mode_list[pick(0, MODES - 1)];
        int length = lengths[m->lcode];
        int limit = spec_region_limit(m->fft_n);
        int fdm_log2 = pick(0, 3);
        int nfo = 1 << fdm_log2;
        int want;
        int got;

        ipr_desc_build(d, m->format, m->scs, m->lcode, m->wide, fdm_log2, pick(1, 255), n);
        ipr_desc_set_time(d, 10, 1, 0, 0, 0, -1);
        ipr_desc_set_preambles(d, pick(1, length - 1), 0, pick(1, 8));
        for (f = 0; f < IPR_MAX_FO; f++) {
            if (f == 0 || pick(0, 3) == 0)
                bins[f] = pick(-limit - length, limit);
            else
                bins[f] = bins[f - 1] + length + pick(-2, 2 + pick(0, 1) * 200);
            if (pick(0, 199) == 0)
                bins[f] = pick(-32768, 32767);
            ipr_desc_set_bin(d, f, bins[f]);
        }
        for (f = 0; f < IPR_MAX_FO; f++)
            bins[f] = (short)(unsigned short)(bins[f] & 0xffff);
        if (spec_overlap(bins, nfo, length))
            want = IPR_REASON_INVALID;
        else if (spec_out_of_region(bins, nfo, length, limit))
            want = IPR_REASON_REGION;
        else
            want = IPR_REASON_LATE;
        got = admit_unlocked(d);
        count[want]++;
        if (got != want) {
            char name[96];
            sprintf(name, "random layout %d L %d fdm %d", n, length, nfo);
            expect(name, got, want);
        }
    }
    expect("random layouts overlapping", count[IPR_REASON_INVALID] > 300, 1);
    expect("random layouts out of region", count[IPR_REASON_REGION] > 300, 1);
    expect("random layouts valid", count[IPR_REASON_LATE] > 300, 1);
    printf("random layouts: %d invalid, %d region, %d valid\n", count[IPR_REASON_INVALID],
           count[IPR_REASON_REGION], count[IPR_REASON_LATE]);
}

/* detector latency of the last root */
static void test_detector_tail(void)
{
    spec_sched sched;
    spec_sched stale;
    spec_occ occ;
    spec_occ second;
    unsigned int d[256];
    unsigned int e[256];
    long long want;
    int last;
    int bound;
    int p;
    int n;

    /* three roots, windows of the last one counted with their aliases */
    ipr_model_reset();
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 0, 0x01, 1);
    for (p = 0; p < 3; p++)
        ipr_desc_set_root(d, p, 1 + p);
    ipr_desc_set_preamble(d, 0, 0, 0, 20, 2, 5, 7);
    for (p = 1; p < 5; p++)
        ipr_desc_set_preamble(d, p, 0, 20 * p, 20, 0, 0, 0);
    ipr_desc_set_preamble(d, 5, 1, 0, 30, 0, 0, 0);
    ipr_desc_set_preamble(d, 6, 1, 30, 30, 1, 60, 0);
    ipr_desc_set_preamble(d, 7, 2, 0, 40, 0, 0, 0);
    ipr_desc_set_preamble(d, 8, 2, 40, 40, 1, 50, 0);
    ipr_desc_set_preamble(d, 9, 2, 80, 40, 2, 10, 20);
    for (p = 10; p < 13; p++)
        ipr_desc_set_preamble(d, p, 2, 0, 40, 2, 10, 20);
    set_counts(d, 3, 10);
    expect("last root windows by hand", spec_last_windows(d), 6);
    occ = (spec_occ){2, 2048, 256, 1, 1, 3, 6, 7};
    spec_clear(&sched);
    want = spec_bound(&sched, &occ, 0, 4096, 0);
    expect("last root windows bound", ipr_model_bound(d), want);
    occ.last_windows = 0;
    expect("three clocks per window", want - spec_bound(&sched, &occ, 0, 4096, 0), 18);

    /* no preamble on the last root */
    set_counts(d, 4, 10);
    ipr_desc_set_root(d, 3, 4);
    occ = (spec_occ){2, 2048, 256, 1, 1, 4, 0, 7};
    expect("empty last root", ipr_model_bound(d), spec_bound(&sched, &occ, 0, 4096, 0));

    /* sixty-four preambles with two aliases each on a single root */
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 0, 0x01, 1);
    for (p = 0; p < 64; p++)
        ipr_desc_set_preamble(d, p, 0, 2 * p, 2, 2, 1, 138);
    set_counts(d, 1, 64);
    occ = (spec_occ){2, 2048, 256, 1, 1, 1, 192, 192};
    want = spec_bound(&sched, &occ, 0, 4096, 0);
    expect("full alias table", ipr_model_bound(d), want);
    expect("full alias table windows", spec_most_windows(d), 192);
    occ.most_windows = 0;
    expect("one clock a window over M/4 - 24", want - spec_bound(&sched, &occ, 0, 4096, 0),
           192 + 24 - 64);

    /* the heavy root is not the last one */
    ipr_desc_set_root(d, 1, 2);
    for (p = 60; p < 64; p++)
        ipr_desc_set_preamble(d, p, 1, 2 * p, 2, 0, 0, 0);
    set_counts(d, 2, 64);
    occ = (spec_occ){2, 2048, 256, 1, 1, 2, 4, 180};
    expect("heavy first root", ipr_model_bound(d), spec_bound(&sched, &occ, 0, 4096, 0));

    /* the detector holds the next occasion back by the first one's scan end, not its tail */
    ipr_model_reset();
    ipr_model_set_active(0, 0xfffff, 73728, 4096);
    short_desc(e, IPR_FMT_A1, 2, 3, 0, 1, 0xff, 16);
    for (p = 15; p < 64; p++)
        ipr_desc_set_preamble(e, p, 15, 20 * (p - 15), 20, 2, 300, 700);
    set_counts(e, 16, 64);
    occ = (spec_occ){2, 4096, 2048, 8, 2, 16, spec_last_windows(e), spec_most_windows(e)};
    expect("heavy tail windows", occ.last_windows, 49 * 3);
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 0, 0x01, 8);
    ipr_desc_set_time(d, 10, 1, 0, 4, 0, -1);
    second = (spec_occ){2, 2048, 256, 1, 1, 8, spec_last_windows(d), spec_most_windows(d)};

    spec_clear(&sched);
    want = spec_bound(&sched, &occ, 4 * spec_last(e), 4096, 1);
    expect("tail first", ipr_model_admit(e, 0, 9, 0, 1, NULL, &last, NULL, &bound), IPR_ACCEPT);
    expect("tail first last", last, spec_last(e));
    expect("tail first bound", bound, want);
    stale = sched;
    stale.det_free += 3LL * occ.last_windows;
    want = spec_bound(&sched, &second, 4 * spec_last(d), 4096, 1);
    expect("tail second held by detector", sched.d_end_det, 1);
    expect("tail second sensitive", spec_bound(&stale, &second, 4 * spec_last(d), 4096, 0) - want,
           3LL * occ.last_windows);
    expect("tail second", ipr_model_admit(d, 1, 9, 0, 1, NULL, &last, NULL, &bound), IPR_ACCEPT);
    expect("tail second last", last, spec_last(d));
    expect("tail second bound", bound, want);
    ipr_model_set_active(0, 24576, 73728, 4096);

    /* random tables and modes from an empty schedule */
    for (n = 0; n < 600; n++) {
        const spec_mode *m = &mode_list[pick(0, MODES - 1)];
        int length = lengths[m->lcode];
        int fdm_log2 = pick(0, 3);
        int smask = pick(1, 255);
        int nroot = pick(1, 8);
        int npre = pick(nroot, 64);
        int slot = 0;
        int r;

        ipr_model_reset();
        ipr_desc_build(d, m->format, m->scs, m->lcode, m->wide, fdm_log2, smask, n);
        ipr_desc_set_time(d, 10, 1, 0, 0, 0, -1);
        spread_bins(d, length, fdm_log2);
        for (r = 0; r < nroot; r++)
            ipr_desc_set_root(d, r, pick(1, length - 1));
        for (p = 0; p < 64; p++) {
            if (slot < nroot - 1 && pick(0, 3) == 0)
                slot++;
            ipr_desc_set_preamble(d, p, slot, pick(0, length - 1), pick(0, length), pick(0, 2),
                                  pick(0, length - 1), pick(0, length - 1));
        }
        set_counts(d, nroot, npre);
        occ = (spec_occ){m->dec, m->fft_n, m->ifft_n, popcount8(smask), 1 << fdm_log2, nroot,
                         spec_last_windows(d), spec_most_windows(d)};
        spec_clear(&sched);
        want = spec_bound(&sched, &occ, 0, 4096, 0);
        if (ipr_model_bound(d) != want) {
            char name[96];
            sprintf(name, "random table %d L %d windows %d", n, length, occ.last_windows);
            expect(name, ipr_model_bound(d), want);
        } else {
            passed++;
        }
    }
}

/* format 0 in subframe 0 of frame 10, one stream */
static void long_occasion(unsigned int *d)
{
    ipr_desc_build(d, IPR_FMT_0, 0, 2, 0, 0, 0x01, 0x77);
    ipr_desc_set_time(d, 10, 0, 0, 0, 0, -1);
    ipr_desc_set_preambles(d, 1, 0, 1);
}

/* C0 at 30 kHz near symbol l0 of a subframe */
static void short_occasion(unsigned int *d, int sfn, int subframe, int l0)
{
    short_desc(d, IPR_FMT_C0, 3, 0, 0, 0, 0x01, 1);
    ipr_desc_set_time(d, sfn, subframe, l0 / 14, l0 % 14, 0, -1);
}

/* order reference across time jumps */
static void test_jump_order(void)
{
    static const int jump_after_arm[3] = {-1, 0, 1};
    unsigned int a[256];
    unsigned int b[256];
    unsigned int d[256];
    char name[96];
    int seq;
    int last_a;
    int arm_a;
    int last_b;
    int end_a;
    int end_b;
    int jump;
    int shift;
    int now;
    int k;

    /* a jump while the long occasion takes samples, the next one not yet armed */
    ipr_model_reset();
    long_occasion(a);
    ipr_occasion_times(a, 0, NULL, NULL, NULL, &seq, &last_a, &arm_a);
    now = arm_a - 20000;
    end_a = last_a + 1025;
    expect("in flight accept", ipr_model_admit(a, 0, ipr_time_sfn(now), ipr_time_fsample(now), 1, NULL, NULL, NULL, NULL),
           IPR_ACCEPT);
    short_occasion(b, 10, 0, 25);
    expect("cancelled accept at the end", admit_at_arm(b, end_a, now, &last_b, NULL), IPR_ACCEPT);
    jump = seq + 50000;
    shift = ipr_time_diff(ipr_time(600, 0), jump);
    ipr_model_relabel(jump, ipr_time(600, 0));
    ipr_model_time_jump();
    now = ipr_time(600, 100);
    short_occasion(d, 600, 0, 2);
    expect("inside the armed window", admit_at_arm(d, end_a + shift - 1, now, NULL, NULL),
           IPR_REASON_ORDER);
    expect("at the end of the armed window", admit_at_arm(d, end_a + shift, now, NULL, NULL),
           IPR_ACCEPT);
    expect("order after the jump", admit_at_arm(d, end_a + shift + 1, now, NULL, NULL),
           IPR_REASON_ORDER);

    /* the jump just before, at and just after the arm point of the short occasion */
    for (k = 0; k < 3; k++) {
        int armed = jump_after_arm[k] > 0;

        ipr_model_reset();
        now = arm_a - 20000;
        ipr_model_admit(a, 0, ipr_time_sfn(now), ipr_time_fsample(now), 1, NULL, NULL, NULL, NULL);
        admit_at_arm(b, end_a, now, &last_b, NULL);
        end_b = last_b + 129;
        jump = end_a + jump_after_arm[k];
        shift = ipr_time_diff(ipr_time(600, 0), jump);
        ipr_model_relabel(jump, ipr_time(600, 0));
        ipr_model_time_jump();
        now = ipr_time(600, 100);
        sprintf(name, "jump %+d from the arm point, inside its window", jump_after_arm[k]);
        expect(name, admit_at_arm(d, end_a + shift + 2000, now, NULL, NULL),
               armed ? IPR_REASON_ORDER : IPR_ACCEPT);
        sprintf(name, "jump %+d from the arm point, at its end", jump_after_arm[k]);
        expect(name, admit_at_arm(d, end_b + shift, now, NULL, NULL),
               armed ? IPR_ACCEPT : IPR_REASON_ORDER);
    }

    /* nothing armed since reset: the cancelled occasion leaves no reference */
    ipr_model_reset();
    now = arm_a - 20000;
    expect("cancelled long accept", ipr_model_admit(a, 0, ipr_time_sfn(now), ipr_time_fsample(now), 1, NULL, NULL, NULL, NULL),
           IPR_ACCEPT);
    jump = arm_a - 5000;
    shift = ipr_time_diff(ipr_time(600, 0), jump);
    ipr_model_relabel(jump, ipr_time(600, 0));
    ipr_model_time_jump();
    now = ipr_time(600, 100);
    expect("inside the cancelled window",
           admit_limited(d, arm_a + shift + 30000, now, 0xfffff, NULL, NULL), IPR_ACCEPT);
    expect("inside the cancelled window, held by its schedule",
           admit_at_arm(d, arm_a + shift + 40000, now, NULL, NULL), IPR_REASON_BUDGET);

    /* a second jump keeps the occasion armed before the first one */
    ipr_model_reset();
    now = arm_a - 20000;
    ipr_model_admit(a, 0, ipr_time_sfn(now), ipr_time_fsample(now), 1, NULL, NULL, NULL, NULL);
    jump = seq + 20000;
    shift = ipr_time_diff(ipr_time(600, 0), jump);
    ipr_model_relabel(jump, ipr_time(600, 0));
    ipr_model_time_jump();
    ipr_model_relabel(ipr_time(600, 20000), ipr_time(300, 0));
    ipr_model_time_jump();
    shift += ipr_time_diff(ipr_time(300, 0), ipr_time(600, 20000));
    now = ipr_time(300, 100);
    short_occasion(d, 300, 0, 2);
    expect("two jumps, inside", admit_at_arm(d, end_a + shift - 1, now, NULL, NULL), IPR_REASON_ORDER);
    expect("two jumps, at the end", admit_at_arm(d, end_a + shift, now, NULL, NULL), IPR_ACCEPT);
}

/* a reference that the count has passed long ago */
static void test_idle(void)
{
    static const int idle_frames[3] = {1748, 2048, 3496};
    unsigned int a[256];
    int last;
    int arm;
    int first_bound;
    int bound;
    int now;
    int k;

    for (k = 0; k < 3; k++) {
        char name[96];
        int frames = idle_frames[k];
        int later;

        ipr_model_reset();
        long_occasion(a);
        ipr_occasion_times(a, 0, NULL, NULL, NULL, NULL, &last, &arm);
        now = arm - 20000;
        expect("idle first", ipr_model_admit(a, 0, ipr_time_sfn(now), ipr_time_fsample(now), 1, NULL, NULL, NULL,
                                             &first_bound),
               IPR_ACCEPT);
        expect("idle same count", ipr_model_admit(a, 1, ipr_time_sfn(now), ipr_time_fsample(now), 1, NULL, NULL,
                                                  NULL, NULL),
               IPR_REASON_ORDER);

        /* the labels come back after 1,024 frames, the count does not */
        ipr_model_advance(frames);
        later = (ipr_time_sfn(now) + frames) & 1023;
        a[2] = (a[2] & ~0x3ffu) | (unsigned)((10 + frames) & 1023);
        sprintf(name, "idle %d frames", frames);
        expect(name, ipr_model_admit(a, 2, later, ipr_time_fsample(now), 1, NULL, NULL, NULL, &bound),
               IPR_ACCEPT);
        sprintf(name, "idle %d frames, empty schedule", frames);
        expect(name, bound, first_bound);
        sprintf(name, "idle %d frames, new reference", frames);
        expect(name, ipr_model_admit(a, 3, later, ipr_time_fsample(now), 1, NULL, NULL, NULL, NULL),
               IPR_REASON_ORDER);
    }
}

/* frame difference of the late check */
static void test_late_frames(void)
{
    unsigned int d[256];
    int now = ipr_time(10, 0);

    short_occasion(d, 521, 9, 24);
    ipr_model_reset();
    expect("511 frames ahead", admit_at_arm(d, ipr_time(521, 9 * 122880 + 100000), now, NULL, NULL),
           IPR_ACCEPT);
    ipr_model_reset();
    expect("511 frames ahead, past half the labels",
           admit_at_arm(d, ipr_time(522, 20000), now, NULL, NULL), IPR_ACCEPT);
    short_occasion(d, 522, 0, 2);
    ipr_model_reset();
    expect("512 frames ahead", admit_at_arm(d, ipr_time(522, 5000), now, NULL, NULL),
           IPR_REASON_LATE);
    short_occasion(d, 9, 9, 24);
    ipr_model_reset();
    expect("previous frame", admit_at_arm(d, ipr_time(10, 20000), now, NULL, NULL), IPR_REASON_LATE);
    short_occasion(d, 10, 0, 2);
    ipr_model_reset();
    expect("same frame", admit_at_arm(d, ipr_time(10, 20000), now, NULL, NULL), IPR_ACCEPT);
}

/* error records */
static void test_records(void)
{
    unsigned int d[256];
    unsigned int r[1088];
    int n;

    short_desc(d, IPR_FMT_B4, 2, 0, 0, 2, 0x81, 3);
    ipr_desc_set_time(d, 77, 4, 0, 2, 0, -1);
    n = ipr_model_error_records(d, 4660, IPR_REASON_LATE, r);
    expect("error record count", n, 4);
    expect("status", ipr_rec_field(&r[136 * 3], "STATUS"), 1);
    expect("reason", ipr_rec_field(&r[136 * 3], "REASON"), IPR_REASON_LATE);
    expect("fo", ipr_rec_field(&r[136 * 3], "FO"), 3);
    expect("fdm", ipr_rec_field(&r[136 * 3], "FDM_LOG2"), 2);
    expect("cookie", ipr_rec_field(&r[136 * 3], "COOKIE"), 0x55);
    expect("dindex", ipr_rec_field(&r[136 * 3], "DINDEX"), 4660);
    expect("sfn", ipr_rec_field(&r[136 * 3], "SFN"), 77);
    expect("subframe", ipr_rec_field(&r[136 * 3], "SUBFRAME"), 4);
    expect("smask", ipr_rec_field(&r[136 * 3], "SMASK"), 0x81);
    expect("lsym", ipr_rec_field(&r[136 * 3], "LSYM"), 2);
    d[0] &= ~(0xffu << 16);
    ipr_model_error_records(d, 1, IPR_REASON_INVALID, r);
    expect("invalid lsym", ipr_rec_field(&r[0], "LSYM"), 0);
    expect("entries zero", r[8] | r[9] | r[135], 0);
}

/* one clean UE per mode, reported in its own window */
static void test_receiver(void)
{
    static const int modes[][4] = {
        {IPR_FMT_A1, 3, 0, 0}, {IPR_FMT_B4, 2, 3, 1}, {IPR_FMT_C2, 3, 1, 0}, {IPR_FMT_3, 1, 2, 1},
    };
    unsigned int d[256];
    unsigned int r[1088];
    int k;

    for (k = 0; k < 4; k++) {
        int mode;
        ipr_desc_build(d, modes[k][0], modes[k][1], modes[k][2], modes[k][3], 1, 0x22, 9);
        ipr_desc_set_time(d, 100, 5, 0, 0, 0, -1);
        ipr_desc_set_nco(d, -0x02000000);
        ipr_desc_set_bin(d, 0, -lengths[modes[k][2]] - 10);
        ipr_desc_set_bin(d, 1, 5);
        ipr_desc_set_preambles(d, 7, 13, 20);
        ipr_gen_reset(k);
        ipr_gen_set_noise(-35.0);
        ipr_gen_add_ue(d, 1, 11, 7.25, -15.0, 0.0, 1, 0xff);
        for (mode = 0; mode < 2; mode++) {
            char name[64];
            int p;
            int hits = 0;
            int delay = -1;
            expect("receiver records", ipr_model_run(d, 3, 0x300, 0xa00, mode, r), 2);
            for (p = 0; p < 64; p++) {
                int dl;
                if (ipr_rec_preamble(&r[136], p, &dl, NULL)) {
                    hits++;
                    if (p == 11)
                        delay = dl;
                }
                hits += ipr_rec_preamble(&r[0], p, NULL, NULL);
            }
            sprintf(name, "receiver %d mode %d detections", k, mode);
            expect(name, hits, 1);
            sprintf(name, "receiver %d mode %d ndet", k, mode);
            expect(name, ipr_rec_field(&r[136], "NDET"), 1);
            sprintf(name, "receiver %d mode %d delay near 116/16", k, mode);
            expect(name, delay >= 116 - 24 && delay <= 116 + 24, 1);
            sprintf(name, "receiver %d mode %d dindex", k, mode);
            expect(name, ipr_rec_field(&r[136], "DINDEX"), 3);
        }
    }
}

/* detector on hand-made profiles, L = 139, M = 256, N = 2048, D = 2 */
#define R_139 15449523LL

static long long s256_139(int x)
{
    return (x * R_139 + (1LL << 14)) >> 15;
}

static long long delay_139(long long t256)
{
    return (t256 * 2 * (1LL << 15) + (1LL << 15)) >> 16;
}

static int quotient(long long left, long long centre, long long right)
{
    long long num = right > left ? right - left : left - right;
    long long den = 2 * (2 * centre - left - right);
    int q = (int)((512 * num + den) / (2 * den));

    return q > 128 ? 128 : q;
}

static void run_profile(const ipr_pre *pre, int npre, double *power, ipr_det_result *out)
{
    ipr_det_ctx c;
    ipr_profile pf;
    int k;

    memset(&c, 0, sizeof(c));
    c.length = 139;
    c.log2m = 8;
    c.log2n = 11;
    c.dec = 2;
    c.alpha = 0x300;
    c.beta = 0xa00;
    c.npre = npre;
    c.pre = pre;
    for (k = 0; k <= 128; k++)
        c.bias[k] = ipr_bias_entry(139, 256, k);
    pf.root_slot = 0;
    pf.exponent = 0;
    pf.power = power;
    pf.sum = 0.0;
    for (k = 0; k < 256; k++)
        pf.sum += power[k];
    ipr_detect_profile(&c, &pf, 1, out);
}

static void flat(double *power)
{
    int k;

    for (k = 0; k < 256; k++)
        power[k] = 100.0;
}

static void test_detector(void)
{
    /* lags 50 to 69 are bins 93 to 128, lag 70 starts at bin 129 */
    ipr_pre pre[4] = {
        {0, 0, 0, 0, {0, 0}},
        {0, 89, 20, 0, {0, 0}},
        {0, 69, 20, 0, {0, 0}},
        {0, 89, 30, 0, {0, 0}},
    };
    static double power[256];
    ipr_det_result res;
    long long t256;

    /* a whole-profile window stops at the next window's first bin */
    flat(power);
    power[200] = 10000.0;
    run_profile(pre, 2, power, &res);
    expect("noise floor", (long long)res.noise, 100);
    expect("cut whole window misses bin 200", res.det[0], 0);
    expect("short window misses bin 200", res.det[1], 0);

    /* peak inside the short window, interpolated towards the right */
    flat(power);
    power[99] = 3000.0;
    power[100] = 10000.0;
    power[101] = 5000.0;
    run_profile(pre, 2, power, &res);
    t256 = 256 * 100 + ipr_bias_entry(139, 256, quotient(3000, 10000, 5000)) - s256_139(50);
    expect("inside peak detected", res.det[1], 1);
    expect("inside peak delay", (long long)res.delay[1], delay_139(t256));
    expect("inside peak power", (long long)res.power[1], 10000);
    expect("inside peak not in cut window", res.det[0], 0);

    /* bin 128.49 is 0.43 bin, about seven samples, before the end of its window */
    flat(power);
    power[127] = 4000.0;
    power[128] = 10000.0;
    power[129] = 9900.0;
    run_profile(pre, 3, power, &res);
    t256 = 256 * 128 + ipr_bias_entry(139, 256, quotient(4000, 10000, 9900)) - s256_139(50);
    expect("end peak outside the edge tolerance", t256 + 32 < s256_139(70) - s256_139(50), 1);
    expect("end peak stays", res.det[1], 1);
    expect("end peak stays delay", (long long)res.delay[1], delay_139(t256));
    expect("end peak not in the next window", res.det[2], 0);

    /* without a window at lag 70 as well */
    run_profile(pre, 2, power, &res);
    expect("end peak stays alone", res.det[1], 1);
    expect("end peak stays alone delay", (long long)res.delay[1], delay_139(t256));

    /* windows with one first bin share the maximum */
    flat(power);
    power[99] = 3000.0;
    power[100] = 10000.0;
    power[101] = 5000.0;
    {
        ipr_pre shared[2] = {pre[1], pre[3]};
        run_profile(shared, 2, power, &res);
        expect("shared first bin, shorter window", res.det[0], 1);
        expect("shared first bin, longer window", res.det[1], 1);
    }

    /* a peak before the first bin of the only window wraps round the profile */
    {
        ipr_pre single = {0, 10, 0, 0, {0, 0}};
        flat(power);
        power[4] = 2000.0;
        power[5] = 10000.0;
        power[6] = 2000.0;
        run_profile(&single, 1, power, &res);
        t256 = 256 * 5 - s256_139(129) + 256 * 256;
        expect("wrapped peak detected", res.det[0], 1);
        expect("wrapped peak delay", (long long)res.delay[0], delay_139(t256));
    }
}

/* edge tolerance of the window assignment, two samples in 1/256 bin */
typedef struct {
    const char *name;
    int length;
    int log2m;
    int log2n;
    int dec;
    int tolerance;
    int start;
    int ncs;
} edge_mode;

static const edge_mode edge_modes[3] = {
    {"30 kHz L=139", 139, 8, 11, 2, 32, 22, 13},
    {"15 kHz L=139", 139, 8, 12, 2, 16, 22, 13},
    {"1.25 kHz L=839", 839, 10, 13, 12, 5, 34, 26},
};

static long long edge_s256(const edge_mode *md, int x)
{
    long long r = md->length == 139 ? 15449523LL : 10238301LL;
    int h = (md->length == 139 ? 8 : 10) + 15 - md->log2m;

    return (x * r + (1LL << (h - 1))) >> h;
}

static long long edge_delay(const edge_mode *md, long long t256)
{
    return (t256 * md->dec * (1LL << (md->log2n + 4)) + (1LL << (md->log2m + 7))) >> (md->log2m + 8);
}

static double edge_gain(double x, int length, int m_size)
{
    if (fabs(x) < 1e-12)
        return 1.0;
    return pow(sin(IPR_PI * x * length / m_size) / (length * sin(IPR_PI * x / m_size)), 2.0);
}

static void run_edge(const edge_mode *md, const ipr_pre *pre, int npre, const double *power,
                     int fixed, ipr_det_result *out)
{
    ipr_det_ctx c;
    ipr_profile pf;
    int m_size = 1 << md->log2m;
    int k;

    memset(&c, 0, sizeof(c));
    c.length = md->length;
    c.log2m = md->log2m;
    c.log2n = md->log2n;
    c.dec = md->dec;
    c.alpha = 0x300;
    c.beta = 0xa00;
    c.npre = npre;
    c.pre = pre;
    for (k = 0; k <= 128; k++)
        c.bias[k] = fixed ? ipr_bias_entry(md->length, m_size, k) : 0;
    pf.root_slot = 0;
    pf.exponent = 0;
    pf.power = power;
    pf.sum = 0.0;
    for (k = 0; k < m_size; k++)
        pf.sum += power[k];
    ipr_detect_profile(&c, &pf, fixed, out);
}

/* two windows of N_cs, the peak on the last bin of the first one on either side of the tolerance */
static void test_edge_tolerance(const edge_mode *md)
{
    static double power[IPR_MAX_FFT];
    int m_size = 1 << md->log2m;
    int end_lag = md->start + md->ncs;
    ipr_pre pre[2] = {
        {0, md->length - md->start, md->ncs, 0, {0, 0}},
        {0, md->length - end_lag, md->ncs, 0, {0, 0}},
    };
    long long first = edge_s256(md, md->start);
    long long end = edge_s256(md, end_lag);
    int last = (int)((((long long)end_lag << md->log2m) + md->length - 1) / md->length) - 1;
    ipr_det_result res;
    char name[96];
    int side;
    int k;

    sprintf(name, "%s tolerance from the mode", md->name);
    expect(name, (1LL << (md->log2m + 9 - md->log2n)) / md->dec, md->tolerance);
    sprintf(name, "%s last bin can reach the tolerance", md->name);
    expect(name, 256LL * last + 128 >= end - md->tolerance, 1);

    /* fixed point, the closest quotients on either side */
    for (side = 0; side < 2; side++) {
        int q = -1;
        int right;
        long long x256;
        for (k = 0; k <= 128; k++) {
            int moves = 256LL * last + ipr_bias_entry(md->length, m_size, k) >= end - md->tolerance;
            if (moves == side && (q < 0 || !side))
                q = k;
            if (moves == side && side)
                break;
        }
        sprintf(name, "%s fixed quotient on side %d", md->name, side);
        expect(name, q >= 0, 1);
        for (right = 1000; right < 10000 && quotient(1000, 10000, right) != q; right++)
            ;
        sprintf(name, "%s fixed profile for quotient %d", md->name, q);
        expect(name, quotient(1000, 10000, right), q);

        for (k = 0; k < m_size; k++)
            power[k] = 100.0;
        power[last - 1] = 1000.0;
        power[last] = 10000.0;
        power[last + 1] = right;
        run_edge(md, pre, 2, power, 1, &res);
        x256 = 256LL * last + ipr_bias_entry(md->length, m_size, q);
        sprintf(name, "%s fixed %s, first window", md->name, side ? "moves" : "stays");
        expect(name, res.det[0], !side);
        sprintf(name, "%s fixed %s, next window", md->name, side ? "moves" : "stays");
        expect(name, res.det[1], side);
        sprintf(name, "%s fixed %s, delay", md->name, side ? "moves" : "stays");
        expect(name, (long long)res.delay[side],
               edge_delay(md, side ? (x256 > end ? x256 - end : 0) : x256 - first));
    }

    /* double precision, one 1/256 bin either side of two samples */
    for (side = 0; side < 2; side++) {
        double scale = (double)(1 << md->log2m) / md->length;
        double two = ldexp(1.0, md->log2m + 9 - md->log2n) / md->dec;
        double x256 = 256.0 * end_lag * scale - two + (side ? 1.0 : -1.0);
        double t = x256 / 256.0 - last;
        double want;

        for (k = 0; k < m_size; k++)
            power[k] = 100.0;
        power[last - 1] = 1.0e6 * edge_gain(-1.0 - t, md->length, m_size);
        power[last] = 1.0e6 * edge_gain(-t, md->length, m_size);
        power[last + 1] = 1.0e6 * edge_gain(1.0 - t, md->length, m_size);
        run_edge(md, pre, 2, power, 0, &res);
        want = side ? 0.0 : (x256 - 256.0 * md->start * scale) * md->dec * ldexp(1.0, md->log2n) * 16.0 /
                                (256.0 * m_size);
        sprintf(name, "%s double %s, first window", md->name, side ? "moves" : "stays");
        expect(name, res.det[0], !side);
        sprintf(name, "%s double %s, next window", md->name, side ? "moves" : "stays");
        expect(name, res.det[1], side);
        sprintf(name, "%s double %s, delay", md->name, side ? "moves" : "stays");
        expect(name, fabs(res.delay[side] - want) < 1e-6, 1);
    }
}

/* the highest bin is the first bin of the second window, the interpolated peak on either side
 * of two samples before its start */
static void test_edge_backward(const edge_mode *md, int start)
{
    static double power[IPR_MAX_FFT];
    int m_size = 1 << md->log2m;
    int end_lag = start + md->ncs;
    ipr_pre pre[2] = {
        {0, md->length - start, md->ncs, 0, {0, 0}},
        {0, md->length - end_lag, md->ncs, 0, {0, 0}},
    };
    double scale = (double)m_size / md->length;
    double two = ldexp(1.0, md->log2m + 9 - md->log2n) / md->dec;
    int first = (int)ceil(end_lag * scale);
    ipr_det_result res;
    char name[96];
    int fixed;
    int side;
    int k;

    for (fixed = 0; fixed < 2; fixed++)
        for (side = 0; side < 2; side++) {
            double margin = fixed ? 4.0 : 1.0;
            double x256 = 256.0 * end_lag * scale - two + (side ? -margin : margin);
            double t = x256 / 256.0 - first;
            double want = (x256 - 256.0 * start * scale) * md->dec * ldexp(1.0, md->log2n) * 16.0 /
                          (256.0 * m_size);
            const char *how = side ? "moves back" : "stays";

            sprintf(name, "%s back %s, highest bin is the first", md->name, how);
            expect(name, t > -0.5 && t < 0.0, 1);
            for (k = 0; k < m_size; k++)
                power[k] = fixed ? 100.0 : 1.0e-3;
            for (k = -1; k <= 1; k++)
                power[first + k] = fixed ? floor(1.0e9 * edge_gain(k - t, md->length, m_size))
                                         : 1.0e6 * edge_gain(k - t, md->length, m_size);
            run_edge(md, pre, 2, power, fixed, &res);
            sprintf(name, "%s %s back %s, first window", md->name, fixed ? "fixed" : "double", how);
            expect(name, res.det[0], side);
            sprintf(name, "%s %s back %s, second window", md->name, fixed ? "fixed" : "double", how);
            expect(name, res.det[1], !side);
            sprintf(name, "%s %s back %s, delay", md->name, fixed ? "fixed" : "double", how);
            if (side)
                expect(name, fabs(res.delay[0] - want) < (fixed ? 4.0 * md->dec * ldexp(1.0, md->log2n) * 16.0 / (256.0 * m_size) : 1e-6), 1);
            else
                expect(name, (long long)floor(res.delay[1] + 0.5), 0);
        }
}

/* C_v = 104 of ten windows of 13 peaks at bin 64.46, whose bin 64 lies in the window of C_v = 117 */
static void test_edge_review(void)
{
    static double power[256];
    ipr_pre pre[10];
    ipr_det_result res;
    char name[64];
    int fixed;
    int k;

    for (k = 0; k < 10; k++) {
        ipr_pre one = {0, 13 * k, 13, 0, {0, 0}};
        pre[k] = one;
    }
    for (k = 0; k < 256; k++)
        power[k] = floor(1.0e9 * edge_gain(k - 35.0 * 256.0 / 139.0, 139, 256)) + 1000.0;
    for (fixed = 0; fixed < 2; fixed++) {
        int hits = 0;
        run_edge(&edge_modes[0], pre, 10, power, fixed, &res);
        for (k = 0; k < 10; k++)
            hits += res.det[k];
        sprintf(name, "C_v 104 %s, one detection", fixed ? "fixed" : "double");
        expect(name, hits, 1);
        sprintf(name, "C_v 104 %s, own shift", fixed ? "fixed" : "double");
        expect(name, res.det[8], 1);
        sprintf(name, "C_v 104 %s, delay", fixed ? "fixed" : "double");
        expect(name, (long long)floor(res.delay[8] + 0.5), 0);
    }
}

/* clean preambles next to lags that no window holds, one root of floor(L/N_cs) preambles */
typedef struct {
    const char *name;
    int format;
    int scs;
    int lcode;
    int length;
    int nncs;
    int ncs[6];
} gap_mode;

static const gap_mode gap_modes[3] = {
    {"30 kHz L=139", IPR_FMT_C0, 3, 0, 139, 5, {8, 19, 23, 27, 34}},
    {"1.25 kHz L=839", IPR_FMT_0, 0, 2, 839, 6, {13, 15, 18, 26, 38, 76}},
    {"5 kHz L=839", IPR_FMT_3, 1, 2, 839, 6, {13, 15, 18, 26, 38, 76}},
};

static void gap_occasion(const gap_mode *md, int ncs, unsigned int *d)
{
    char name[96];

    ipr_desc_build(d, md->format, md->scs, md->lcode, 0, 0, 0x01, 0x35);
    ipr_desc_set_time(d, 100, 5, 0, 0, 0, -1);
    sprintf(name, "gap %s N_cs %d, one root", md->name, ncs);
    expect(name, ipr_desc_set_preambles(d, 92, ncs, md->length / ncs), 1);
}

/* the UE on entry pre at the given delay, reported there within two samples and alone */
static void gap_case(const gap_mode *md, int ncs, int pre, double delay, int seed)
{
    unsigned int d[256];
    unsigned int r[1088];
    char name[160];
    int mode;

    gap_occasion(md, ncs, d);
    ipr_gen_reset(seed);
    ipr_gen_set_noise(10.0 * log10(2.0 * 25.0 / 1073741824.0));
    ipr_gen_add_ue(d, 0, pre, delay, 20.0 * log10(1500.0 / 32768.0), 0.0, 1, 0x01);

    for (mode = 0; mode < 2; mode++) {
        const char *how = mode == IPR_MODE_FIXED ? "fixed" : "double";
        int others = 0;
        int got = 0;
        int p;

        sprintf(name, "gap %s N_cs %d entry %d delay %.2f %s, records", md->name, ncs, pre, delay, how);
        expect(name, ipr_model_run(d, 3, 0x300, 0xa00, mode, r), 1);
        for (p = 0; p < 64; p++)
            if (p != pre)
                others += ipr_rec_preamble(r, p, NULL, NULL);
        sprintf(name, "gap %s N_cs %d entry %d delay %.2f %s, detected", md->name, ncs, pre, delay, how);
        expect(name, ipr_rec_preamble(r, pre, &got, NULL), 1);
        sprintf(name, "gap %s N_cs %d entry %d delay %.2f %s, other entries", md->name, ncs, pre, delay,
                how);
        expect(name, others, 0);
        sprintf(name, "gap %s N_cs %d entry %d delay %.2f %s, reported %.2f within two samples", md->name,
                ncs, pre, delay, how, got / 16.0);
        expect(name, fabs(got / 16.0 - delay) <= 2.0, 1);
    }
}

static void test_gap(const gap_mode *md)
{
    static const double delays[7] = {0.0, 0.5, 1.0, 1.75, 2.5, 3.25, 4.0};
    static const double before_end[7] = {2.5, 3.5, 5.0, 7.0, 10.0, 20.0, 30.0};
    unsigned int d[256];
    int k;
    int j;

    for (k = 0; k < md->nncs; k++) {
        int ncs = md->ncs[k];
        double zone;

        gap_occasion(md, ncs, d);
        zone = (double)ncs * ipr_desc_field(d, "NU") / md->length;

        /* last shift, whose window starts after the gap */
        for (j = 0; j < 7; j++)
            gap_case(md, ncs, md->length / ncs - 1, delays[j], 32 * k + j);

        /* first shift near the end of its zone, which the gap follows */
        for (j = 0; j < 7; j++)
            gap_case(md, ncs, 0, zone - before_end[j], 32 * k + 16 + j);
    }
}

/* N_cs = 69 at L = 139 leaves bin 128 alone between two windows, and a UE between the zones
 * is reported once */
static void test_gap_one_bin(void)
{
    unsigned int d[256];
    unsigned int r[1088];
    char name[96];
    int k;
    int mode;

    for (k = 1; k < 8; k++) {
        double lag = 69.0 + k / 8.0;

        gap_occasion(&gap_modes[0], 69, d);
        ipr_gen_reset(k);
        ipr_gen_set_noise(10.0 * log10(2.0 * 25.0 / 1073741824.0));
        ipr_gen_add_ue(d, 0, 0, lag * 4096.0 / 139.0, 20.0 * log10(1500.0 / 32768.0), 0.0, 1, 0x01);
        for (mode = 0; mode < 2; mode++) {
            int hits = 0;
            int p;
            ipr_model_run(d, 3, 0x300, 0xa00, mode, r);
            for (p = 0; p < 64; p++)
                hits += ipr_rec_preamble(r, p, NULL, NULL);
            sprintf(name, "one-bin gap, lag %.3f %s, detections", lag, mode ? "double" : "fixed");
            expect(name, hits, 1);
        }
    }
}

/* a strong preamble whose skirt reaches the uncovered bin before a window does not take away the
 * weaker preamble that the window holds, 20 dB apart at L = 139, 30 kHz */
static void test_gap_near_far(void)
{
    static const struct {
        int ncs;
        int strong;
        double strong_delay;
        int weak;
        double weak_delay;
    } cases[3] = {
        {46, 0, 1296.6, 1, 0.0},
        {23, 0, 626.2, 5, 338.9},
        {46, 0, 1303.9, 2, 677.8},
    };
    unsigned int d[256];
    unsigned int r[1088];
    char name[96];
    int k;
    int mode;

    for (k = 0; k < 3; k++) {
        gap_occasion(&gap_modes[0], cases[k].ncs, d);
        ipr_gen_reset(1);
        ipr_gen_set_noise(10.0 * log10(2.0 * 25.0 / 1073741824.0));
        ipr_gen_add_ue(d, 0, cases[k].strong, cases[k].strong_delay, 20.0 * log10(4750.0 / 32768.0), 0.0, 1,
                       0x01);
        ipr_gen_add_ue(d, 0, cases[k].weak, cases[k].weak_delay, 20.0 * log10(475.0 / 32768.0), 0.0, 1, 0x01);
        for (mode = 0; mode < 2; mode++) {
            const char *how = mode ? "double" : "fixed";
            int delay = 0;
            int hits = 0;
            int p;
            ipr_model_run(d, 3, 0x300, 0xa00, mode, r);
            for (p = 0; p < 64; p++)
                hits += ipr_rec_preamble(r, p, NULL, NULL);
            sprintf(name, "gap near-far N_cs %d %s, strong entry %d", cases[k].ncs, how, cases[k].strong);
            expect(name, ipr_rec_preamble(r, cases[k].strong, &delay, NULL), 1);
            sprintf(name, "gap near-far N_cs %d %s, strong delay %.2f within two samples", cases[k].ncs, how,
                    delay / 16.0);
            expect(name, fabs(delay / 16.0 - cases[k].strong_delay) <= 2.0, 1);
            sprintf(name, "gap near-far N_cs %d %s, weak entry %d", cases[k].ncs, how, cases[k].weak);
            expect(name, ipr_rec_preamble(r, cases[k].weak, NULL, NULL), 1);
            sprintf(name, "gap near-far N_cs %d %s, detections", cases[k].ncs, how);
            expect(name, hits, 2);
        }
    }
}

/* a plateau on the uncovered bin before a window and the window's first bin peaks on the
 * uncovered bin, L = 139 with four preambles of N_cs = 34 */
static void test_gap_plateau(void)
{
    static double power[256];
    ipr_pre pre[4];
    ipr_det_result res;
    long long t256;
    char name[64];
    int fixed;
    int k;

    for (k = 0; k < 4; k++) {
        ipr_pre one = {0, 34 * k, 34, 0, {0, 0}};
        pre[k] = one;
    }
    flat(power);
    power[67] = 3000.0;
    power[68] = 10000.0;
    power[69] = 10000.0;
    power[70] = 3000.0;
    expect("plateau, lag of bin 68", (68 * 139) >> 8, 36);
    expect("plateau, lag of bin 69", (69 * 139) >> 8, 37);
    t256 = 256 * 68 + ipr_bias_entry(139, 256, quotient(3000, 10000, 10000)) - s256_139(37);
    for (fixed = 0; fixed < 2; fixed++) {
        int hits = 0;
        run_edge(&edge_modes[0], pre, 4, power, fixed, &res);
        for (k = 0; k < 4; k++)
            hits += res.det[k];
        sprintf(name, "plateau %s, C_v 102 detected", fixed ? "fixed" : "double");
        expect(name, res.det[3], 1);
        sprintf(name, "plateau %s, detections", fixed ? "fixed" : "double");
        expect(name, hits, 1);
        if (fixed)
            expect("plateau fixed, delay", (long long)res.delay[3], delay_139(t256));
    }
}

/* ideal paths of the given powers at fractional bins over a floor of 1000 */
static void two_paths(const edge_mode *md, double *power, double first, double first_bin, double second,
                      double second_bin)
{
    int m_size = 1 << md->log2m;
    int k;

    for (k = 0; k < m_size; k++)
        power[k] = floor(first * edge_gain(k - first_bin, md->length, m_size) +
                         second * edge_gain(k - second_bin, md->length, m_size)) +
                   1000.0;
}

/* C_v 0 and N_cs = L/2 leave one bin between the zones, which only the window with the nearer
 * edge keeps even when the other window does not take it */
static void test_gap_one_side(void)
{
    const edge_mode *md = &edge_modes[0];
    ipr_pre pre[2] = {
        {0, 0, 69, 0, {0, 0}},
        {0, 69, 69, 0, {0, 0}},
    };
    static double power[256];
    ipr_det_result res;
    char name[96];
    int fixed;

    expect("one side, end bin of C_v 0", ((128 * 139) >> 8) == 69 && ((127 * 139) >> 8) == 68, 1);
    expect("one side, first bin of C_v 69", ((129 * 139) >> 8) == 70, 1);

    /* the window after the gap takes it, but its edge is the further one */
    two_paths(md, power, 3.0e9, 55.0, 1.0e9, 127.8);
    for (fixed = 0; fixed < 2; fixed++) {
        run_edge(md, pre, 2, power, fixed, &res);
        sprintf(name, "one side 55 and 127.8 %s, C_v 0", fixed ? "fixed" : "double");
        expect(name, res.det[0], 1);
        sprintf(name, "one side 55 and 127.8 %s, C_v 69 not on the gap", fixed ? "fixed" : "double");
        expect(name, res.det[1], 0);
    }

    /* the window before the gap takes it, but its edge is the further one */
    two_paths(md, power, 3.0e9, 200.0, 1.0e9, 128.3);
    for (fixed = 0; fixed < 2; fixed++) {
        run_edge(md, pre, 2, power, fixed, &res);
        sprintf(name, "one side 200 and 128.3 %s, C_v 0 not on the gap", fixed ? "fixed" : "double");
        expect(name, res.det[0], 0);
        sprintf(name, "one side 200 and 128.3 %s, C_v 69", fixed ? "fixed" : "double");
        expect(name, res.det[1], 1);
        sprintf(name, "one side 200 and 128.3 %s, bin of C_v 69", fixed ? "fixed" : "double");
        expect(name, res.bin[1], 200);
    }
}

/* a path exactly on the gap bin, midway between the zones, goes to the window after the gap */
static void test_gap_tie(const edge_mode *md, int ncs)
{
    int m_size = 1 << md->log2m;
    int gap = (int)((((long long)ncs << md->log2m) + md->length - 1) / md->length);
    ipr_pre pre[2] = {
        {0, 0, ncs, 0, {0, 0}},
        {0, ncs, ncs, 0, {0, 0}},
    };
    static double power[IPR_MAX_FFT];
    ipr_det_result res;
    long long d;
    long long g;
    char name[96];
    int fixed;

    sprintf(name, "tie %s, bin %d is the end bin", md->name, gap);
    expect(name, ((long long)gap * md->length) >> md->log2m, ncs);
    sprintf(name, "tie %s, bin %d is before the first bin", md->name, gap);
    expect(name, ((long long)(gap + 1) * md->length) >> md->log2m, ncs + 1);
    d = 256LL * gap - edge_s256(md, ncs);
    g = edge_s256(md, ncs + 1) - edge_s256(md, ncs);
    sprintf(name, "tie %s, 2d = G in fixed point", md->name);
    expect(name, 2 * d, g);
    sprintf(name, "tie %s, bin %d is midway between lags %d and %d", md->name, gap, ncs, ncs + 1);
    expect(name, 2LL * gap * md->length, (2LL * ncs + 1) * m_size);

    two_paths(md, power, 1.0e9, gap, 0.0, 0.0);
    sprintf(name, "tie %s, equal neighbours", md->name);
    expect(name, power[gap - 1] == power[gap + 1], 1);

    for (fixed = 0; fixed < 2; fixed++) {
        const char *how = fixed ? "fixed" : "double";
        run_edge(md, pre, 2, power, fixed, &res);
        sprintf(name, "tie %s %s, C_v 0", md->name, how);
        expect(name, res.det[0], 0);
        sprintf(name, "tie %s %s, C_v %d", md->name, how, ncs);
        expect(name, res.det[1], 1);
        sprintf(name, "tie %s %s, delay", md->name, how);
        expect(name, (long long)floor(res.delay[1] + 0.5), 0);
    }
}

/* repeated roots in the root table */
static void test_roots(void)
{
    unsigned int d[256];
    int u0;
    int repeats = 0;

    memset(d, 0, sizeof(d));
    ipr_desc_build(d, 4, 3, 0, 0, 0, 1, 0x77);
    ipr_desc_set_root(d, 0, 5);
    ipr_desc_set_root(d, 1, 7);
    ipr_desc_set_root(d, 2, 5);
    ipr_desc_set_root(d, 3, 5);
    set_counts(d, 3, 3);
    expect("root repeated in slot 2", ipr_desc_roots_distinct(d), 0);
    ipr_desc_set_root(d, 2, 9);
    expect("roots 5, 7, 9 with 5 again above NROOT", ipr_desc_roots_distinct(d), 1);
    set_counts(d, 0, 3);
    expect("NROOT 0", ipr_desc_roots_distinct(d), 0);
    set_counts(d, 65, 3);
    expect("NROOT 65", ipr_desc_roots_distinct(d), 0);

    /* four roots u0, 139 - u0, u0 + 1, 138 - u0 wrapped into 1 to 138 repeat
     * one only for u0 = 69 and u0 = 138 */
    for (u0 = 1; u0 < 139; u0++) {
        int distinct;
        expect("roots of u0", ipr_desc_set_preambles(d, u0, 34, 16), 4);
        distinct = ipr_desc_roots_distinct(d);
        if (!distinct)
            repeats++;
        if (u0 == 69 || u0 == 138)
            expect("repeated root at u0 69 and 138", distinct, 0);
        else if (!distinct)
            expect("repeated root at another u0", u0, 0);
    }
    expect("u0 with a repeated root", repeats, 2);
}

int main(void)
{
    int k;

    test_prefix();
    test_roots();
    test_bound();
    test_schedule();
    test_reasons();
    test_overlap();
    test_detector_tail();
    test_jump_order();
    test_idle();
    test_late_frames();
    test_records();
    test_detector();
    for (k = 0; k < 3; k++)
        test_edge_tolerance(&edge_modes[k]);
    test_edge_backward(&edge_modes[0], 7);
    test_edge_backward(&edge_modes[1], 7);
    test_edge_backward(&edge_modes[2], 5);
    test_edge_review();
    for (k = 0; k < 3; k++)
        test_gap(&gap_modes[k]);
    test_gap_one_bin();
    test_gap_near_far();
    test_gap_plateau();
    test_gap_one_side();
    test_gap_tie(&edge_modes[0], 69);
    test_gap_tie(&edge_modes[2], 419);
    test_receiver();
    printf("test_model: %d passed, %d failed\n", passed, failed);
    return failed != 0 || passed == 0;
}
