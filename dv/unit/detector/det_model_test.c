#include <complex.h>
#include <math.h>
#include <stdio.h>
#include <string.h>

#include "det_ref.h"

typedef struct {
    double shift; /* cyclic shift plus delay, sequence samples */
    double power;
} source_t;

static uint32_t rng_state = 12345u;

static double uniform(void)
{
    rng_state = rng_state * 1664525u + 1013904223u;
    return ((rng_state >> 8) + 0.5) / 16777216.0;
}

/* profile of ideal correlation peaks, lag (d - C_v) mod L, plus exponential noise */
static uint64_t build_profile(uint32_t *bins, int len, int m, const source_t *src, int nsrc,
                              double noise_mean)
{
    int size = 1 << m;
    uint64_t sum = 0;
    for (int b = 0; b < size; b++) {
        double complex z = 0;
        for (int i = 0; i < nsrc; i++) {
            double lag = fmod(-src[i].shift + 4.0 * len, (double)len);
            double x = b - lag * size / len;
            double complex d;
            if (fabs(remainder(x, (double)size)) < 1e-12)
                d = 1.0;
            else
                d = cexp(I * M_PI * (len - 1) * x / size) * sin(M_PI * x * len / size) /
                    (len * sin(M_PI * x / size));
            z += sqrt(src[i].power) * d;
        }
        double p = creal(z) * creal(z) + cimag(z) * cimag(z);
        if (noise_mean > 0)
            p += -noise_mean * log(uniform());
        if (p > 4294967295.0)
            p = 4294967295.0;
        bins[b] = (uint32_t)p;
        sum += bins[b];
    }
    return sum;
}

static det_cfg_t cfg139(void)
{
    det_cfg_t cfg = {139, 8, 11, 2, 0x300, 0xa00};
    return cfg;
}

static int count_detections(const det_res_t *res, int n)
{
    int total = 0;
    for (int i = 0; i < n; i++)
        total += res[i].detect;
    return total;
}

static int failures;
static int checks;

static void expect(int condition, const char *what)
{
    checks++;
    if (!condition) {
        failures++;
        printf("model check failed: %s\n", what);
    }
}

/* one sample at the sequence rate in 1/16 input samples */
static double seq_unit(const det_cfg_t *cfg)
{
    return 16.0 * (double)(cfg->dec << cfg->fft_log2) / cfg->len;
}

static void clean_every_shift(void)
{
    det_cfg_t cfg = cfg139();
    uint32_t bins[DET_MAX_BINS];
    det_pre_t pre[10];
    det_res_t res[10];
    char text[160];
    for (int v = 0; v < 10; v++) {
        pre[v].cv = 13 * v;
        pre[v].ncs = 13;
        pre[v].nalias = 0;
    }
    for (int v = 0; v < 10; v++) {
        source_t src = {13.0 * v, 1.0e9};
        uint64_t sum = build_profile(bins, 139, 8, &src, 1, 0.0);
        det_ref_profile(&cfg, bins, sum, pre, 10, res);
        snprintf(text, sizeof text, "clean C_v=%d: one detection at its own preamble, delay %u", 13 * v,
                 res[v].delay);
        expect(count_detections(res, 10) == 1 && res[v].detect && res[v].delay <= 16, text);
    }
}

static void straddle(void)
{
    det_cfg_t cfg = cfg139();
    uint32_t bins[DET_MAX_BINS];
    det_pre_t pre[10];
    det_res_t res[10];
    char text[160];
    for (int v = 0; v < 10; v++) {
        pre[v].cv = 13 * v;
        pre[v].ncs = 13;
        pre[v].nalias = 0;
    }
    /* C_v = 26 delayed by 12.3 samples, its peak bins lie in two windows */
    source_t src = {26.0 - 12.3, 1.0e9};
    uint64_t sum = build_profile(bins, 139, 8, &src, 1, 1.0e5);
    det_ref_profile(&cfg, bins, sum, pre, 10, res);
    double expected = 12.3 * seq_unit(&cfg);
    snprintf(text, sizeof text, "straddle: one detection at C_v=26, delay %u expected %.0f",
             res[2].delay, expected);
    expect(count_detections(res, 10) == 1 && res[2].detect &&
               fabs(res[2].delay - expected) < 0.1 * seq_unit(&cfg) * 4, text);
}

static void whole_profile(void)
{
    det_cfg_t cfg = cfg139();
    uint32_t bins[DET_MAX_BINS];
    det_pre_t pre = {0, 0, 0, {0, 0}};
    det_res_t res;
    char text[160];
    source_t src = {-50.0, 1.0e9};
    uint64_t sum = build_profile(bins, 139, 8, &src, 1, 1.0e5);
    det_ref_profile(&cfg, bins, sum, &pre, 1, &res);
    double expected = 50.0 * seq_unit(&cfg);
    snprintf(text, sizeof text, "N_cs=0: detection with delay %u expected %.0f", res.delay, expected);
    expect(res.detect && fabs(res.delay - expected) < seq_unit(&cfg) * 0.5, text);
}

