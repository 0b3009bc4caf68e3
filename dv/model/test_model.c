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

static void short_desc(unsigned int *d, int format, int scs, int lcode, int wide, int fdm_log2,
                       int smask, int nroot)
{
    ipr_desc_build(d, format, scs, lcode, wide, fdm_log2, smask, 0x55);
    ipr_desc_set_time(d, 10, 1, 0, 0, 0, -1);
    ipr_desc_set_preambles(d, 1, 0, nroot);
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
    unsigned int d[256];
    int seq;
    int last;
    int arm;
    int bound;
    int rc;

    ipr_model_reset();
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 3, 0xff, 4);
    expect("short bound", ipr_model_bound(d), 24212);
    rc = ipr_model_admit(d, 0, 9, 0, 1, &seq, &last, &arm, &bound);
    expect("short accept", rc, IPR_ACCEPT);
    expect("short admit bound", bound, 24212);

    ipr_model_reset();
    ipr_desc_build(d, IPR_FMT_0, 0, 2, 0, 0, 0xff, 0);
    ipr_desc_set_time(d, 10, 1, 0, 0, 0, -1);
    ipr_desc_set_preambles(d, 1, 0, 8);
    expect("long bound", ipr_model_bound(d), 30404);

    ipr_model_reset();
    short_desc(d, IPR_FMT_A1, 3, 1, 0, 2, 0xff, 4);
    expect("571 dec2 bound", ipr_model_bound(d), 40276);
    expect("571 dec2 budget", ipr_model_admit(d, 0, 9, 0, 1, &seq, &last, &arm, &bound), IPR_REASON_BUDGET);
    short_desc(d, IPR_FMT_A1, 3, 1, 1, 2, 0xff, 4);
    ipr_model_reset();
    expect("571 dec1 bound", ipr_model_bound(d), 41300);
    short_desc(d, IPR_FMT_A1, 2, 3, 0, 2, 0xff, 4);
    expect("1151 dec2 bound", ipr_model_bound(d), 74580);
    short_desc(d, IPR_FMT_A1, 2, 3, 1, 2, 0xff, 4);
    expect("1151 dec1 bound", ipr_model_bound(d), 76628);
}

/* schedule across occasions */
static void test_schedule(void)
{
    unsigned int d[256];
    unsigned int e[256];
    int seq;
    int last;
    int arm;
    int bound;

    ipr_model_reset();
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 3, 0xff, 4);
    expect("first accept", ipr_model_admit(d, 0, 9, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);

    /* a heavy occasion right behind another waits for the correlator */
    ipr_model_reset();
    ipr_model_set_active(0, 0xfffff, 73728, 4096);
    short_desc(e, IPR_FMT_A1, 2, 3, 0, 1, 0xff, 16);
    expect("heavy first", ipr_model_admit(e, 0, 9, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);
    expect("heavy first bound", bound, 140532);
    ipr_desc_set_time(e, 10, 1, 0, 2, 0, -1);
    expect("heavy second", ipr_model_admit(e, 1, 9, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);
    expect("heavy second bound", bound, 202484);

    /* relabelled count: the second occasion keeps its place in the schedule */
    ipr_model_reset();
    ipr_model_set_active(0, 0xfffff, 73728, 4096);
    ipr_desc_set_time(e, 10, 1, 0, 0, 0, -1);
    expect("relabel first", ipr_model_admit(e, 0, 9, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);
    ipr_model_time_jump();
    ipr_model_relabel(ipr_time(10, 0), ipr_time(15, 0));
    ipr_desc_set_time(e, 15, 1, 0, 2, 0, -1);
    expect("relabel second", ipr_model_admit(e, 1, 14, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);
    expect("relabel second bound", bound, 202484);
    ipr_model_set_active(0, 24576, 73728, 4096);

    /* rejected descriptors hold back the next records */
    ipr_model_reset();
    short_desc(d, IPR_FMT_A1, 3, 0, 0, 3, 0xff, 4);
    memcpy(e, d, sizeof(e));
    e[0] &= ~(0xffu << 16);
    expect("empty mask invalid", ipr_model_admit(e, 0, 9, 0, 1, &seq, &last, &arm, &bound), IPR_REASON_INVALID);
    expect("after reject", ipr_model_admit(d, 1, 9, 0, 1, &seq, &last, &arm, &bound), IPR_ACCEPT);
    expect("after reject bound", bound, 24212);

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
        {
            static const int lengths[4] = {139, 571, 839, 1151};
            ipr_desc_set_bin(d, 0, -lengths[modes[k][2]] - 10);
        }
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

    /* peak within half a bin of the end moves to the next window */
    flat(power);
    power[127] = 4000.0;
    power[128] = 10000.0;
    power[129] = 9900.0;
    run_profile(pre, 3, power, &res);
    t256 = 256 * 128 + ipr_bias_entry(139, 256, quotient(4000, 10000, 9900)) - s256_139(50);
    expect("end peak close to the end", t256 + 128 >= s256_139(70) - s256_139(50), 1);
    expect("end peak leaves its window", res.det[1], 0);
    expect("end peak taken by the next window", res.det[2], 1);
    expect("end peak delay clipped to zero", (long long)res.delay[2], 0);

    /* without a window at lag 70 the peak stays */
    run_profile(pre, 2, power, &res);
    expect("end peak stays", res.det[1], 1);
    expect("end peak stays delay", (long long)res.delay[1], delay_139(t256));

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

int main(void)
{
    test_prefix();
    test_bound();
    test_schedule();
    test_reasons();
    test_records();
    test_detector();
    test_receiver();
    printf("test_model: %d passed, %d failed\n", passed, failed);
    return failed != 0 || passed == 0;
}
