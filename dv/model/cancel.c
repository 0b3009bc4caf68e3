#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ipr_detect.h"

#define NOISE_DBFS (-40.0)
#define ALPHA 0x300
#define BETA 0xa00
#define DELAYS 32
#define DRAWS 100
#define DEPTH_DB 20.0
#define SINGLE_RATE 0.10
#define CANCEL_RATE 0.90

typedef struct {
    const char *name;
    int format;
    int scs;
    int lcode;
    int wide;
} mode_case;

static const mode_case depth_cases[] = {
    {"L 139, 15 kHz", IPR_FMT_A1, 2, 0, 0},  {"L 139, 30 kHz", IPR_FMT_A1, 3, 0, 0},
    {"L 571, 30 kHz", IPR_FMT_A1, 3, 1, 0},  {"L 839, 1.25 kHz", IPR_FMT_0, 0, 2, 0},
    {"L 839, 5 kHz", IPR_FMT_3, 1, 2, 0},    {"L 1151, 15 kHz", IPR_FMT_A1, 2, 3, 0},
};

static const int lengths[4] = {139, 571, 839, 1151};

static unsigned long long rng_state = 0x9e3779b97f4a7c15ull;

static double uniform(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (double)(rng_state >> 11) / 9007199254740992.0;
}

/* signal power of a preamble that lies snr_db above the noise in its band */
static double power_over_noise(const unsigned int *d, double snr_db)
{
    int length = lengths[ipr_desc_field(d, "LCODE")];

    return NOISE_DBFS + 10.0 * log10((double)length / ipr_desc_field(d, "NU")) + snr_db;
}

static int ifft_size(int length)
{
    return length == 139 ? 256 : (length == 1151 ? 2048 : 1024);
}

static int by_value(const void *a, const void *b)
{
    double x = *(const double *)a;
    double y = *(const double *)b;

    return (x > y) - (x < y);
}

/* depth at the peak bin of a clean preamble over fractional delays */
static int depth(void)
{
    static unsigned int recs[IPR_RECS_WORDS];
    unsigned int d[256];
    int missed = 0;
    int c;

    printf("Cancellation depth, one path 30 dB above the noise, %d delays, target %.0f dB\n", DELAYS,
           DEPTH_DB);
    printf("%-18s %-7s %8s %8s %8s %6s\n", "mode", "model", "min dB", "median", "max dB", "result");
    for (c = 0; c < (int)(sizeof(depth_cases) / sizeof(depth_cases[0])); c++) {
        const mode_case *mc = &depth_cases[c];
        int length = lengths[mc->lcode];
        int mode;

        ipr_desc_build(d, mc->format, mc->scs, mc->lcode, mc->wide, 0, 0x1, c);
        ipr_desc_set_time(d, 100, 4, 0, 0, 0, -1);
        ipr_desc_set_preambles(d, 1, 0, 1);
        ipr_desc_set_k(d, 1);
        for (mode = 0; mode < 2; mode++) {
            double db[DELAYS];
            int lost = 0;
            int k;

            for (k = 0; k < DELAYS; k++) {
                double bin = (double)ipr_desc_field(d, "NU") / ifft_size(length);
                const ipr_sic_probe_t *pr = &ipr_sic_probe[mode][0];

                ipr_gen_reset(100 * c + k);
                ipr_gen_set_noise(NOISE_DBFS);
                ipr_gen_add_ue(d, 0, 0, (5.0 + (double)k / DELAYS) * bin, power_over_noise(d, 30.0),
                               0.0, 1, 0x1);
                if (ipr_model_run(d, 0, ALPHA, BETA, mode, recs) != 1 || pr->nsel != 1) {
                    lost++;
                    db[k] = 0.0;
                    continue;
                }
                db[k] = pr->second[0] > 0.0 ? 10.0 * log10(pr->first[0] / pr->second[0]) : 999.0;
            }
            qsort(db, DELAYS, sizeof(db[0]), by_value);
            printf("%-18s %-7s %8.1f %8.1f %8.1f %6s\n", mc->name, mode ? "double" : "fixed", db[0],
                   db[DELAYS / 2], db[DELAYS - 1], db[0] >= DEPTH_DB && !lost ? "met" : "MISS");
            if (lost)
                printf("  %d delays without a selected preamble\n", lost);
            if (db[0] < DEPTH_DB || lost)
                missed++;
        }
    }
    return missed;
}

typedef struct {
    int strong;
    int weak;
    double strong_delay;
    double weak_delay;
} draw_t;