static void two_users(void)
{
    det_cfg_t cfg = cfg139();
    uint32_t bins[DET_MAX_BINS];
    det_pre_t pre[10];
    det_res_t res[10];
    for (int v = 0; v < 10; v++) {
        pre[v].cv = 13 * v;
        pre[v].ncs = 13;
        pre[v].nalias = 0;
    }
    source_t src[2] = {{13.0 - 3.0, 1.0e9}, {78.0 - 5.0, 1.0e7}};
    uint64_t sum = build_profile(bins, 139, 8, src, 2, 1.0e4);
    det_ref_profile(&cfg, bins, sum, pre, 10, res);
    expect(count_detections(res, 10) == 2 && res[1].detect && res[6].detect,
           "two preambles 20 dB apart both detected");
}

static void alias_window(void)
{
    det_cfg_t cfg = cfg139();
    uint32_t bins[DET_MAX_BINS];
    det_pre_t pre[2] = {{0, 13, 1, {40, 0}}, {13, 13, 0, {0, 0}}};
    det_res_t res[2];
    char text[160];
    source_t src = {40.0 - 4.0, 1.0e9};
    uint64_t sum = build_profile(bins, 139, 8, &src, 1, 1.0e5);
    det_ref_profile(&cfg, bins, sum, pre, 2, res);
    double expected = 4.0 * seq_unit(&cfg);
    snprintf(text, sizeof text, "alias: detection of preamble 0, delay %u expected %.0f", res[0].delay,
             expected);
    expect(res[0].detect && !res[1].detect && fabs(res[0].delay - expected) < seq_unit(&cfg) * 0.5,
           text);
}

static void noise_only(void)
{
    det_cfg_t cfg = cfg139();
    uint32_t bins[DET_MAX_BINS];
    det_pre_t pre[10];
    det_res_t res[10];
    int total = 0;
    for (int v = 0; v < 10; v++) {
        pre[v].cv = 13 * v;
        pre[v].ncs = 13;
        pre[v].nalias = 0;
    }
    for (int n = 0; n < 20; n++) {
        uint64_t sum = build_profile(bins, 139, 8, NULL, 0, 1.0e6);
        det_ref_profile(&cfg, bins, sum, pre, 10, res);
        total += count_detections(res, 10);
    }
    char text[160];
    snprintf(text, sizeof text, "noise only: %d false detections in 200 windows", total);
    expect(total <= 2, text);
}

static void long_lengths(void)
{
    static const int lens[3] = {571, 839, 1151};
    static const int logm[3] = {10, 10, 11};
    static const int fftl[3] = {11, 11, 12};
    static const int decs[3] = {2, 12, 2};
    uint32_t bins[DET_MAX_BINS];
    det_res_t res[8];
    det_pre_t pre[8];
    char text[160];
    for (int n = 0; n < 3; n++) {
        det_cfg_t cfg = {lens[n], logm[n], fftl[n], decs[n], 0x300, 0xa00};
        int ncs = lens[n] / 8;
        for (int v = 0; v < 8; v++) {
            pre[v].cv = ncs * v;
            pre[v].ncs = ncs;
            pre[v].nalias = 0;
        }
        for (int v = 0; v < 8; v++) {
            source_t src = {(double)ncs * v - 7.25, 1.0e9};
            uint64_t sum = build_profile(bins, lens[n], logm[n], &src, 1, 1.0e5);
            det_ref_profile(&cfg, bins, sum, pre, 8, res);
            double expected = 7.25 * seq_unit(&cfg);
            snprintf(text, sizeof text, "L=%d C_v=%d: delay %u expected %.0f", lens[n], ncs * v,
                     res[v].delay, expected);
            expect(count_detections(res, 8) == 1 && res[v].detect &&
                       fabs(res[v].delay - expected) < seq_unit(&cfg) * 0.25,
                   text);
        }
    }
}

/* format 0 at 1.25 kHz: one bin is 96 samples at 122.88 Msps, the target is 2 samples */
static void fine_delay(void)
{
    det_cfg_t cfg = {839, 10, 13, 12, 0x300, 0xa00};
    uint32_t bins[DET_MAX_BINS];
    det_res_t res[7];
    det_pre_t pre[7];
    char text[160];
    double worst = 0.0;
    int scored = 0;
    for (int v = 0; v < 7; v++) {
        pre[v].cv = 119 * v;
        pre[v].ncs = 119;
        pre[v].nalias = 0;
    }
    for (int n = 0; n < 64; n++) {
        int v = n % 7;
        double samples = 0.75 * n;
        double shift = samples * cfg.len / (double)(cfg.dec << cfg.fft_log2);
        source_t src = {119.0 * v - shift, 1.0e9};
        uint64_t sum = build_profile(bins, cfg.len, cfg.log2m, &src, 1, 1.0e5);
        det_ref_profile(&cfg, bins, sum, pre, 7, res);
        double error = fabs(res[v].delay / 16.0 - samples);
        snprintf(text, sizeof text, "L=839 C_v=%d delay %.2f samples: detected %d, measured %.2f",
                 119 * v, samples, res[v].detect, res[v].delay / 16.0);
        expect(res[v].detect && count_detections(res, 7) == 1 && error <= 2.0, text);
        if (res[v].detect && error > worst)
            worst = error;
        scored++;
    }
    printf("fine delay: %d profiles, largest error %.3f samples\n", scored, worst);
}

