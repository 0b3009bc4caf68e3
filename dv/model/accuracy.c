#define _POSIX_C_SOURCE 200809L

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

#include "ipr_detect.h"

extern ipr_det_result ipr_last_double[IPR_MAX_FO][64];
extern ipr_det_result ipr_last_fixed[IPR_MAX_FO][64];

#define NOISE_DBFS (-30.0)
#define SAMPLE_RATE 122.88e6
#define DELAY_TARGET 2.0
#define AGREE_TARGET 0.99
#define PEAKS_PER_RUN 70
#define MAX_OCCASIONS 120
#define MAX_UE 10
#define MAX_PEAKS (MAX_OCCASIONS * MAX_UE)
#define STREAM_COUNTS 3
#define WORKERS 2
#define ALPHA 0x300
#define BETA 0xa00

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

static const int stream_count[STREAM_COUNTS] = {1, 4, 8};
static const int lengths[4] = {139, 571, 839, 1151};
static const double scs_hz[4] = {1250.0, 5000.0, 15000.0, 30000.0};

/* one mode at one stream count */
typedef struct {
    int failed;
    int occasions;
    int decisions;
    int agree;
    int peaks[2];
    double errors[2][MAX_PEAKS];
    double norms[2][MAX_PEAKS];
} run_t;

static unsigned long long rng_state;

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

/*
 * Cramer-Rao bound on delay in samples at 122.88 Msps for a correlation SNR
 * rho in each of the streams, whose Fisher information adds. The sequence
 * fills L subcarriers evenly, so the rms bandwidth is scs*sqrt((L^2 - 1)/12).
 */
static double crb_samples(const mode_case *mc, int streams, double rho)
{
    double length = lengths[mc->lcode];
    double rms_bw = scs_hz[mc->scs] * sqrt((length * length - 1.0) / 12.0);

    return SAMPLE_RATE / (2.0 * 3.14159265358979324 * rms_bw * sqrt(2.0 * rho * streams));
}

static void score_delay(run_t *run, int mode, const ipr_det_result *res, int preamble,
                        double injected, int c, int s, int occ)
{
    double threshold = BETA / 256.0 * res->noise;
    double err = res->delay[preamble] / 16.0 - injected;
    int n = run->peaks[mode];

    if (!res->det[preamble] || res->power[preamble] < 4.0 * threshold || n >= MAX_PEAKS)
        return;
    run->errors[mode][n] = err;
    run->norms[mode][n] = err / crb_samples(&cases[c], stream_count[s], res->power[preamble] / res->noise - 1.0);
    run->peaks[mode]++;
    if (fabs(err) > 10.0)
        printf("OUTLIER %s, %d streams, occasion %d, %s, preamble %d: injected %.2f, reported %.2f samples\n",
               cases[c].name, stream_count[s], occ, mode ? "double" : "fixed", preamble, injected,
               res->delay[preamble] / 16.0);
}

/* correlation SNR drawn from 15 to 35 dB, so most peaks clear the scoring level */
static double ue_power(const unsigned desc[256], int length)
{
    double rho_db = 15.0 + 20.0 * uniform();
    double nu = ipr_desc_field(desc, "NU");
    double nrep = ipr_desc_field(desc, "NREP");
    double band = 10.0 * log10(length * (SAMPLE_RATE / nu) / SAMPLE_RATE);

    return NOISE_DBFS + band + rho_db - 10.0 * log10(length * nrep);
}

