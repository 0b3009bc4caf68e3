#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ipr_detect.h"

extern ipr_det_result ipr_last_double[IPR_MAX_FO][64];
extern ipr_det_result ipr_last_fixed[IPR_MAX_FO][64];

#define OCCASIONS_PER_MODE 12
#define MAX_UE 3
#define NOISE_DBFS (-30.0)
#define DELAY_TARGET 2.0
#define AGREE_TARGET 0.99
#define MAX_SCORED (OCCASIONS_PER_MODE * MAX_UE)

typedef struct {
    const char *name;
    int format_lo;
    int format_hi;
    int scs;
    int lcode;
    int wide;
    int ncs;
} mode_case;

static const mode_case cases[] = {
    {"0-2 1.25k L839", IPR_FMT_0, IPR_FMT_2, 0, 2, 0, 26},
    {"3 5k L839 dec12", IPR_FMT_3, IPR_FMT_3, 1, 2, 0, 26},
    {"3 5k L839 dec3", IPR_FMT_3, IPR_FMT_3, 1, 2, 1, 26},
    {"short 15k L139", IPR_FMT_A1, IPR_FMT_C2, 2, 0, 0, 13},
    {"short 15k L1151 dec2", IPR_FMT_A1, IPR_FMT_C2, 2, 3, 0, 26},
    {"short 15k L1151 dec1", IPR_FMT_A1, IPR_FMT_C2, 2, 3, 1, 26},
    {"short 30k L139", IPR_FMT_A1, IPR_FMT_C2, 3, 0, 0, 13},
    {"short 30k L571 dec2", IPR_FMT_A1, IPR_FMT_C2, 3, 1, 0, 26},
    {"short 30k L571 dec1", IPR_FMT_A1, IPR_FMT_C2, 3, 1, 1, 26},
};

#define CASES ((int)(sizeof(cases) / sizeof(cases[0])))

static unsigned long long rng_state = 0x1234567ull;

static double uniform(void)
{
    unsigned long long x;

    rng_state += 0x9e3779b97f4a7c15ull;
    x = rng_state;
    x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
    x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
    x ^= x >> 31;
    return (double)(x >> 11) / 9007199254740992.0;
}

static int pick(int lo, int hi)
{
    return lo + (int)(uniform() * (hi - lo + 1));
}

typedef struct {
    int decisions;
    int agree;
    int peaks[2];
    double max_err[2];
    double sum_sq[2];
    int over[2];
    double errors[2][MAX_SCORED];
} stats_t;

static int by_size(const void *a, const void *b)
{
    double x = *(const double *)a;
    double y = *(const double *)b;

    return (x > y) - (x < y);
}

static double median(const stats_t *st, int mode)
{
    double sorted[MAX_SCORED];
    int n = st->peaks[mode];

    if (n == 0)
        return 0.0;
    memcpy(sorted, st->errors[mode], sizeof(double) * (size_t)n);
    qsort(sorted, (size_t)n, sizeof(double), by_size);
    return n % 2 ? sorted[n / 2] : 0.5 * (sorted[n / 2 - 1] + sorted[n / 2]);
}

/* delay of a clean strong peak against the injected one */
static void score_delay(stats_t *st, int mode, const ipr_det_result *res, int beta, int preamble,
                        double injected)
{
    double threshold = beta / 256.0 * res->noise;
    double err;

    if (!res->det[preamble] || res->power[preamble] < 4.0 * threshold)
        return;
    err = res->delay[preamble] / 16.0 - injected;
    st->errors[mode][st->peaks[mode]] = fabs(err);
    st->peaks[mode]++;
    st->sum_sq[mode] += err * err;
    if (fabs(err) > st->max_err[mode])
        st->max_err[mode] = fabs(err);
    if (fabs(err) > DELAY_TARGET)
        st->over[mode]++;
}