static void fo_exponent(void)
{
    det_fo_t fo;
    det_fo_start(&fo);
    det_fo_add(&fo, 1000, 2);
    det_fo_add(&fo, 1000, 4);
    det_fo_add(&fo, 4000, 3);
    /* (1000 >> 2) + 1000 = 1250, then + (4000 >> 1) = 3250, over 3 */
    expect(fo.exp == 4 && det_fo_noise(&fo) == 1083, "frequency occasion noise and exponent");
    expect(det_fo_power(0x80000000u, 1, 4) == 0x10000000u && det_fo_power(5, -30, 4) == 0,
           "power alignment to the occasion exponent");
}

static void selection_rules(void)
{
    /* equal record powers go to the lower preamble, a non-candidate is skipped, and the
       slots beyond the candidates stay empty */
    int candidate[5] = {1, 0, 1, 1, 1};
    uint32_t power[5] = {500, 900, 700, 500, 700};
    int slot[4];
    int filled = det_select(4, 5, candidate, power, slot);
    expect(filled == 4 && slot[0] == 2 && slot[1] == 4 && slot[2] == 0 && slot[3] == 3,
           "selection order and ties");
    filled = det_select(3, 2, candidate, power, slot);
    expect(filled == 1 && slot[0] == 0 && slot[1] == -1 && slot[2] == -1, "empty slots");

    /* T_gamma = (gamma noise) >> 8, compared with >= */
    det_res_t found = {1, 0, 0};
    det_peak_t peak = {1, 3000, 0, 0};
    expect(det_gamma_level(0x000c00, 250) == 3000, "gamma level");
    expect(det_candidate(&found, &peak, 0x000c00, 250) && !det_candidate(&found, &peak, 0x000c02, 250),
           "candidate at the gamma level");
    peak.main = 0;
    expect(!det_candidate(&found, &peak, 0x000100, 250), "no candidate from an alias window");

    /* cancelled power at the second search's exponent */
    expect(det_canc_power(0x40000000u, 3, 2) == 0x80000000u &&
               det_canc_power(0x40000000u, 4, 2) == 0xffffffffu &&
               det_canc_power(1, 40, 2) == 0xffffffffu && det_canc_power(0, 40, 2) == 0 &&
               det_canc_power(0x80000000u, -29, 2) == 1 && det_canc_power(0xffffffffu, -30, 2) == 0,
           "cancelled power alignment");

    /* positions modulo the profile */
    expect(det_pos(-3, 8) == 65533 && det_pos(256 * 256 + 7, 8) == 7 && det_pos(1000, 11) == 1000,
           "position modulo 2^(m + 8)");
}

static void skirt(void)
{
    det_cfg_t cfg = cfg139();
    uint32_t bins[DET_MAX_BINS];
    det_pre_t pre[10];
    det_res_t res[10];
    for (int v = 0; v < 10; v++) {
        pre[v].cv = 13 * v;
        pre[v].ncs = 13;
        pre[v].nalias = 0;
    }
    /* a residual peak next to a cancelled one is removed, a distant one is kept */
    source_t src[2] = {{26.0 - 4.0, 1.0e7}, {78.0 - 4.0, 1.0e7}};
    uint64_t sum = build_profile(bins, 139, 8, src, 2, 1.0e3);
    det_ref_profile(&cfg, bins, sum, pre, 10, res);
    expect(res[2].detect && res[6].detect, "two residual peaks without cancelled peaks");
    int lag = 139 - 26 + 4;
    det_canc_t canc = {(lag * 256 + 69) / 139, 1000000000u, 0};
    det_ref_search(&cfg, bins, sum, pre, 10, res, NULL, &canc, 1, 2);
    expect(!res[2].detect && res[6].detect, "main lobe of a cancelled peak");
    canc.bin = (canc.bin + 20) & 255;
    canc.power = 100u;
    det_ref_search(&cfg, bins, sum, pre, 10, res, NULL, &canc, 1, 2);
    expect(res[2].detect && res[6].detect, "weak cancelled peak away from the residual peak");
}

int det_model_selftest(void)
{
    failures = 0;
    checks = 0;
    clean_every_shift();
    straddle();
    whole_profile();
    two_users();
    alias_window();
    noise_only();
    long_lengths();
    fine_delay();
    fo_exponent();
    selection_rules();
    skirt();
    printf("model self-test: %d checks, %d failed\n", checks, failures);
    return checks > 0 ? failures : -1;
}