static void run_mode(int c, int s, run_t *run)
{
    static unsigned desc[256];
    static unsigned recs[2][IPR_RECS_WORDS];
    static ipr_det_result fixed_copy[IPR_MAX_FO][64];
    const mode_case *mc = &cases[c];
    int smask = (1 << stream_count[s]) - 1;
    int occ;

    memset(run, 0, sizeof(*run));
    rng_state = 0x1234567ull + 7919ull * (unsigned long long)(c * STREAM_COUNTS + s);
    ipr_model_reset();

    for (occ = 0; occ < MAX_OCCASIONS; occ++) {
        int format = pick(mc->format_lo, mc->format_hi);
        int fdm_log2 = uniform() < 0.25 ? 1 : 0;
        int nue = pick(4, MAX_UE);
        int length = lengths[mc->lcode];
        double window;
        int used[64];
        int pre_of[MAX_UE];
        int fo_of[MAX_UE];
        double delay_of[MAX_UE];
        int single[MAX_UE];
        int f;
        int u;
        int p;
        int rc;

        if (run->peaks[0] >= PEAKS_PER_RUN && run->peaks[1] >= PEAKS_PER_RUN)
            break;
        run->occasions++;

        if (ipr_desc_build(desc, format, mc->scs, mc->lcode, mc->wide, fdm_log2, smask, occ) != 0) {
            printf("FAIL build %s format %d\n", mc->name, format);
            run->failed = 1;
            return;
        }
        ipr_desc_set_time(desc, pick(0, 1023), pick(0, 9), 0, 0, 0, -1);
        ipr_desc_set_nco(desc, (int)((uniform() - 0.5) * 0.3 * 4294967296.0));
        for (f = 0; f < (1 << fdm_log2); f++)
            ipr_desc_set_bin(desc, f, -length + f * length);
        /* u0 near L/2 gives one root to two slots, whose preambles then detect each other */
        while (ipr_desc_set_preambles(desc, pick(1, length - 1), mc->ncs, 64) < 1 ||
               !ipr_desc_roots_distinct(desc))
            ;

        ipr_gen_reset(1000 * (c * STREAM_COUNTS + s) + occ);
        ipr_gen_set_noise(NOISE_DBFS);
        window = (double)mc->ncs * ipr_desc_field(desc, "NU") / length;
        memset(used, 0, sizeof(used));
        for (u = 0; u < nue; u++) {
            int npaths = uniform() < 0.15 ? pick(2, 3) : 1;
            double power;
            double offset;
            int id;

            do
                p = pick(0, 63);
            while (used[p]);
            used[p] = 1;
            pre_of[u] = p;
            fo_of[u] = pick(0, (1 << fdm_log2) - 1);
            delay_of[u] = uniform() * 0.6 * window;
            single[u] = npaths == 1;
            power = ue_power(desc, length);
            offset = (uniform() - 0.5) * 0.04 * scs_hz[mc->scs];
            id = ipr_gen_add_ue(desc, fo_of[u], p, delay_of[u], power, offset, npaths, smask);
            if (id < 0) {
                printf("FAIL add ue %s: %d\n", mc->name, id);
                run->failed = 1;
            }
        }

        rc = ipr_model_run(desc, occ, ALPHA, BETA, IPR_MODE_FIXED, recs[0]);
        if (rc == (1 << fdm_log2)) {
            memcpy(fixed_copy, ipr_last_fixed, sizeof(fixed_copy));
            rc = ipr_model_run(desc, occ, ALPHA, BETA, IPR_MODE_DOUBLE, recs[1]);
        }
        if (rc != (1 << fdm_log2)) {
            printf("FAIL run %s occasion %d: %d\n", mc->name, occ, rc);
            run->failed = 1;
            continue;
        }

        for (f = 0; f < rc; f++)
            for (p = 0; p < 64; p++) {
                int a = ipr_rec_preamble(&recs[0][f * IPR_REC_WORDS], p, NULL, NULL);
                int b = ipr_rec_preamble(&recs[1][f * IPR_REC_WORDS], p, NULL, NULL);

                run->decisions++;
                run->agree += a == b;
            }
        for (u = 0; u < nue; u++) {
            int slot = (int)(desc[48 + 2 * pre_of[u]] & 0x3f);

            if (!single[u])
                continue;
            score_delay(run, 0, &fixed_copy[fo_of[u]][slot], pre_of[u], delay_of[u], c, s, occ);
            score_delay(run, 1, &ipr_last_double[fo_of[u]][slot], pre_of[u], delay_of[u], c, s, occ);
        }
    }
}