int main(void)
{
    static unsigned desc[256];
    static unsigned recs[2][IPR_RECS_WORDS];
    stats_t stats[CASES];
    int alpha = 0x300;
    int beta = 0xa00;
    int failed = 0;
    int total_decisions = 0;
    int total_agree = 0;
    int c;

    memset(stats, 0, sizeof(stats));
    ipr_model_reset();

    for (c = 0; c < CASES; c++) {
        const mode_case *mc = &cases[c];
        stats_t *st = &stats[c];
        int occ;

        for (occ = 0; occ < OCCASIONS_PER_MODE; occ++) {
            int format = pick(mc->format_lo, mc->format_hi);
            int fdm_log2 = pick(0, 1);
            int length;
            int nu;
            double scs_hz;
            double band;
            double window;
            int nue = pick(1, MAX_UE);
            int used[64];
            int pre_of[MAX_UE];
            int fo_of[MAX_UE];
            double delay_of[MAX_UE];
            int single[MAX_UE];
            int f;
            int u;
            int p;
            int rc;

            if (ipr_desc_build(desc, format, mc->scs, mc->lcode, mc->wide, fdm_log2, 0x0f, occ) != 0) {
                printf("FAIL build %s format %d\n", mc->name, format);
                failed = 1;
                continue;
            }
            ipr_desc_set_time(desc, pick(0, 1023), pick(0, 9), 0, 0, 0, -1);
            ipr_desc_set_nco(desc, (int)((uniform() - 0.5) * 0.3 * 4294967296.0));
            length = ipr_desc_field(desc, "LCODE") == 0 ? 139 : (ipr_desc_field(desc, "LCODE") == 1 ? 571 : (ipr_desc_field(desc, "LCODE") == 2 ? 839 : 1151));
            nu = ipr_desc_field(desc, "NU");
            scs_hz = 122.88e6 / nu;
            for (f = 0; f < (1 << fdm_log2); f++)
                ipr_desc_set_bin(desc, f, -length + f * length);
            ipr_desc_set_preambles(desc, pick(1, length - 1), mc->ncs, 64);

            ipr_gen_reset(1000 * c + occ);
            ipr_gen_set_noise(NOISE_DBFS);
            band = 10.0 * log10(length * scs_hz / 122.88e6);
            window = (double)mc->ncs * nu / length;
            memset(used, 0, sizeof(used));
            for (u = 0; u < nue; u++) {
                double snr = -18.0 + 26.0 * uniform();
                int npaths = uniform() < 0.3 ? pick(2, 3) : 1;
                int id;
                do
                    p = pick(0, 63);
                while (used[p]);
                used[p] = 1;
                pre_of[u] = p;
                fo_of[u] = pick(0, (1 << fdm_log2) - 1);
                delay_of[u] = uniform() * 0.6 * window;
                single[u] = npaths == 1;
                id = ipr_gen_add_ue(desc, fo_of[u], p, delay_of[u], NOISE_DBFS + snr + band,
                                    (uniform() - 0.5) * 0.04 * scs_hz, npaths, 0x0f);
                if (id < 0) {
                    printf("FAIL add ue %s: %d\n", mc->name, id);
                    failed = 1;
                }
            }

            rc = ipr_model_run(desc, occ, alpha, beta, IPR_MODE_FIXED, recs[0]);
            if (rc == (1 << fdm_log2)) {
                static ipr_det_result fixed_copy[IPR_MAX_FO][64];
                memcpy(fixed_copy, ipr_last_fixed, sizeof(fixed_copy));
                rc = ipr_model_run(desc, occ, alpha, beta, IPR_MODE_DOUBLE, recs[1]);
                for (f = 0; rc > 0 && f < rc; f++)
                    for (p = 0; p < 64; p++) {
                        int a = ipr_rec_preamble(&recs[0][f * IPR_REC_WORDS], p, NULL, NULL);
                        int b = ipr_rec_preamble(&recs[1][f * IPR_REC_WORDS], p, NULL, NULL);
                        st->decisions++;
                        st->agree += a == b;
                    }
                for (u = 0; u < nue; u++) {
                    int slot;
                    if (!single[u])
                        continue;
                    slot = (int)((desc[48 + 2 * pre_of[u]]) & 0x3f);
                    score_delay(st, 0, &fixed_copy[fo_of[u]][slot], beta, pre_of[u], delay_of[u]);
                    score_delay(st, 1, &ipr_last_double[fo_of[u]][slot], beta, pre_of[u], delay_of[u]);
                }
            }
            if (rc != (1 << fdm_log2)) {
                printf("FAIL run %s occasion %d: %d\n", mc->name, occ, rc);
                failed = 1;
            }
        }
        total_decisions += st->decisions;
        total_agree += st->agree;
    }

    printf("%-22s %9s %7s %6s %7s %7s %7s %5s %7s %7s %7s %5s\n", "mode", "decisions", "agree",
           "peaks", "fx max", "fx p50", "fx rms", "fx>2", "dbl max", "dbl p50", "dbl rms", "dbl>2");
    for (c = 0; c < CASES; c++) {
        const stats_t *st = &stats[c];
        double agree = st->decisions ? (double)st->agree / st->decisions : 0.0;
        printf("%-22s %9d %6.2f%% %6d %7.2f %7.2f %7.2f %5d %7.2f %7.2f %7.2f %5d\n", cases[c].name,
               st->decisions, 100.0 * agree, st->peaks[0], st->max_err[0], median(st, 0),
               st->peaks[0] ? sqrt(st->sum_sq[0] / st->peaks[0]) : 0.0, st->over[0], st->max_err[1],
               median(st, 1), st->peaks[1] ? sqrt(st->sum_sq[1] / st->peaks[1]) : 0.0,
               st->over[1]);
        if (st->peaks[0] == 0 || st->peaks[1] == 0) {
            printf("FAIL %s: no peak 6 dB above threshold to score\n", cases[c].name);
            failed = 1;
        }
        if (st->over[0] || st->over[1]) {
            printf("FAIL %s: delay error above %.0f samples\n", cases[c].name, DELAY_TARGET);
            failed = 1;
        }
    }
    printf("decision agreement %.3f%% of %d (target %.0f%%)\n",
           total_decisions ? 100.0 * total_agree / total_decisions : 0.0, total_decisions, 100.0 * AGREE_TARGET);
    if (total_decisions == 0 || (double)total_agree < AGREE_TARGET * total_decisions) {
        printf("FAIL decision agreement below target\n");
        failed = 1;
    }
    printf("accuracy: %s\n", failed ? "FAILED" : "PASSED");
    return failed;
}