typedef struct {
    int weak_found;
    int strong_once;
    int extra;
} tally_t;

static draw_t draws[DRAWS];

static void near_far_desc(unsigned int *d, int k)
{
    ipr_desc_build(d, IPR_FMT_A1, 3, 0, 0, 0, 0x1, 7);
    ipr_desc_set_time(d, 200, 6, 0, 0, 0, -1);
    ipr_desc_set_preambles(d, 11, 13, 20);
    ipr_desc_set_k(d, k);
}

/* one pass over the draws at a weak power ratio_db below the strong one */
static tally_t near_far_run(double ratio_db, int k, int mode)
{
    static unsigned int recs[IPR_RECS_WORDS];
    unsigned int d[256];
    tally_t t = {0, 0, 0};
    int n;

    near_far_desc(d, k);
    for (n = 0; n < DRAWS; n++) {
        const draw_t *dr = &draws[n];
        int strong_det;
        int p;

        ipr_gen_reset(5000 + n);
        ipr_gen_set_noise(NOISE_DBFS);
        ipr_gen_add_ue(d, 0, dr->strong, dr->strong_delay, power_over_noise(d, 40.0), 0.0, 1, 0x1);
        ipr_gen_add_ue(d, 0, dr->weak, dr->weak_delay, power_over_noise(d, 40.0 + ratio_db), 0.0, 1, 0x1);
        ipr_model_run(d, 0, ALPHA, BETA, mode, recs);
        t.weak_found += ipr_rec_preamble(recs, dr->weak, NULL, NULL);
        strong_det = ipr_rec_preamble(recs, dr->strong, NULL, NULL);
        for (p = 0; p < 20; p++)
            if (p != dr->strong && p != dr->weak)
                t.extra += ipr_rec_preamble(recs, p, NULL, NULL);
        t.strong_once += strong_det && (k == 0 || ipr_rec_cancelled(recs, dr->strong));
    }
    return t;
}

static int near_far(void)
{
    double window = 13.0 * 4096.0 / 139.0;
    double ratio;
    double chosen = 0.0;
    int missed = 0;
    int n;
    int mode;

    for (n = 0; n < DRAWS; n++) {
        draws[n].strong = (int)(uniform() * 10.0);
        draws[n].weak = 10 + (int)(uniform() * 10.0);
        draws[n].strong_delay = uniform() * 0.6 * window;
        draws[n].weak_delay = uniform() * 0.6 * window;
    }

    printf("\nNear-far, L 139 at 30 kHz, one stream, strong preamble 40 dB above the noise on root slot 0,\n"
           "weak preamble on root slot 1, %d draws\n", DRAWS);
    printf("Ratio chosen in the double-precision mode with K = 0: the highest ratio from -6 dB down\n"
           "in 1 dB steps at which the weak one is found in at most %.0f%% of the draws.\n",
           100.0 * SINGLE_RATE);
    for (ratio = -6.0; ratio >= -40.0; ratio -= 1.0) {
        tally_t t = near_far_run(ratio, 0, IPR_MODE_DOUBLE);
        printf("  ratio %5.1f dB: weak found %3d of %d\n", ratio, t.weak_found, DRAWS);
        if (t.weak_found <= SINGLE_RATE * DRAWS) {
            chosen = ratio;
            break;
        }
    }
    if (chosen == 0.0) {
        printf("near-far: no ratio down to -40 dB hides the weak preamble from the single search MISS\n");
        return 1;
    }

    printf("%-7s %-3s %12s %14s %12s %6s\n", "model", "K", "weak found", "strong once", "others", "result");
    for (mode = 0; mode < 2; mode++) {
        tally_t single = near_far_run(chosen, 0, mode);
        tally_t twice = near_far_run(chosen, 1, mode);
        int met = twice.weak_found >= CANCEL_RATE * DRAWS && twice.strong_once == DRAWS;

        printf("%-7s %-3d %12d %14d %12d %6s\n", mode ? "double" : "fixed", 0, single.weak_found,
               single.strong_once, single.extra, "");
        printf("%-7s %-3d %12d %14d %12d %6s\n", mode ? "double" : "fixed", 1, twice.weak_found,
               twice.strong_once, twice.extra, met ? "met" : "MISS");
        if (!met)
            missed++;
    }
    printf("ratio %.1f dB, weak preamble %.1f dB above the noise\n", chosen, 40.0 + chosen);
    return missed;
}

int main(void)
{
    int missed = depth() + near_far();

    printf("model-cancel: %s\n", missed ? "targets missed" : "all targets met");
    return missed != 0;
}