static int by_size(const void *a, const void *b)
{
    double x = *(const double *)a;
    double y = *(const double *)b;

    return (x > y) - (x < y);
}

typedef struct {
    int n;
    double max;
    double median;
    double rms;
    double within;
    double efficiency;
} summary_t;

/* efficiency is the rms of the errors in units of each peak's own bound */
static summary_t summarize(const double *errors, const double *norms, int n)
{
    summary_t sm;
    double *sorted = malloc(sizeof(double) * (size_t)(n ? n : 1));
    double sum_sq = 0.0;
    double norm_sq = 0.0;
    int inside = 0;
    int i;

    for (i = 0; i < n; i++) {
        sorted[i] = fabs(errors[i]);
        sum_sq += errors[i] * errors[i];
        norm_sq += norms[i] * norms[i];
        inside += sorted[i] <= DELAY_TARGET;
    }
    qsort(sorted, (size_t)n, sizeof(double), by_size);
    sm.n = n;
    sm.max = n ? sorted[n - 1] : 0.0;
    sm.median = n == 0 ? 0.0 : (n % 2 ? sorted[n / 2] : 0.5 * (sorted[n / 2 - 1] + sorted[n / 2]));
    sm.rms = n ? sqrt(sum_sq / n) : 0.0;
    sm.within = n ? 100.0 * inside / n : 0.0;
    sm.efficiency = n ? sqrt(norm_sq / n) : 0.0;
    free(sorted);
    return sm;
}

static void print_row(const char *name, const char *streams, const summary_t *fx,
                      const summary_t *dbl, const char *crb)
{
    printf("%-21s %7s %5d %6.2f %6.2f %6.2f %6.1f%% %6.2f %6.2f %6.2f %6.1f%% %6.2f %6s\n",
           name, streams, fx->n, fx->max, fx->median, fx->rms, fx->within, dbl->max, dbl->median,
           dbl->rms, dbl->within, dbl->efficiency, crb);
}

int main(void)
{
    static run_t runs[CASES][STREAM_COUNTS];
    static double pooled[2][STREAM_COUNTS * MAX_PEAKS];
    static double pooled_norms[2][STREAM_COUNTS * MAX_PEAKS];
    int jobs = CASES * STREAM_COUNTS;
    int pipes[WORKERS][2];
    pid_t pids[WORKERS];
    int total_decisions = 0;
    int total_agree = 0;
    int failed = 0;
    int w;
    int c;
    int s;

    /* two workers, each taking every second job */
    setvbuf(stdout, NULL, _IOLBF, 0);
    for (w = 0; w < WORKERS; w++) {
        if (pipe(pipes[w]) != 0) {
            perror("pipe");
            return 1;
        }
        pids[w] = fork();
        if (pids[w] < 0) {
            perror("fork");
            return 1;
        }
        if (pids[w] == 0) {
            static run_t run;
            int j;

            close(pipes[w][0]);
            for (j = w; j < jobs; j += WORKERS) {
                run_mode(j / STREAM_COUNTS, j % STREAM_COUNTS, &run);
                if (write(pipes[w][1], &run, sizeof(run)) != (ssize_t)sizeof(run))
                    _exit(1);
            }
            _exit(0);
        }
        close(pipes[w][1]);
    }
    for (w = 0; w < WORKERS; w++) {
        int j;
        int status;

        for (j = w; j < jobs; j += WORKERS) {
            char *dst = (char *)&runs[j / STREAM_COUNTS][j % STREAM_COUNTS];
            size_t got = 0;

            while (got < sizeof(run_t)) {
                ssize_t n = read(pipes[w][0], dst + got, sizeof(run_t) - got);
                if (n <= 0)
                    break;
                got += (size_t)n;
            }
            if (got != sizeof(run_t)) {
                printf("FAIL worker %d stopped before job %d\n", w, j);
                return 1;
            }
        }
        close(pipes[w][0]);
        if (waitpid(pids[w], &status, 0) < 0 || !WIFEXITED(status) || WEXITSTATUS(status) != 0) {
            printf("FAIL worker %d\n", w);
            return 1;
        }
    }

    printf("%-21s %7s %5s %6s %6s %6s %7s %6s %6s %6s %7s %6s %6s\n", "mode", "streams", "peaks",
           "fx max", "fx p50", "fx rms", "fx<=2", "db max", "db p50", "db rms", "db<=2", "db eff", "crb");
    for (c = 0; c < CASES; c++) {
        int n[2] = {0, 0};
        int decisions = 0;
        int agree = 0;
        int occasions = 0;
        summary_t all[2];
        int mode;

        for (s = 0; s < STREAM_COUNTS; s++) {
            const run_t *run = &runs[c][s];
            summary_t sm[2];
            char streams[8];
            char crb[16];

            for (mode = 0; mode < 2; mode++) {
                sm[mode] = summarize(run->errors[mode], run->norms[mode], run->peaks[mode]);
                memcpy(&pooled[mode][n[mode]], run->errors[mode], sizeof(double) * (size_t)run->peaks[mode]);
                memcpy(&pooled_norms[mode][n[mode]], run->norms[mode], sizeof(double) * (size_t)run->peaks[mode]);
                n[mode] += run->peaks[mode];
            }
            snprintf(streams, sizeof(streams), "%d", stream_count[s]);
            snprintf(crb, sizeof(crb), "%.2f", crb_samples(&cases[c], stream_count[s], 4.0 * BETA / 256.0 - 1.0));
            print_row(cases[c].name, streams, &sm[0], &sm[1], crb);
            decisions += run->decisions;
            occasions += run->occasions;
            agree += run->agree;
            failed |= run->failed;
            if (run->peaks[0] < PEAKS_PER_RUN || run->peaks[1] < PEAKS_PER_RUN) {
                printf("FAIL %s, %d streams: %d and %d peaks scored in %d occasions, %d needed\n",
                       cases[c].name, stream_count[s], run->peaks[0], run->peaks[1], run->occasions,
                       PEAKS_PER_RUN);
                failed = 1;
            }
        }
        for (mode = 0; mode < 2; mode++)
            all[mode] = summarize(pooled[mode], pooled_norms[mode], n[mode]);
        print_row(cases[c].name, "1,4,8", &all[0], &all[1], "");
        printf("%-21s %7s %d occasions, %d decisions, agreement %.2f%%\n", cases[c].name, "",
               occasions, decisions, decisions ? 100.0 * agree / decisions : 0.0);
        if (all[0].within < 100.0 || all[1].within < 100.0)
            printf("MISS %s: delay error above %.0f samples\n", cases[c].name, DELAY_TARGET);
        total_decisions += decisions;
        total_agree += agree;
    }

    printf("decision agreement %.3f%% of %d (target %.0f%%)\n",
           total_decisions ? 100.0 * total_agree / total_decisions : 0.0, total_decisions,
           100.0 * AGREE_TARGET);
    if (total_decisions == 0 || (double)total_agree < AGREE_TARGET * total_decisions) {
        printf("FAIL decision agreement below target\n");
        failed = 1;
    }
    for (c = 0; c < CASES; c++)
        for (s = 0; s < STREAM_COUNTS; s++) {
            int mode;
            for (mode = 0; mode < 2; mode++) {
                const run_t *run = &runs[c][s];
                int i;
                for (i = 0; i < run->peaks[mode]; i++)
                    if (fabs(run->errors[mode][i]) > DELAY_TARGET)
                        failed = 1;
            }
        }
    printf("accuracy: %s\n", failed ? "FAILED" : "PASSED");
    return failed;
}
