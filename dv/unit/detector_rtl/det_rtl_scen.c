#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/ipr_detect.h"
#include "../detector/det_ref.h"

#define MAX_FO 8
#define MAX_ROOT 8
#define MAX_SRC 4
#define TRUTH_ABSENT (-1)
#define TRUTH_UNSCORED (-2)
#define TRUTH_FREE (-3)

/* gap cases: modes, N_cs of each mode, occasions of each N_cs, and the alias cases */
#define GAP_MODES 5
#define GAP_NCS 15
#define GAP_PARTS 5
#define GAP_SWEEP (GAP_MODES * GAP_NCS * GAP_PARTS)
#define GAP_ALIAS 2
#define GAP_PAIR_PART 2

/* near-shift cases: occasions of each mode and N_cs, then shaped, random and mid-zone occasions */
#define NEAR_SIDES 8
#define NEAR_SWEEP (GAP_MODES * GAP_NCS * NEAR_SIDES)
#define NEAR_SHAPED 4
#define NEAR_RANDOM 12
#define NEAR_MID_ZONE 3

typedef struct {
    double shift; /* cyclic shift plus delay, sequence samples */
    double power;
} source_t;

typedef struct {
    int lcode, len, log2m, fft_log2, dec, alpha, beta;
    int nfo, nroot, npre;
    int root[DET_MAX_PRE];
    det_pre_t pre[DET_MAX_PRE];
    int exp[MAX_FO][MAX_ROOT];
    uint64_t sum[MAX_FO][MAX_ROOT];
    uint32_t bins[MAX_FO][MAX_ROOT][DET_MAX_BINS];
    det_res_t res[MAX_FO][DET_MAX_PRE];
    uint32_t noise[MAX_FO];
    int fo_exp[MAX_FO];
    /* successive cancellation: the second search's profiles and the merged record */
    int k;
    uint32_t gamma;
    int pass;
    int exp2[MAX_FO][MAX_ROOT];
    uint64_t sum2[MAX_FO][MAX_ROOT];
    uint32_t bins2[MAX_FO][MAX_ROOT][DET_MAX_BINS];
    int cancel[MAX_FO][DET_MAX_PRE];
    uint32_t noise1[MAX_FO];
    int exp1[MAX_FO];
    int sel_pre[MAX_FO][4];
    det_res_t first[MAX_FO][DET_MAX_PRE];
    det_peak_t peak1[MAX_FO][DET_MAX_PRE];
    uint32_t noise_p1[MAX_FO][DET_MAX_PRE];
    det_res_t second[MAX_FO][DET_MAX_PRE];
    det_res_t bare[MAX_FO][DET_MAX_PRE];
    int intent;
    int plain;
    /* edge cases: the preamble and delay (1/16 sample) each frequency occasion was built for */
    int truth_pre[MAX_FO];
    int truth_delay[MAX_FO];
    /* gap cases: the delay (1/16 sample) of every preamble sent, or TRUTH_UNSCORED, and
       TRUTH_ABSENT for the others */
    int truth[MAX_FO][DET_MAX_PRE];
    /* the largest delay error of each truth, 1/16 sample */
    int tolerance[MAX_FO][DET_MAX_PRE];
    /* bin of the strongest kept peak of each preamble in the reference */
    int peak_bin[MAX_FO][DET_MAX_PRE];
    /* gap edge cases: the uncovered bin the reference must take the peak on, and its preamble */
    int truth_bin[MAX_FO];
    int truth_bin_pre[MAX_FO];
} occasion_t;

static occasion_t occ;
static uint32_t rng_state;

static double uniform(void)
{
    rng_state = rng_state * 1664525u + 1013904223u;
    return ((rng_state >> 8) + 0.5) / 16777216.0;
}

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

static const int mode_len[4] = {139, 571, 839, 1151};
static const int mode_log2m[4] = {8, 10, 10, 11};

static void setup(int lcode, int fft_log2, int dec, int nfo, int nroot)
{
    memset(&occ, 0, sizeof occ);
    occ.lcode = lcode;
    occ.len = mode_len[lcode];
    occ.log2m = mode_log2m[lcode];
    occ.fft_log2 = fft_log2;
    occ.dec = dec;
    occ.alpha = 0x300;
    occ.beta = 0xa00;
    occ.nfo = nfo;
    occ.nroot = nroot;
}

static void add_pre(int root, int cv, int ncs, int nalias, int a0, int a1)
{
    int p = occ.npre++;
    occ.root[p] = root;
    occ.pre[p].cv = cv;
    occ.pre[p].ncs = ncs;
    occ.pre[p].nalias = nalias;
    occ.pre[p].alias[0] = a0;
    occ.pre[p].alias[1] = a1;
}

static void set_profile(int fo, int root, int exp, const source_t *src, int nsrc, double noise)
{
    occ.exp[fo][root] = exp;
    occ.sum[fo][root] = build_profile(occ.bins[fo][root], occ.len, occ.log2m, src, nsrc, noise);
}

/* expected results of every frequency occasion from the reference model */
static void evaluate(void)
{
    det_cfg_t cfg = {occ.len, occ.log2m, occ.fft_log2, occ.dec, occ.alpha, occ.beta};
    for (int f = 0; f < occ.nfo; f++) {
        det_fo_t acc;
        det_res_t raw[DET_MAX_PRE];
        int raw_exp[DET_MAX_PRE];
        memset(raw, 0, sizeof raw);
        memset(raw_exp, 0, sizeof raw_exp);
        det_fo_start(&acc);
        for (int r = 0; r < occ.nroot; r++) {
            det_pre_t list[DET_MAX_PRE];
            int index[DET_MAX_PRE];
            det_res_t out[DET_MAX_PRE];
            det_peak_t peak[DET_MAX_PRE];
            int n = 0;
            for (int p = 0; p < occ.npre; p++) {
                if (occ.root[p] == r) {
                    list[n] = occ.pre[p];
                    index[n++] = p;
                }
            }
            uint32_t noise = det_ref_search(&cfg, occ.bins[f][r], occ.sum[f][r], list, n, out, peak,
                                            NULL, 0, occ.exp[f][r]);
            det_fo_add(&acc, noise, occ.exp[f][r]);
            for (int i = 0; i < n; i++) {
                raw[index[i]] = out[i];
                raw_exp[index[i]] = occ.exp[f][r];
                occ.peak_bin[f][index[i]] = peak[i].bin;
            }
        }
        occ.noise[f] = det_fo_noise(&acc);
        occ.fo_exp[f] = acc.exp;
        for (int p = 0; p < occ.npre; p++) {
            occ.res[f][p] = raw[p];
            occ.res[f][p].power = raw[p].detect ? det_fo_power(raw[p].power, raw_exp[p], acc.exp) : 0;
        }
    }
}

static void standard_set(int root, int count, int ncs)
{
    for (int v = 0; v < count; v++)
        add_pre(root, ncs * v, ncs, 0, 0, 0);
}

/* scenarios, one occasion each */
enum {
    SC_SHIFT0 = 0,   /* 0 to 9: clean undelayed preamble at C_v = 13 v */
    SC_CV104 = 10,   /* C_v = 104 of L = 139, M = 256, N_cs = 13 */
    SC_STRADDLE,
    SC_WHOLE,
    SC_TWO_USERS,
    SC_ALIAS,
    SC_NOISE,
    SC_MULTI,
    SC_L571,
    SC_L839,
    SC_L1151,
    SC_BURST,
    SC_MOVE,
    SC_PLATEAU,
    SC_OVERLAP,
    SC_FINE,
    SC_SAME_PRE,
    SC_COUNT,
    SC_RATE = SC_COUNT, /* SC_RATE + lcode: back-to-back profiles, run by the rate test */
    SC_GRID = SC_RATE + 4, /* FDM 8, 4 roots, 16 preambles a root, run by the back-to-back test */
    SC_LAST_ROOT,          /* 64 preambles on the last of 4 roots, run by the latency test */
    SC_TIMING,             /* SC_TIMING + 3 d + k: descriptor d with data kind k, run by the timing test */
    SC_MARGIN = SC_TIMING + 3 * 5, /* SC_MARGIN + c: table c of the margin test */
    SC_ALL = SC_MARGIN + 16,
    SC_SIC = SC_ALL, /* SC_SIC + c: two-pass occasions, run by the cancellation test */
    SC_SIC_TIMING = SC_SIC + 8, /* SC_SIC_TIMING + k: one descriptor with data kind k */
    SC_EDGE = SC_SIC_TIMING + 3, /* SC_EDGE + c: peaks near a zone end, run by the edge test */
    SC_GAP = SC_EDGE + 9,        /* SC_GAP + c: shifts after lags of no window, run by the gap test */
    SC_NEAR_FAR = SC_GAP + GAP_SWEEP + GAP_ALIAS, /* SC_NEAR_FAR + mode: run by the near-far gap test */
    SC_GAP_EDGES = SC_NEAR_FAR + GAP_MODES, /* SC_GAP_EDGES + c: gaps at quarter starts and bin 0 */
    SC_NEAR_SHIFT = SC_GAP_EDGES + 16, /* SC_NEAR_SHIFT + c: neighbouring shifts and shaped peaks */
    SC_END = SC_NEAR_SHIFT + NEAR_SWEEP + NEAR_SHAPED + NEAR_RANDOM + NEAR_MID_ZONE
};

/* descriptors of the timing test and the kinds of data run on each */
#define TIMING_DESCRIPTORS 5
enum { KIND_NOISE, KIND_PEAKS, KIND_FULL, KINDS };

int tb_scenario_count(void) { return SC_COUNT; }
int tb_rate_first(void) { return SC_RATE; }
int tb_grid(void) { return SC_GRID; }
int tb_last_root(void) { return SC_LAST_ROOT; }
int tb_timing_first(void) { return SC_TIMING; }
int tb_timing_count(void) { return TIMING_DESCRIPTORS; }
int tb_timing_kinds(void) { return KINDS; }
int tb_margin_first(void) { return SC_MARGIN; }
int tb_margin_count(void) { return SC_ALL - SC_MARGIN; }
int tb_edge_first(void) { return SC_EDGE; }
int tb_edge_count(void) { return SC_GAP - SC_EDGE; }
int tb_gap_first(void) { return SC_GAP; }
int tb_gap_count(void) { return SC_NEAR_FAR - SC_GAP; }
int tb_near_far_first(void) { return SC_NEAR_FAR; }
int tb_near_far_count(void) { return SC_GAP_EDGES - SC_NEAR_FAR; }
int tb_gap_edges_first(void) { return SC_GAP_EDGES; }
int tb_gap_edges_count(void) { return SC_NEAR_SHIFT - SC_GAP_EDGES; }
int tb_near_shift_first(void) { return SC_NEAR_SHIFT; }
int tb_near_shift_count(void) { return SC_END - SC_NEAR_SHIFT; }

static const char *names[SC_ALL] = {
    "shift 0", "shift 13", "shift 26", "shift 39", "shift 52", "shift 65", "shift 78",
    "shift 91", "shift 104", "shift 117", "C_v 104", "straddle", "N_cs 0", "two users 20 dB",
    "alias windows", "noise only", "occasions and roots", "L 571", "L 839", "L 1151",
    "back-to-back", "peak at a window end", "plateaus",
    "overlapping windows", "fine delays at 1.25 kHz", "peaks in windows of one preamble", "rate L 139", "rate L 571", "rate L 839",
    "rate L 1151", "FDM 8 of 4 roots", "64 preambles on the last root"};

static const char *timing_names[TIMING_DESCRIPTORS] = {
    "L 139, 192 windows on the last root", "L 139, FDM 8 of 4 roots", "L 839, 8 roots",
    "L 1151, 192 windows on the last root", "L 139, FDM 8 of 1 root, 192 windows a profile"};
static const char *kind_names[KINDS] = {"noise only", "many peaks", "full scale"};

static const char *margin_names[SC_ALL - SC_MARGIN] = {
    "L 139, FDM 8, 41 windows", "L 139, FDM 8, 53 windows", "L 139, FDM 8, 56 windows",
    "L 139, FDM 8, 59 windows", "L 139, FDM 8, 64 windows", "L 139, FDM 8, 68 windows",
    "L 139, FDM 8, 96 windows", "L 139, FDM 8, 128 windows", "L 139, FDM 8, 160 windows",
    "L 139, FDM 8, 192 windows", "L 139, FDM 4, 4 then 180 windows",
    "L 139, FDM 4, 180 then 4 windows", "L 139, FDM 2, 2, 90, 2, 90 windows",
    "L 571, FDM 4, 4 then 180 windows", "L 839, FDM 8, 192 windows",
    "L 1151, FDM 4, 192 windows"};

static const char *sic_names[SC_SIC_TIMING - SC_SIC] = {
    "strong preamble and its leakage into other roots",
    "preamble 40 dB up, gamma above 4L/3",
    "path at a window end and a second path one bin later",
    "two preambles on one root 20 dB apart, K 2",
    "empty slots, K 3",
    "exponents that differ between the searches",
    "alias window only, and a peak exactly at the gamma level",
    "peaks handed between a main and an alias window"};

static const char *edge_names[SC_GAP - SC_EDGE] = {
    "L 139 at 30 kHz, 2.5 to 7.5 samples before the zone end",
    "L 139 at 15 kHz, 2.5 to 7.5 samples before the zone end",
    "L 139 at 30 kHz, 0.25 to 1.5 samples before the zone end",
    "L 139 at 15 kHz, 0.25 to 1.5 samples before the zone end",
    "L 139 at 15 kHz, C_v 104 and 117 undelayed",
    "L 139 at 15 kHz, preambles 1, 2 and 5, 2.5 to 4.8 samples before the zone end",
    "L 139 at 30 kHz, preambles 1, 2 and 5, 2.5 to 4.8 samples before the zone end",
    "L 139 at 15 kHz, preambles 1, 2 and 5, 5.2 to 7.5 samples before the zone end",
    "L 139 at 30 kHz, preambles 1, 2 and 5, 5.2 to 7.5 samples before the zone end"};

static const char *gap_edge_names[SC_NEAR_SHIFT - SC_GAP_EDGES] = {
    "L 139 at 30 kHz, N_cs 34, C_v 102 undelayed",
    "L 139 at 30 kHz, N_cs 34, C_v 102 1 sample late",
    "L 139 at 30 kHz, N_cs 34, C_v 102 2.5 samples late",
    "L 139 at 30 kHz, N_cs 34, C_v 102 4 samples late",
    "L 839 at 1.25 kHz, N_cs 13, C_v 819 0 to 4 samples late",
    "L 139 at 30 kHz, first bin at a quarter start after a gap",
    "L 139 at 15 kHz, gap across a quarter start before the first bin",
    "L 139 at 15 kHz, C_v 0 0.5 to 3 samples before the end of its zone",
    "L 139 at 30 kHz, end bin at a quarter start",
    "L 139 at 30 kHz, peak taken at bin M - 1 by the window at bin 0",
    "L 139 at 30 kHz, one-bin gap at a quarter start",
    "L 839 at 1.25 kHz, one-bin gap inside a quarter",
    "L 839 at 1.25 kHz, C_v 0 10 to 29 samples before the end of its zone",
    "L 139 at 30 kHz, one-bin gap at bin M - 1 before the window at bin 0",
    "L 139 at 30 kHz, two windows at bin 0, peak after the end of the shorter",
    "L 139 at 30 kHz, a window of N = L cut by a window of N_cs 30"};

static void gap_name(int c, char *text, size_t size);
static void near_name(int c, char *text, size_t size);

const char *tb_scenario_name(int s)
{
    static char text[160];
    if (s >= SC_NEAR_SHIFT) {
        near_name(s - SC_NEAR_SHIFT, text, sizeof text);
        return text;
    }
    if (s >= SC_GAP_EDGES)
        return gap_edge_names[s - SC_GAP_EDGES];
    if (s >= SC_GAP) {
        gap_name(s - SC_GAP, text, sizeof text);
        return text;
    }
    if (s >= SC_EDGE)
        return edge_names[s - SC_EDGE];
    if (s >= SC_SIC_TIMING) {
        snprintf(text, sizeof text, "two-pass L 139, FDM 8 of 4 roots, K 4, %s",
                 kind_names[s - SC_SIC_TIMING]);
        return text;
    }
    if (s >= SC_SIC)
        return sic_names[s - SC_SIC];
    if (s < SC_TIMING)
        return names[s];
    if (s >= SC_MARGIN)
        return margin_names[s - SC_MARGIN];
    snprintf(text, sizeof text, "%s, %s", timing_names[(s - SC_TIMING) / KINDS],
             kind_names[(s - SC_TIMING) % KINDS]);
    return text;
}

/* descriptor d of the timing test: the preamble table and the mode, no profiles yet */
static void timing_descriptor(int d)
{
    switch (d) {
    case 0:
        /* every window on the last root: 64 preambles with two alias windows each */
        setup(0, 11, 2, 2, 4);
        for (int v = 0; v < 64; v++)
            add_pre(3, 2 * v, 2, 2, 46, 93);
        occ.alpha = 0x100;
        occ.beta = 0x200;
        break;
    case 1:
        setup(0, 11, 2, 8, 4);
        for (int r = 0; r < 4; r++)
            for (int v = 0; v < 16; v++)
                add_pre(r, 8 * v, 8, v % 4 == 3 ? 1 : 0, 69, 0);
        break;
    case 2:
        setup(2, 13, 12, 1, 8);
        for (int r = 0; r < 8; r++)
            for (int v = 0; v < 8; v++)
                add_pre(r, 104 * v, 104, r == 7 && v < 2 ? 2 : 0, 280, 560);
        occ.alpha = 0x100;
        break;
    case 3:
        setup(3, 12, 2, 1, 2);
        for (int v = 0; v < 64; v++)
            add_pre(1, 17 * v, 17, 2, 383, 767);
        break;
    default:
        /* more windows than M/4 on every profile */
        setup(0, 11, 2, 8, 1);
        for (int v = 0; v < 64; v++)
            add_pre(0, 2 * v, 2, 2, 46, 93);
        occ.alpha = 0x100;
        occ.beta = 0x200;
        break;
    }
}

/* count preambles of one root, the first with_two of them with two alias windows and the
   next with_one with one */
static void margin_root(int root, int count, int ncs, int with_two, int with_one)
{
    for (int v = 0; v < count; v++) {
        int nalias = v < with_two ? 2 : v < with_two + with_one ? 1 : 0;
        add_pre(root, (ncs * v) % occ.len, ncs, nalias, occ.len / 3, 2 * occ.len / 3);
    }
}

/* table c of the margin test: tables of more than M/4 - 24 windows at M = 256, and the
   largest tables at M = 1024 and 2048 */
static void margin_descriptor(int c)
{
    static const int windows[10] = {41, 53, 56, 59, 64, 68, 96, 128, 160, 192};
    if (c < 10) {
        int w = windows[c];
        int npre = w < 64 ? w : 64;
        int with_two = w > 128 ? w - 128 : w > 64 && w <= 96 ? (w - 64) / 2 : 0;
        setup(0, 11, 2, 8, 1);
        if (w == 96) {
            margin_root(0, 32, 4, 32, 0);
        } else {
            margin_root(0, npre, 2, with_two, w - npre - 2 * with_two);
        }
        occ.alpha = 0x100;
        occ.beta = 0x200;
        return;
    }
    switch (c - 3) {
    case 7:
        setup(0, 11, 2, 4, 2);
        margin_root(0, 4, 13, 0, 0);
        margin_root(1, 60, 2, 60, 0);
        break;
    case 8:
        setup(0, 11, 2, 4, 2);
        margin_root(0, 60, 2, 60, 0);
        margin_root(1, 4, 13, 0, 0);
        break;
    case 9:
        setup(0, 11, 2, 2, 4);
        for (int r = 0; r < 4; r++) {
            if (r % 2 == 0)
                margin_root(r, 2, 13, 0, 0);
            else
                margin_root(r, 30, 4, 30, 0);
        }
        break;
    case 10:
        setup(1, 11, 2, 4, 2);
        margin_root(0, 4, 71, 0, 0);
        margin_root(1, 60, 9, 60, 0);
        break;
    case 11:
        setup(2, 13, 12, 8, 1);
        margin_root(0, 64, 13, 64, 0);
        break;
    default:
        setup(3, 12, 2, 4, 1);
        margin_root(0, 64, 17, 64, 0);
        break;
    }
}

/* the sources of every window of a root: delays that straddle the window
   edges, an echo of each, and a path in every alias window */
static int window_sources(int root, source_t *src, double scale)
{
    int n = 0;
    for (int p = 0; p < occ.npre; p++) {
        if (occ.root[p] != root)
            continue;
        int width = occ.pre[p].ncs ? occ.pre[p].ncs : occ.len;
        double edge = (double)occ.pre[p].cv - width + 0.6 - uniform();
        src[n].shift = edge;
        src[n++].power = scale * (1.0 + uniform());
        src[n].shift = edge - 1.3;
        src[n++].power = 0.5 * scale;
        for (int a = 0; a < occ.pre[p].nalias; a++) {
            src[n].shift = occ.pre[p].cv + occ.pre[p].alias[a] - width * uniform();
            src[n++].power = scale * (0.5 + uniform());
        }
    }
    return n;
}

/* one kind of data on the profiles of the current descriptor */
static void timing_data(int kind)
{
    static source_t src[4 * DET_MAX_PRE];
    int size = 1 << occ.log2m;
    for (int f = 0; f < occ.nfo; f++) {
        for (int r = 0; r < occ.nroot; r++) {
            int exp = (f + r) % 3 - 1;
            if (kind == KIND_NOISE) {
                set_profile(f, r, exp, NULL, 0, 1.0e6);
            } else if (kind == KIND_PEAKS) {
                set_profile(f, r, exp, src, window_sources(r, src, 1.0e9), 1.0e5);
            } else if ((f + r) % 2 == 0) {
                /* clipped flat: no bin below the alpha level of 1.0 */
                occ.exp[f][r] = exp;
                occ.sum[f][r] = 0;
                for (int b = 0; b < size; b++) {
                    occ.bins[f][r][b] = 0xffffffffu;
                    occ.sum[f][r] += occ.bins[f][r][b];
                }
            } else {
                set_profile(f, r, exp, src, window_sources(r, src, 1.0e11), 1.0e6);
            }
        }
    }
}

/* Two-pass occasions. The bench stands in for the canceller: the second search gets
   the first search's paths minus an estimate of every selected preamble's strongest path
   at its first-search position, and without the paths marked as leakage. */
#define MAX_PATH 8

typedef struct {
    double pos; /* profile bins */
    double complex amp;
    int leak;
} path_t;

static path_t paths[MAX_FO][MAX_ROOT][MAX_PATH];
static int npath[MAX_FO][MAX_ROOT];
static double path_noise[MAX_FO][MAX_ROOT];

static double complex kernel(double x)
{
    int size = 1 << occ.log2m;
    if (fabs(remainder(x, (double)size)) < 1e-12)
        return 1.0;
    return cexp(I * M_PI * (occ.len - 1) * x / size) * sin(M_PI * x * occ.len / size) /
           (occ.len * sin(M_PI * x / size));
}

static uint64_t build_paths(uint32_t *bins, const path_t *path, int n, double noise_mean)
{
    int size = 1 << occ.log2m;
    uint64_t sum = 0;
    for (int b = 0; b < size; b++) {
        double complex z = 0;
        for (int i = 0; i < n; i++)
            z += path[i].amp * kernel(b - path[i].pos);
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

/* a path of preamble p at the given delay in samples, its power and phase */
static void add_path(int f, int p, double delay, double power, double phase, int leak, int root)
{
    int size = 1 << occ.log2m;
    double lag = fmod(-(double)occ.pre[p].cv + delay + 4.0 * occ.len, (double)occ.len);
    path_t *t = &paths[f][root][npath[f][root]++];
    t->pos = lag * size / occ.len;
    t->amp = sqrt(power) * cexp(I * phase);
    t->leak = leak;
}

/* first bin of the window of preamble p and its number of bins */
static void window_bins(int p, int *first, int *count)
{
    int size = 1 << occ.log2m;
    int lag = (occ.len - occ.pre[p].cv % occ.len) % occ.len;
    int width = occ.pre[p].ncs ? occ.pre[p].ncs : occ.len;
    int b = 0;
    while ((int)(((int64_t)b * occ.len) >> occ.log2m) != lag)
        b++;
    int n = 0;
    while (n < size && ((((int)(((int64_t)((b + n) % size) * occ.len) >> occ.log2m) - lag) % occ.len +
                         occ.len) % occ.len) < width)
        n++;
    *first = b;
    *count = n;
}

static void evaluate_sic(void)
{
    det_cfg_t cfg = {occ.len, occ.log2m, occ.fft_log2, occ.dec, occ.alpha, occ.beta};
    int size = 1 << occ.log2m;
    for (int f = 0; f < occ.nfo; f++)
        for (int r = 0; r < occ.nroot; r++)
            occ.sum[f][r] = build_paths(occ.bins[f][r], paths[f][r], npath[f][r], path_noise[f][r]);
    for (int f = 0; f < occ.nfo; f++) {
        det_fo_t acc;
        int exp_of[DET_MAX_PRE] = {0};
        uint32_t noise_of[DET_MAX_PRE] = {0};
        det_fo_start(&acc);
        for (int r = 0; r < occ.nroot; r++) {
            det_pre_t list[DET_MAX_PRE];
            int index[DET_MAX_PRE];
            det_res_t out[DET_MAX_PRE];
            det_peak_t peak[DET_MAX_PRE];
            int n = 0;
            for (int p = 0; p < occ.npre; p++) {
                if (occ.root[p] == r) {
                    list[n] = occ.pre[p];
                    index[n++] = p;
                }
            }
            uint32_t noise = det_ref_search(&cfg, occ.bins[f][r], occ.sum[f][r], list, n, out, peak,
                                            NULL, 0, occ.exp[f][r]);
            det_fo_add(&acc, noise, occ.exp[f][r]);
            for (int i = 0; i < n; i++) {
                occ.first[f][index[i]] = out[i];
                occ.peak1[f][index[i]] = peak[i];
                exp_of[index[i]] = occ.exp[f][r];
                noise_of[index[i]] = noise;
            }
        }
        occ.noise1[f] = det_fo_noise(&acc);
        occ.exp1[f] = acc.exp;
        int candidate[DET_MAX_PRE];
        uint32_t power[DET_MAX_PRE];
        for (int p = 0; p < occ.npre; p++) {
            det_res_t *e = &occ.first[f][p];
            e->power = e->detect ? det_fo_power(e->power, exp_of[p], acc.exp) : 0;
            candidate[p] = det_candidate(e, &occ.peak1[f][p], occ.gamma, noise_of[p]);
            occ.noise_p1[f][p] = noise_of[p];
            power[p] = e->power;
        }
        det_select(occ.k, occ.npre, candidate, power, occ.sel_pre[f]);
        for (int j = occ.k; j < 4; j++)
            occ.sel_pre[f][j] = -1;

        /* the bench's cancellation, then the second search */
        for (int r = 0; r < occ.nroot; r++) {
            path_t rest[2 * MAX_PATH];
            int n = 0;
            for (int i = 0; i < npath[f][r]; i++)
                if (!paths[f][r][i].leak)
                    rest[n++] = paths[f][r][i];
            int kept = n;
            for (int j = 0; j < occ.k; j++) {
                int p = occ.sel_pre[f][j];
                if (p < 0 || occ.root[p] != r)
                    continue;
                double at = (double)det_pos(occ.peak1[f][p].x256, occ.log2m) / 256.0;
                double complex h = 0;
                for (int i = 0; i < n; i++)
                    h += rest[i].amp * kernel(at - rest[i].pos);
                rest[n].pos = at;
                rest[n].amp = -h;
                rest[n++].leak = 0;
            }
            (void)kept;
            occ.sum2[f][r] = build_paths(occ.bins2[f][r], rest, n, path_noise[f][r]);
        }
        det_fo_start(&acc);
        det_res_t raw[DET_MAX_PRE];
        det_res_t bare[DET_MAX_PRE];
        int raw_exp[DET_MAX_PRE] = {0};
        for (int r = 0; r < occ.nroot; r++) {
            det_pre_t list[DET_MAX_PRE];
            int index[DET_MAX_PRE];
            det_res_t out[DET_MAX_PRE];
            det_canc_t canc[4];
            int n = 0, nc = 0;
            for (int p = 0; p < occ.npre; p++) {
                if (occ.root[p] == r) {
                    list[n] = occ.pre[p];
                    index[n++] = p;
                }
            }
            for (int j = 0; j < occ.k; j++) {
                int p = occ.sel_pre[f][j];
                if (p < 0 || occ.root[p] != r)
                    continue;
                canc[nc].bin = occ.peak1[f][p].bin;
                canc[nc].power = occ.peak1[f][p].power;
                canc[nc++].exp = exp_of[p];
            }
            det_res_t alone[DET_MAX_PRE];
            uint32_t noise = det_ref_search(&cfg, occ.bins2[f][r], occ.sum2[f][r], list, n, out, NULL,
                                            canc, nc, occ.exp2[f][r]);
            det_ref_profile(&cfg, occ.bins2[f][r], occ.sum2[f][r], list, n, alone);
            det_fo_add(&acc, noise, occ.exp2[f][r]);
            for (int i = 0; i < n; i++) {
                bare[index[i]] = alone[i];
                raw[index[i]] = out[i];
                raw_exp[index[i]] = occ.exp2[f][r];
            }
        }
        occ.noise[f] = det_fo_noise(&acc);
        occ.fo_exp[f] = acc.exp;
        for (int p = 0; p < occ.npre; p++) {
            occ.second[f][p] = raw[p];
            occ.second[f][p].power = raw[p].detect ? det_fo_power(raw[p].power, raw_exp[p], acc.exp) : 0;
            occ.bare[f][p] = bare[p];
            occ.bare[f][p].power = bare[p].detect ? det_fo_power(bare[p].power, raw_exp[p], acc.exp) : 0;
            occ.cancel[f][p] = 0;
            for (int j = 0; j < occ.k; j++)
                if (occ.sel_pre[f][j] == p)
                    occ.cancel[f][p] = 1;
            occ.res[f][p] = occ.cancel[f][p] ? occ.first[f][p] : occ.second[f][p];
        }
    }
    (void)size;
}

static void sic_setup(int k, double gamma)
{
    occ.k = k;
    occ.gamma = (uint32_t)(gamma * 256.0);
    occ.intent = 1;
    memset(npath, 0, sizeof npath);
    memset(path_noise, 0, sizeof path_noise);
}

static void sic_exps(int first, int second)
{
    for (int f = 0; f < occ.nfo; f++)
        for (int r = 0; r < occ.nroot; r++) {
            occ.exp[f][r] = first + (f + r) % 2;
            occ.exp2[f][r] = second + (f + 2 * r) % 3 - 1;
        }
}

/* the preamble whose window starts where the window of p ends */
static int next_window(int p)
{
    int lag = ((occ.len - occ.pre[p].cv % occ.len) % occ.len + occ.pre[p].ncs) % occ.len;
    for (int q = 0; q < occ.npre; q++)
        if ((occ.len - occ.pre[q].cv % occ.len) % occ.len == lag)
            return q;
    return -1;
}

/* the preamble that holds the strongest path of frequency occasion f */
static int holder(int f)
{
    int best = -1;
    for (int p = 0; p < occ.npre; p++)
        if (occ.first[f][p].detect && (best < 0 || occ.first[f][p].power > occ.first[f][best].power))
            best = p;
    return best;
}

static void sic_build(int c)
{
    switch (c) {
    case 0:
        /* a strong preamble of root 1 and weaker peaks in roots 0, 2 and 3 that stand in
           for its leakage: they go with the cancellation */
        setup(0, 11, 2, 2, 4);
        for (int r = 0; r < 4; r++)
            standard_set(r, 8, 17);
        sic_setup(1, 20.0);
        sic_exps(1, -1);
        for (int f = 0; f < 2; f++) {
            for (int r = 0; r < 4; r++) {
                path_noise[f][r] = 1.0e4;
                if (r == 1)
                    add_path(f, 8 + 3 + f, 4.3, 1.0e9, 0.3, 0, r);
                else
                    add_path(f, 8 * r + (r + f) % 8, 6.6, 3.0e5, 1.1 * r, 1, r);
            }
        }
        evaluate_sic();
        for (int f = 0; f < 2; f++) {
            occ.intent &= occ.sel_pre[f][0] == 8 + 3 + f;
            for (int r = 0; r < 4; r += (r == 0 ? 2 : 1)) {
                int p = 8 * r + (r + f) % 8;
                occ.intent &= occ.first[f][p].detect && !occ.res[f][p].detect;
            }
        }
        break;
    case 1:
        /* the selection compares gamma with the preamble's own profile noise */
        setup(0, 11, 2, 4, 4);
        for (int r = 0; r < 4; r++)
            standard_set(r, 8, 17);
        sic_setup(1, 4.0 * 139.0 / 3.0 + 4.0);
        sic_exps(0, 0);
        for (int f = 0; f < 4; f++) {
            for (int r = 0; r < 4; r++)
                path_noise[f][r] = 1.0e5;
            add_path(f, 2 * 8 + 5, 7.0 + 0.15 * f, 1.0e9, 0.0, 0, 2);
        }
        evaluate_sic();
        for (int f = 0; f < 4; f++)
            occ.intent &= occ.sel_pre[f][0] == 2 * 8 + 5;
        break;
    case 2: {
        /* a path near the end of a window with a delay error of up to 1/8 bin, and a second
           path one bin later at -6 dB, in the next window. In frequency occasions 0 to 3 the
           path is on the last bin that keeps its peak in the window, in 4 to 7 on the last
           bin of the window, which hands its peak on where it lies within two samples of the
           end. */
        setup(0, 11, 2, 8, 1);
        standard_set(0, 10, 13);
        sic_setup(1, 10.0);
        sic_exps(0, 0);
        for (int f = 0; f < 8; f++) {
            int p = 2 + f % 4;
            int first, count;
            window_bins(p, &first, &count);
            int size = 1 << occ.log2m;
            double end = (double)((occ.len - occ.pre[p].cv) % occ.len + occ.pre[p].ncs) * size / occ.len;
            double error = -0.125 + 0.25 * (f % 4) / 3.0;
            int bin = first + count - 1;
            if (f < 4)
                bin = (int)floor(end - 0.625);
            double pos = bin + error;
            path_noise[f][0] = 1.0e4;
            path_t *t = &paths[f][0][npath[f][0]++];
            t->pos = pos;
            t->amp = sqrt(1.0e9);
            t->leak = 0;
            t = &paths[f][0][npath[f][0]++];
            t->pos = pos + 1.0;
            t->amp = sqrt(0.25e9) * cexp(I * 0.7 * f);
            t->leak = 0;
        }
        evaluate_sic();
        for (int f = 0; f < 8; f++) {
            int p = holder(f);
            int q = p >= 0 ? next_window(p) : -1;
            occ.intent &= p >= 0 && occ.sel_pre[f][0] == p && q >= 0 && !occ.res[f][q].detect &&
                          (f >= 4 || (p == 2 + f % 4 && occ.bare[f][q].detect));
        }
        break;
    }
    case 3:
        /* two preambles of one root 20 dB apart, both selected with K = 2 */
        setup(0, 11, 2, 2, 2);
        standard_set(0, 8, 17);
        standard_set(1, 8, 17);
        sic_setup(2, 8.0);
        sic_exps(2, 0);
        for (int f = 0; f < 2; f++) {
            for (int r = 0; r < 2; r++)
                path_noise[f][r] = 1.0e4;
            add_path(f, 1 + f, 3.2, 1.0e9, 0.2, 0, 0);
            add_path(f, 5, 9.7, 1.0e7, 1.9, 0, 0);
            add_path(f, 8 + 2, 2.5, 2.0e6, 0.0, 0, 1);
        }
        evaluate_sic();
        for (int f = 0; f < 2; f++)
            occ.intent &= occ.sel_pre[f][0] == 1 + f && occ.sel_pre[f][1] == 5;
        break;
    case 4:
        /* noise only in three frequency occasions, one candidate in the fourth */
        setup(0, 11, 2, 4, 2);
        standard_set(0, 8, 17);
        standard_set(1, 8, 17);
        sic_setup(3, 12.0);
        sic_exps(0, 0);
        for (int f = 0; f < 4; f++)
            for (int r = 0; r < 2; r++)
                path_noise[f][r] = 1.0e6;
        add_path(3, 8 + 6, 11.1, 1.0e9, 0.0, 0, 1);
        evaluate_sic();
        for (int f = 0; f < 3; f++)
            occ.intent &= occ.sel_pre[f][0] < 0;
        occ.intent &= occ.sel_pre[3][0] == 8 + 6 && occ.sel_pre[3][1] < 0;
        break;
    case 6: {
        /* a preamble seen only through its alias window is no candidate, and a peak whose
           power equals the gamma level is one */
        setup(0, 11, 2, 2, 1);
        add_pre(0, 0, 13, 1, 40, 0);
        add_pre(0, 13, 13, 0, 0, 0);
        add_pre(0, 26, 13, 0, 0, 0);
        sic_setup(1, 1.0);
        sic_exps(0, 0);
        for (int f = 0; f < 2; f++)
            path_noise[f][0] = 100.0;
        /* the power is stepped until some gamma gives a level equal to the peak */
        uint32_t state = rng_state;
        for (int attempt = 0; attempt < 64; attempt++) {
            npath[0][0] = 0;
            npath[1][0] = 0;
            add_path(0, 0, -40.0 + 4.0, 1.0e6, 0.0, 0, 0);
            add_path(1, 1, 3.3, 1.0e6 * (1.0 + 0.01 * attempt), 0.0, 0, 0);
            occ.gamma = 256;
            rng_state = state;
            evaluate_sic();
            uint64_t level = (uint64_t)occ.peak1[1][1].power << 8;
            uint32_t noise = occ.noise_p1[1][1];
            uint64_t gamma = noise ? (level + noise - 1) / noise : 0;
            if (gamma > 0xffffff || det_gamma_level((uint32_t)gamma, noise) != occ.peak1[1][1].power)
                continue;
            occ.gamma = (uint32_t)gamma;
            rng_state = state;
            evaluate_sic();
            break;
        }
        occ.intent = occ.first[0][0].detect && !occ.peak1[0][0].main && occ.sel_pre[0][0] < 0 &&
                     det_gamma_level(occ.gamma, occ.noise_p1[1][1]) == occ.peak1[1][1].power &&
                     occ.sel_pre[1][0] == 1;
        break;
    }
    case 7: {
        /* the window that holds a peak after the hand-over decides: a peak found near the end
           of an alias window and held by the next preamble's main window is a candidate, one
           found by a main window and held by an alias window is not */
        setup(0, 11, 2, 2, 1);
        add_pre(0, 0, 13, 1, 40, 0);
        add_pre(0, 27, 13, 0, 0, 0);
        add_pre(0, 70, 13, 0, 0, 0);
        add_pre(0, 13, 13, 1, 44, 0);
        sic_setup(1, 4.0);
        sic_exps(0, 0);
        int size = 1 << occ.log2m;
        static const int end_lag[2] = {112, 82};
        for (int f = 0; f < 2; f++) {
            path_noise[f][0] = 1.0e4;
            path_t *t = &paths[f][0][npath[f][0]++];
            t->pos = (double)end_lag[f] * size / occ.len - 0.05;
            t->amp = sqrt(1.0e9);
            t->leak = 0;
        }
        evaluate_sic();
        occ.intent = occ.first[0][1].detect && occ.sel_pre[0][0] == 1 && occ.first[1][3].detect &&
                     !occ.first[1][2].detect && occ.sel_pre[1][0] < 0;
        break;
    }
    default:
        /* the residual is scaled up by the normalisation: every second-search exponent lies
           below the first search's, by up to 9 */
        setup(0, 11, 2, 2, 2);
        standard_set(0, 8, 17);
        standard_set(1, 8, 17);
        sic_setup(2, 8.0);
        for (int f = 0; f < 2; f++)
            for (int r = 0; r < 2; r++) {
                occ.exp[f][r] = 6 + r;
                occ.exp2[f][r] = -2 + f - r;
                path_noise[f][r] = 1.0e3;
            }
        for (int f = 0; f < 2; f++) {
            add_path(f, 3, 5.5, 2.0e9, 0.0, 0, 0);
            add_path(f, 3, 8.5, 1.0e7, 2.0, 0, 0);
            add_path(f, 6, 4.0, 3.0e6, 1.0, 0, 0);
            add_path(f, 8 + 4 + f, 1.2, 5.0e8, 0.5, 0, 1);
        }
        evaluate_sic();
        for (int f = 0; f < 2; f++)
            occ.intent &= occ.sel_pre[f][0] == 3 && occ.sel_pre[f][1] == 8 + 4 + f;
        break;
    }
}

/* one descriptor with K = 4 and three kinds of data, for equal times */
static void sic_timing(int kind)
{
    setup(0, 11, 2, 8, 4);
    for (int r = 0; r < 4; r++)
        for (int v = 0; v < 16; v++)
            add_pre(r, 8 * v, 8, v % 4 == 3 ? 1 : 0, 69, 0);
    sic_setup(4, 4.0);
    sic_exps(0, -1);
    for (int f = 0; f < 8; f++) {
        for (int r = 0; r < 4; r++) {
            path_noise[f][r] = kind == 0 ? 1.0e6 : 1.0e4;
            if (kind == 0)
                continue;
            for (int i = 0; i < (kind == 1 ? 3 : 6); i++) {
                int p = 16 * r + (5 * f + 3 * i + r) % 16;
                add_path(f, p, 7.0 * uniform(), (kind == 1 ? 1.0e8 : 4.0e9) * (1.0 + uniform()),
                         6.0 * uniform(), i == 2, r);
            }
        }
    }
    evaluate_sic();
}

/* A clean preamble of L = 139 with N_cs = 17 ends gap samples before the end of its zone.
   Further in than two samples it keeps its index and delay, closer in it goes to the
   preamble whose window starts there with delay 0. Preambles 3, 4, 6 and 7 keep their
   highest bin inside their own window for every gap up to half a bin. On preambles 1, 2 and
   5 the highest bin can be the first bin of the next window, and the peak must come back. */
static void edge_build(int c)
{
    static const int stay_pre[4] = {3, 4, 6, 7};
    static const int back_pre[3] = {1, 2, 5};
    int fft_log2 = c % 2 ? 12 : 11;
    if (c >= 5) {
        int half = (c - 5) / 2;
        setup(0, fft_log2, 2, 8, 1);
        standard_set(0, 8, 17);
        double seq = (double)(occ.dec << occ.fft_log2) / occ.len;
        for (int f = 0; f < 8; f++) {
            int k = 8 * half + f;
            int v = back_pre[k % 3];
            double gap = 2.5 + 5.0 * k / 15;
            double delay = 17.0 * seq - gap;
            source_t src = {17.0 * v - delay / seq, 1.0e9};
            set_profile(f, 0, f % 3 - 1, &src, 1, 1.0e4);
            occ.truth_pre[f] = v;
            occ.truth_delay[f] = (int)floor(16.0 * delay + 0.5);
        }
    } else if (c == 4) {
        setup(0, fft_log2, 2, 2, 1);
        standard_set(0, 10, 13);
        for (int f = 0; f < 2; f++) {
            source_t src = {104.0 + 13.0 * f, 1.0e9};
            set_profile(f, 0, f, &src, 1, 1.0e3);
            occ.truth_pre[f] = 8 + f;
            occ.truth_delay[f] = 0;
        }
    } else {
        int move = c >= 2;
        int nfo = move ? 7 : 8;
        setup(0, fft_log2, 2, nfo, 1);
        standard_set(0, 8, 17);
        double seq = (double)(occ.dec << occ.fft_log2) / occ.len;
        for (int f = 0; f < nfo; f++) {
            int v = move ? f + 1 : stay_pre[f % 4];
            double gap = move ? 0.25 + 1.25 * f / (nfo - 1) : 2.5 + 5.0 * f / (nfo - 1);
            double delay = 17.0 * seq - gap;
            source_t src = {17.0 * v - delay / seq, 1.0e9};
            set_profile(f, 0, f % 3 - 1, &src, 1, 1.0e4);
            occ.truth_pre[f] = move ? v - 1 : v;
            occ.truth_delay[f] = move ? 0 : (int)floor(16.0 * delay + 0.5);
        }
    }
    evaluate();
    occ.intent = 1;
    for (int f = 0; f < occ.nfo; f++) {
        int count = 0;
        for (int p = 0; p < occ.npre; p++)
            count += occ.res[f][p].detect;
        const det_res_t *r = &occ.res[f][occ.truth_pre[f]];
        occ.intent &= count == 1 && r->detect && abs((int)r->delay - occ.truth_delay[f]) <= 32;
    }
}

/* Every unrestricted N_cs of L = 139 at 30 and 15 kHz and of L = 839 at 1.25 and 5 kHz (both
   decimations), with as many preambles on one root as the table holds, so that the lags
   between the zone of C_v = 0 and that of the last shift belong to no window. Each N_cs runs
   five occasions: the last shift at 16 delays from 0 to 4 samples, other shifts with a weaker
   preamble on the last shift and a plateau, and C_v = 0 at 16 delays over the last half bin
   of its zone. */
static const int gap_ncs[GAP_MODES][GAP_NCS] = {
    {2, 4, 6, 8, 10, 12, 13, 15, 17, 19, 23, 27, 34, 46, 69},
    {2, 4, 6, 8, 10, 12, 13, 15, 17, 19, 23, 27, 34, 46, 69},
    {13, 15, 18, 22, 26, 32, 38, 46, 59, 76, 93, 119, 167, 279, 419},
    {13, 26, 33, 38, 41, 49, 55, 64, 76, 93, 119, 139, 209, 279, 419},
    {13, 26, 33, 38, 41, 49, 55, 64, 76, 93, 119, 139, 209, 279, 419}};
static const int gap_lcode[GAP_MODES] = {0, 0, 2, 2, 2};
static const int gap_fft_log2[GAP_MODES] = {11, 12, 13, 11, 13};
static const int gap_dec[GAP_MODES] = {2, 2, 12, 12, 3};
static const char *gap_modes[GAP_MODES] = {"L 139 at 30 kHz", "L 139 at 15 kHz",
                                           "L 839 at 1.25 kHz", "L 839 at 5 kHz, D 12",
                                           "L 839 at 5 kHz, D 3"};
static const char *gap_parts[GAP_PARTS] = {
    "last shift at 0 to 1.9 samples", "last shift at 2.1 to 4 samples",
    "other shifts, the last 20 dB down and a plateau", "C_v 0 at 1/2 to 9/32 bin before its zone end",
    "C_v 0 at 1/4 to 1/32 bin before its zone end"};

static void gap_name(int c, char *text, size_t size)
{
    if (c >= GAP_SWEEP + GAP_ALIAS) {
        int mode = c - GAP_SWEEP - GAP_ALIAS;
        snprintf(text, size, "gap %s, N_cs %d, the last shift 20 dB below C_v 0", gap_modes[mode],
                 gap_ncs[mode][GAP_NCS - 1]);
        return;
    }
    if (c >= GAP_SWEEP) {
        snprintf(text, size, "gap %s, N_cs %d, alias windows next to lags of no window",
                 c == GAP_SWEEP ? gap_modes[0] : gap_modes[2], c == GAP_SWEEP ? 34 : 76);
        return;
    }
    int config = c / GAP_PARTS;
    snprintf(text, size, "gap %s, N_cs %d, %s", gap_modes[config / GAP_NCS],
             gap_ncs[config / GAP_NCS][config % GAP_NCS], gap_parts[c % GAP_PARTS]);
}

/* samples at 122.88 Msps in one sequence sample and in one bin */
static double sequence_samples(void) { return (double)(occ.dec << occ.fft_log2) / occ.len; }
static double bin_samples(void) { return (double)(occ.dec << occ.fft_log2) / (1 << occ.log2m); }

static void gap_clear(int f)
{
    for (int p = 0; p < DET_MAX_PRE; p++) {
        occ.truth[f][p] = TRUTH_ABSENT;
        occ.tolerance[f][p] = 32;
    }
}

/* a path of preamble p through window kind at delay samples, kept as the truth of its profile */
static source_t gap_source(int f, int p, int kind, double delay, double power)
{
    int offset = kind ? occ.pre[p].alias[kind - 1] : 0;
    source_t src = {(double)(occ.pre[p].cv + offset) - delay / sequence_samples(), power};
    occ.truth[f][p] = (int)floor(16.0 * delay + 0.5);
    return src;
}

static int lag_distance(int a, int b)
{
    int d = abs(a - b) % occ.len;
    return occ.len - d < d ? occ.len - d : d;
}

/* The gap cases take their expected results from the block model, whose detector carries
   the rule for bins of no window. A frequency occasion holds one root. */
static void evaluate_model(void)
{
    static ipr_pre table[DET_MAX_PRE];
    static double power[DET_MAX_BINS];
    ipr_det_ctx ctx;
    memset(&ctx, 0, sizeof ctx);
    ctx.length = occ.len;
    ctx.log2m = occ.log2m;
    ctx.log2n = occ.fft_log2;
    ctx.dec = occ.dec;
    ctx.alpha = occ.alpha;
    ctx.beta = occ.beta;
    ctx.npre = occ.npre;
    ctx.pre = table;
    for (int k = 0; k <= 128; k++)
        ctx.bias[k] = ipr_bias_entry(occ.len, 1 << occ.log2m, k);
    for (int p = 0; p < occ.npre; p++) {
        table[p].root = occ.root[p];
        table[p].cv = occ.pre[p].cv;
        table[p].ncs = occ.pre[p].ncs;
        table[p].nalias = occ.pre[p].nalias;
        table[p].alias[0] = occ.pre[p].alias[0];
        table[p].alias[1] = occ.pre[p].alias[1];
    }
    for (int f = 0; f < occ.nfo; f++) {
        ipr_profile pf;
        ipr_det_result res;
        for (int b = 0; b < (1 << occ.log2m); b++)
            power[b] = occ.bins[f][0][b];
        pf.root_slot = 0;
        pf.exponent = occ.exp[f][0];
        pf.sum = (double)occ.sum[f][0];
        pf.power = power;
        ipr_detect_profile(&ctx, &pf, 1, &res);
        occ.noise[f] = (uint32_t)res.noise;
        occ.fo_exp[f] = occ.exp[f][0];
        for (int p = 0; p < occ.npre; p++) {
            occ.res[f][p].detect = res.det[p];
            occ.res[f][p].delay = (uint32_t)res.delay[p];
            occ.res[f][p].power = (uint32_t)res.power[p];
        }
    }
}

/* Two preambles of N_cs = 34 (76 at L = 839) with one alias window each. The main window
   of preamble 1 and its alias window start after lags of no window, and the main and alias
   windows of preamble 0 end before them. */
static void gap_alias(int c)
{
    int ncs = c == 0 ? 34 : 76;
    setup(c == 0 ? 0 : 2, c == 0 ? 11 : 13, c == 0 ? 2 : 12, 8, 1);
    add_pre(0, 0, ncs, 1, c == 0 ? 69 : 187, 0);
    add_pre(0, ncs, ncs, 1, c == 0 ? 69 : 187, 0);
    double end = ncs * sequence_samples();
    double eighth = bin_samples() / 8;
    static const int pre[8] = {1, 1, 1, 1, 0, 0, 0, 0};
    static const int kind[8] = {1, 1, 0, 0, 0, 0, 1, 1};
    double delay[8] = {0.0, 2.5, 0.0, 2.5, end - 3 * eighth, end - eighth, end - 3 * eighth,
                       end - eighth};
    for (int f = 0; f < 8; f++) {
        gap_clear(f);
        source_t src = gap_source(f, pre[f], kind[f], delay[f], 1.0e9);
        set_profile(f, 0, f % 3 - 1, &src, 1, 1.0e4);
    }
}

/* Bins b_s - 1 and b_s of the last shift's window set equal, on a preamble placed midway
   between them. Only where the window's fractional start lies in the first half of bin
   b_s - 1, so that the delay is positive. */
static int gap_plateau(int f, int last)
{
    int size = 1 << occ.log2m;
    int lag = (occ.len - occ.pre[last].cv) % occ.len;
    double start = (double)lag * size / occ.len;
    int first = (int)ceil(start);
    if (first - start <= 0.5)
        return 0;
    source_t src = gap_source(f, last, 0, (first - 0.5 - start) * bin_samples(), 1.0e9);
    set_profile(f, 0, f % 3 - 1, &src, 1, 1.0e4);
    uint32_t *bins = occ.bins[f][0];
    uint32_t top = bins[first - 1] > bins[first] ? bins[first - 1] : bins[first];
    occ.sum[f][0] += 2 * (uint64_t)top - bins[first - 1] - bins[first];
    bins[first - 1] = top;
    bins[first] = top;
    return 1;
}

/* keeps frequency occasions keep[0 .. n - 1] of a built and evaluated occasion, in that order */
static void gap_keep(const int *keep, int n)
{
    for (int i = 0; i < n; i++) {
        int f = keep[i];
        occ.exp[i][0] = occ.exp[f][0];
        occ.sum[i][0] = occ.sum[f][0];
        memcpy(occ.bins[i][0], occ.bins[f][0], sizeof occ.bins[f][0]);
        memcpy(occ.res[i], occ.res[f], sizeof occ.res[f]);
        memcpy(occ.truth[i], occ.truth[f], sizeof occ.truth[f]);
        memcpy(occ.tolerance[i], occ.tolerance[f], sizeof occ.tolerance[f]);
        occ.noise[i] = occ.noise[f];
        occ.fo_exp[i] = occ.fo_exp[f];
    }
    occ.nfo = n;
}

/* With N_cs = floor(L/2), the last N_cs of every mode, the stronger preamble of a pair is on
   C_v = 0 and its main lobe lands on the last bin of the weaker preamble's window, which the
   detection rule misses. The gap test runs that occasion without the pairs, and the near-far
   gap test runs the pairs alone. */
static void gap_build(int c, int near_far)
{
    if (c >= GAP_SWEEP) {
        gap_alias(c - GAP_SWEEP);
        evaluate_model();
        return;
    }
    int config = c / GAP_PARTS;
    int part = c % GAP_PARTS;
    int mode = config / GAP_NCS;
    int ncs = gap_ncs[mode][config % GAP_NCS];
    setup(gap_lcode[mode], gap_fft_log2[mode], gap_dec[mode], 8, 1);
    int count = occ.len / ncs < DET_MAX_PRE ? occ.len / ncs : DET_MAX_PRE;
    standard_set(0, count, ncs);
    int last = count - 1;

    /* the shift farthest from the last one in lag, for the stronger preamble */
    int far = 0;
    for (int v = 0; v < last; v++)
        if (lag_distance(ncs * v, ncs * last) > lag_distance(ncs * far, ncs * last))
            far = v;
    int others[4] = {0, 1 < last ? 1 : 0, count / 2 < last ? count / 2 : 0, last > 0 ? last - 1 : 0};

    for (int f = 0; f < 8; f++) {
        gap_clear(f);
        source_t src[2];
        int nsrc = 1;
        if (part < 2) {
            src[0] = gap_source(f, last, 0, 4.0 * (8 * part + f) / 15, 1.0e9);
        } else if (part > 2) {
            double before = bin_samples() * (16 - 8 * (part - 3) - f) / 32;
            src[0] = gap_source(f, 0, 0, ncs * sequence_samples() - before, 1.0e9);
        } else if (f < 4) {
            src[0] = gap_source(f, others[f], 0, 2.0 * (f % 2), 1.0e9);
        } else if (f < 7) {
            src[0] = gap_source(f, far, 0, 1.0, 2.0e9);
            src[1] = gap_source(f, last, 0, 1.5 * (f - 4), 2.0e7);
            nsrc = 2;
        } else if (gap_plateau(f, last)) {
            continue;
        } else {
            src[0] = gap_source(f, others[1], 0, 0.5, 1.0e9);
        }
        set_profile(f, 0, f % 3 - 1, src, nsrc, 1.0e4);
    }
    evaluate_model();

    /* The stronger preamble's sidelobes set the noise floor, so the weaker one can lie less
       than 6 dB above T_beta, where the accuracy target does not hold. Its delay is then
       not scored, but it must still be detected. */
    for (int f = 4; part == GAP_PAIR_PART && f < 7; f++) {
        uint64_t level = 4 * (((uint64_t)occ.beta * occ.noise[f]) >> 8);
        if (occ.res[f][last].power < level)
            occ.truth[f][last] = TRUTH_UNSCORED;
    }

    static const int without_pairs[5] = {0, 1, 2, 3, 7};
    static const int pairs[3] = {4, 5, 6};
    if (near_far)
        gap_keep(pairs, 3);
    else if (part == GAP_PAIR_PART && count == 2)
        gap_keep(without_pairs, 5);
}

/* A clean preamble whose highest bin lies on a bin of no window. f is the frequency
   occasion, p the preamble, lag the peak's lag in sequence samples. With a delay of zero or
   more, p must be detected alone within two samples of it. With a bin of zero or more, the
   reference must take the peak there, for p or, when p is negative, for the one preamble it
   detects. */
static void edges_source(int f, int p, double lag, double delay, int bin)
{
    source_t src = {-lag, 1.0e9};
    set_profile(f, 0, f % 3 - 1, &src, 1, 1.0e4);
    occ.truth_pre[f] = delay >= 0.0 ? p : -1;
    occ.truth_delay[f] = delay >= 0.0 ? (int)floor(16.0 * delay + 0.5) : 0;
    occ.truth_bin[f] = bin;
    occ.truth_bin_pre[f] = p;
}

/* lag of preamble p delayed by delay samples at 122.88 Msps */
static double delayed_lag(int p, double delay)
{
    return delay / sequence_samples() - occ.pre[p].cv;
}

/* lag of preamble p whose zone ends gap samples after the peak */
static double lag_before_end(int p, double gap)
{
    return delayed_lag(p, occ.pre[p].ncs * sequence_samples() - gap);
}

static void edges_build(int c)
{
    static const double report[4] = {0.0, 1.0, 2.5, 4.0};
    if (c < 4) {
        /* the report's occasions, one preamble on the last shift */
        setup(0, 11, 2, 1, 1);
        standard_set(0, 4, 34);
        edges_source(0, 3, delayed_lag(3, report[c]), report[c], 68);
    } else if (c == 4) {
        setup(2, 13, 12, 4, 1);
        standard_set(0, 64, 13);
        for (int f = 0; f < 4; f++)
            edges_source(f, 63, delayed_lag(63, report[f]), report[f], 24);
    } else if (c == 5) {
        /* lag 69 starts at bin 128, lags 60 to 68 belong to no window */
        setup(0, 11, 2, 2, 1);
        add_pre(0, 0, 60, 0, 0, 0);
        add_pre(0, 70, 60, 0, 0, 0);
        for (int f = 0; f < 2; f++)
            edges_source(f, 1, delayed_lag(1, f), f, 127);
    } else if (c == 6) {
        /* lag 73 starts at bin 135, bins 111 to 134 belong to no window */
        setup(0, 12, 2, 2, 1);
        add_pre(0, 0, 60, 0, 0, 0);
        add_pre(0, 66, 60, 0, 0, 0);
        for (int f = 0; f < 2; f++)
            edges_source(f, 1, delayed_lag(1, 1.5 * f), 1.5 * f, 134);
    } else if (c == 7) {
        /* the zone of C_v 0 ends at lag 34, at bin 63, and lags 34 to 36 belong to no window */
        static const double gaps[4] = {0.5, 1.0, 1.5, 3.0};
        setup(0, 12, 2, 4, 1);
        standard_set(0, 4, 34);
        for (int f = 0; f < 4; f++)
            edges_source(f, 0, lag_before_end(0, gaps[f]), 34.0 * sequence_samples() - gaps[f], 63);
    } else if (c == 8) {
        /* the window of C_v 69 ends at lag 104, bin 192, which no window starts at */
        static const double gaps[2] = {0.2, 0.4};
        setup(0, 11, 2, 2, 1);
        add_pre(0, 0, 34, 0, 0, 0);
        add_pre(0, 69, 34, 0, 0, 0);
        for (int f = 0; f < 2; f++)
            edges_source(f, 1, lag_before_end(1, gaps[f]), 34.0 * sequence_samples() - gaps[f], 192);
    } else if (c == 9) {
        /* the window at bin 0 after lags 132 to 138, which belong to no window */
        setup(0, 11, 2, 2, 1);
        add_pre(0, 0, 13, 0, 0, 0);
        add_pre(0, 20, 13, 0, 0, 0);
        for (int f = 0; f < 2; f++)
            edges_source(f, 0, -0.3 - 0.1 * f, -1.0, 255);
    } else if (c == 10) {
        /* lag 69 is bin 128 alone, between the windows of N_cs 69 */
        static const double lags[4] = {69.25, 69.4, 69.55, 69.7};
        setup(0, 11, 2, 4, 1);
        standard_set(0, 2, 69);
        for (int f = 0; f < 4; f++)
            edges_source(f, -1, lags[f], -1.0, 128);
    } else if (c == 11) {
        /* lag 100 is bin 123 alone, between windows that end and start there */
        static const double bins[2] = {122.6, 123.0};
        setup(2, 13, 12, 2, 1);
        add_pre(0, 0, 100, 0, 0, 0);
        add_pre(0, 738, 100, 0, 0, 0);
        for (int f = 0; f < 2; f++)
            edges_source(f, -1, bins[f] * occ.len / 1024.0, -1.0, 123);
    } else if (c == 13) {
        /* lag 138 is bin 255 alone, between the window of C_v 70 and the window at bin 0 */
        static const double lags[4] = {138.2, 138.35, 138.5, 138.65};
        setup(0, 11, 2, 4, 1);
        add_pre(0, 0, 69, 0, 0, 0);
        add_pre(0, 70, 69, 0, 0, 0);
        for (int f = 0; f < 4; f++)
            edges_source(f, -1, lags[f], -1.0, 255);
    } else if (c == 14) {
        /* both windows start at bin 0, the shorter ends at bin 56, where the longer stops */
        setup(0, 11, 2, 2, 1);
        add_pre(0, 0, 30, 0, 0, 0);
        add_pre(0, 0, 40, 0, 0, 0);
        for (int f = 0; f < 2; f++)
            edges_source(f, 0, 30.2 + 0.15 * f, -1.0, 56);
    } else if (c == 15) {
        /* the window of N = L at bin 0 stops at bin 128, and bins 183 to 255 lie in no window */
        setup(0, 11, 2, 2, 1);
        add_pre(0, 0, 0, 0, 0, 0);
        add_pre(0, 70, 30, 0, 0, 0);
        edges_source(0, 0, -0.35, -1.0, 255);
        edges_source(1, 1, 99.15, -1.0, 183);
    } else {
        /* the zone of C_v 0 ends at lag 13, bin 16, and lags 13 to 19 belong to no window */
        static const double gaps[4] = {29.0, 24.0, 17.0, 10.0};
        setup(2, 13, 12, 4, 1);
        standard_set(0, 64, 13);
        for (int f = 0; f < 4; f++)
            edges_source(f, 0, lag_before_end(0, gaps[f]), 13.0 * sequence_samples() - gaps[f], -1);
    }
    evaluate();

    /* one detection in each frequency occasion, at the truth and on the intended bin */
    occ.intent = 1;
    for (int f = 0; f < occ.nfo; f++) {
        int count = 0, found = -1;
        for (int p = 0; p < occ.npre; p++) {
            count += occ.res[f][p].detect;
            if (occ.res[f][p].detect)
                found = p;
        }
        int held = occ.truth_bin_pre[f] >= 0 ? occ.truth_bin_pre[f] : found;
        occ.intent &= count == 1;
        if (occ.truth_pre[f] >= 0) {
            const det_res_t *r = &occ.res[f][occ.truth_pre[f]];
            occ.intent &= r->detect && abs((int)r->delay - occ.truth_delay[f]) <= 32;
        }
        if (occ.truth_bin[f] >= 0)
            occ.intent &= held >= 0 && occ.res[f][held].detect &&
                          occ.peak_bin[f][held] == occ.truth_bin[f];
    }
}

/* Neighbouring shifts on one root, for every unrestricted N_cs of the gap cases. A strong
   preamble is undelayed or 4 samples before the end of its zone. A weaker one, 6, 15 or 20 dB
   down at eight delays across its own zone, sits on the shift whose window ends where the
   strong zone starts or on the shift whose window follows that zone. Across the lags of no
   window the pair is C_v = 0 and the last shift, elsewhere the strong shift steps through the
   table from one profile to the next. */
static const double near_levels[3] = {6.0, 15.0, 20.0};

/* mid-zone pairs at L = 139 and 30 kHz: N_cs, strong and weak shift, the weak delay in samples
   and its level in dB below the strong one */
static const int near_mid_zone_ncs[NEAR_MID_ZONE] = {69, 34, 23};
static const double near_mid_zone_pairs[NEAR_MID_ZONE][8][4] = {
    {{0, 69, 740, 15}, {0, 69, 820, 15}, {0, 69, 900, 15}, {0, 69, 980, 15},
     {0, 69, 740, 20}, {0, 69, 980, 20}, {0, 69, 740, 6}, {0, 69, 980, 6}},
    {{0, 34, 330, 15}, {0, 34, 430, 15}, {0, 34, 330, 6}, {0, 34, 430, 6},
     {34, 68, 390, 20}, {34, 68, 440, 20}, {34, 68, 390, 15}, {34, 68, 440, 6}},
    {{46, 69, 230, 15}, {46, 69, 250, 15}, {46, 69, 270, 15}, {46, 69, 230, 20},
     {46, 69, 270, 20}, {46, 69, 230, 6}, {46, 69, 270, 6}, {46, 69, 250, 20}}};

static const char *near_shaped_names[NEAR_SHAPED] = {
    "near L 139 at 30 kHz, N_cs 34, local maxima at quarter edges beside a higher bin that is none",
    "near L 139 at 30 kHz, N_cs 34, steps to bins of no window, plateaus where windows meet and ties",
    "near L 139 at 30 kHz, N_cs 69, bin M - 1 next to bin 0 and a one-bin gap",
    "near L 139 at 30 kHz, a window of N = L"};

static void near_name(int c, char *text, size_t size)
{
    if (c >= NEAR_SWEEP + NEAR_SHAPED + NEAR_RANDOM) {
        int r = c - NEAR_SWEEP - NEAR_SHAPED - NEAR_RANDOM;
        snprintf(text, size, "near L 139 at 30 kHz, N_cs %d, the weaker preamble mid-zone on the next shift",
                 near_mid_zone_ncs[r]);
        return;
    }
    if (c >= NEAR_SWEEP + NEAR_SHAPED) {
        int r = c - NEAR_SWEEP - NEAR_SHAPED;
        snprintf(text, size, "near %s, random tables and profiles of few levels, set %d",
                 r < 8 ? gap_modes[0] : gap_modes[2], r);
        return;
    }
    if (c >= NEAR_SWEEP) {
        snprintf(text, size, "%s", near_shaped_names[c - NEAR_SWEEP]);
        return;
    }
    int config = c / NEAR_SIDES;
    int side = c % NEAR_SIDES;
    int mode = config / GAP_NCS;
    snprintf(text, size, "near %s, N_cs %d, the strong preamble %s, the weaker in the window %s%s",
             gap_modes[mode], gap_ncs[mode][config % GAP_NCS],
             side & 2 ? "at the end of its zone" : "undelayed",
             side & 4 ? "after its zone" : "ending at its zone",
             side & 1 ? ", across lags of no window" : "");
}

static source_t near_sources[MAX_FO][2];
static int near_strong[MAX_FO];
static int near_weak[MAX_FO];

static int local_max(const uint32_t *bins, int b)
{
    int size = 1 << occ.log2m;
    uint32_t c = bins[b & (size - 1)];
    return c > bins[(b - 1) & (size - 1)] && c >= bins[(b + 1) & (size - 1)];
}

/* the highest local maximum within one bin of a source's position, other than skip, or -1 */
static int source_peak(const uint32_t *bins, const source_t *src, int skip)
{
    int size = 1 << occ.log2m;
    double lag = fmod(-src->shift + 4.0 * occ.len, (double)occ.len);
    int centre = (int)floor(lag * size / occ.len + 0.5);
    int best = -1;
    for (int d = -1; d <= 1; d++) {
        int b = (centre + d) & (size - 1);
        if (b != skip && local_max(bins, b) && (best < 0 || bins[b] > bins[best]))
            best = b;
    }
    return best;
}

/* The weaker preamble must be detected at its own index wherever its peak lies above T_beta
   and outside the leakage mask of the stronger one, within half a bin of its delay. Two
   samples are asked for from 4 T_beta up and where the stronger preamble's sidelobe envelope
   P/(pi x)^2 lies 30 dB below the weaker peak, because a sidelobe nearer than that moves the
   interpolated position by more than two samples at 1.25 kHz. Peaks less than two lags apart
   share a main lobe, and neither preamble is then scored. */
static void near_truth(int f)
{
    const source_t *src = near_sources[f];
    int strong = near_strong[f];
    int weak = near_weak[f];
    const uint32_t *bins = occ.bins[f][0];
    int size = 1 << occ.log2m;
    uint64_t t_beta = ((uint64_t)occ.beta * occ.noise[f]) >> 8;
    int top = source_peak(bins, &src[0], -1);
    int low = source_peak(bins, &src[1], top);
    int x = 0;
    if (top >= 0 && low >= 0) {
        int dist = abs(low - top);
        if (size - dist < dist)
            dist = size - dist;
        x = (int)(((int64_t)dist * occ.len) >> occ.log2m);
    }
    if (x < 2) {
        occ.truth[f][strong] = TRUTH_FREE;
        occ.truth[f][weak] = TRUTH_FREE;
        return;
    }
    uint64_t level = ((uint64_t)bins[top] * (uint64_t)det_mask(x)) >> 16;
    double envelope = bins[top] / ((M_PI * x) * (M_PI * x));
    if (bins[low] <= t_beta || bins[low] < level)
        occ.truth[f][weak] = TRUTH_FREE;
    else if (bins[low] < 4 * t_beta || bins[low] < 1000.0 * envelope)
        occ.tolerance[f][weak] = (int)(8.0 * bin_samples() * 16.0);
}

/* preambles strong and weak of profile f, sent strong_delay and weak_delay samples late */
static void near_profile(int f, int strong, double strong_delay, int weak, double weak_delay, double down)
{
    source_t src[2];
    gap_clear(f);
    src[0] = gap_source(f, strong, 0, strong_delay, 1.0e9);
    src[1] = gap_source(f, weak, 0, weak_delay, 1.0e9 * pow(10.0, -down / 10.0));
    set_profile(f, 0, f % 3 - 1, src, 2, 1.0e4);
    near_sources[f][0] = src[0];
    near_sources[f][1] = src[1];
    near_strong[f] = strong;
    near_weak[f] = weak;
}

static void near_pair(int c)
{
    int config = c / NEAR_SIDES;
    int side = c % NEAR_SIDES;
    int mode = config / GAP_NCS;
    int ncs = gap_ncs[mode][config % GAP_NCS];
    setup(gap_lcode[mode], gap_fft_log2[mode], gap_dec[mode], 8, 1);
    int count = occ.len / ncs < DET_MAX_PRE ? occ.len / ncs : DET_MAX_PRE;
    standard_set(0, count, ncs);
    int after = side & 4;
    double zone = ncs * sequence_samples();
    for (int f = 0; f < 8; f++) {
        int strong = after ? 0 : count - 1;
        if (!(side & 1))
            strong = (after ? 1 : 0) + f * (count - 1) / 8;
        int weak = after ? (strong + count - 1) % count : (strong + 1) % count;
        near_profile(f, strong, side & 2 ? zone - 4.0 : 0.0, weak, zone * (f + 0.5) / 8,
                     near_levels[f % 3]);
    }
    evaluate();
    for (int f = 0; f < 8; f++)
        near_truth(f);
    occ.intent = 1;
}

static void near_mid_zone(int r)
{
    int ncs = near_mid_zone_ncs[r];
    setup(0, 11, 2, 8, 1);
    standard_set(0, occ.len / ncs, ncs);
    for (int f = 0; f < 8; f++) {
        const double *pair = near_mid_zone_pairs[r][f];
        near_profile(f, (int)pair[0] / ncs, 0.0, (int)pair[1] / ncs, pair[2], pair[3]);
    }
    evaluate();
    for (int f = 0; f < 8; f++)
        near_truth(f);
    occ.intent = 1;
}

/* shaped profiles: a floor of 1000 with the listed bins set */
static void shape(int f, const int *list)
{
    int size = 1 << occ.log2m;
    uint32_t *bins = occ.bins[f][0];
    for (int b = 0; b < size; b++)
        bins[b] = 1000;
    for (int i = 0; list[i] >= 0; i += 2)
        bins[list[i]] = (uint32_t)list[i + 1];
    occ.exp[f][0] = f % 3 - 1;
    occ.sum[f][0] = 0;
    for (int b = 0; b < size; b++)
        occ.sum[f][0] += bins[b];
}

/* the reference must detect preamble p with its strongest peak on bin, or not detect p when
   bin is negative; p negative asks for some preamble with its peak on bin */
#define NEAR_EXPECT 3
static int expect_pre[MAX_FO][NEAR_EXPECT];
static int expect_bin[MAX_FO][NEAR_EXPECT];

static void expect(int f, int p, int bin)
{
    for (int i = 0; i < NEAR_EXPECT; i++) {
        if (expect_bin[f][i] == -2) {
            expect_pre[f][i] = p;
            expect_bin[f][i] = bin;
            return;
        }
    }
}

static int expectations_met(void)
{
    int met = 1;
    for (int f = 0; f < occ.nfo; f++) {
        for (int i = 0; i < NEAR_EXPECT && expect_bin[f][i] != -2; i++) {
            int p = expect_pre[f][i], bin = expect_bin[f][i];
            if (p < 0) {
                int held = 0;
                for (int q = 0; q < occ.npre; q++)
                    held |= occ.res[f][q].detect && occ.peak_bin[f][q] == bin;
                met &= held;
            } else if (bin < 0) {
                met &= !occ.res[f][p].detect;
            } else {
                met &= occ.res[f][p].detect && occ.peak_bin[f][p] == bin;
            }
        }
    }
    return met;
}

/* bin, power pairs of each shaped profile, ended by -1 */
static const int shaped_34[8][40] = {
    /* local maximum on 127, the last bin of quarter 1, below a slope into the next window */
    {126, 100000, 127, 400000, 128, 200000, 129, 300000, 130, 600000, 131, 1000000, 132, 600000, -1},
    /* local maximum on 128, the first bin of quarter 2 */
    {127, 200000, 128, 500000, 129, 300000, 130, 600000, 131, 1000000, 132, 600000, -1},
    /* local maximum on 191 equal to bin 192, below a slope into the next window */
    {190, 100000, 191, 500000, 192, 500000, 193, 600000, 194, 1000000, 195, 600000, -1},
    /* bin 192 one above bin 191 */
    {190, 100000, 191, 500000, 192, 500001, 193, 200000, 194, 1000000, 195, 600000, -1},
    /* plateau of bins 255 and 0 */
    {254, 100000, 255, 800000, 0, 800000, 1, 100000, -1},
    /* bin 255 on the main lobe of bin 0, local maximum on 220 */
    {220, 100000, 254, 100000, 255, 400000, 0, 1000000, 1, 400000, -1},
    /* end bin 63 below bin 64 */
    {62, 300000, 63, 500000, 64, 1000000, 65, 200000, 30, 200000, 58, 2000, 59, 10000, 60, 50000,
     61, 100000, -1},
    /* bin 68 below bin 67 */
    {66, 200000, 67, 1000000, 68, 500000, 69, 300000, 70, 100000, 71, 10000, 100, 200000, -1}};

static const int shaped_steps[8][40] = {
    /* C_v 0 rises to its end bin 63, the last bin of quarter 0 */
    {58, 2000, 59, 4000, 60, 10000, 61, 30000, 62, 100000, 63, 1000000, 64, 200000, -1},
    /* C_v 102 falls from its first bin, after a peak on bin 68 */
    {67, 200000, 68, 1000000, 69, 100000, 70, 30000, 71, 10000, 72, 4000, 73, 2000, -1},
    /* bins 68 and 69 equal */
    {67, 200000, 68, 1000000, 69, 1000000, 70, 200000, -1},
    /* bins 62 and 63 equal */
    {61, 200000, 62, 1000000, 63, 1000000, 64, 200000, -1},
    /* plateau of bins 193 and 194, where C_v 68 ends and C_v 34 starts */
    {192, 200000, 193, 1000000, 194, 1000000, 195, 200000, -1},
    /* plateau of bins 191 to 193 across a quarter edge */
    {190, 200000, 191, 1000000, 192, 1000000, 193, 1000000, 194, 200000, -1},
    /* equal maxima on bins 140 and 192 of C_v 68 */
    {140, 500000, 192, 500000, -1},
    /* plateau of bins 128 and 129 */
    {127, 200000, 128, 1000000, 129, 1000000, 130, 200000, -1}};

static const int shaped_69[8][40] = {
    /* bin 0 on top, bin 255 on its main lobe, local maximum on 180 */
    {180, 100000, 253, 1000, 254, 100000, 255, 400000, 0, 1000000, 1, 400000, -1},
    /* bin 255 on top, bin 0 lower */
    {254, 200000, 255, 1000000, 0, 500000, 1, 100000, -1},
    /* peak on bin 128 between the windows */
    {127, 300000, 128, 1000000, 129, 300000, -1},
    /* the same with a smaller local maximum in each window */
    {60, 100000, 200, 100000, 127, 300000, 128, 1000000, 129, 300000, -1},
    /* bin 128 on the main lobe of bin 129, the first bin of C_v 69 */
    {127, 200000, 128, 500000, 129, 1000000, 130, 300000, 70, 100000, -1},
    /* bins 127 and 128 rising to bin 129 */
    {126, 100000, 127, 300000, 128, 500000, 129, 1000000, 130, 200000, 40, 100000, -1},
    /* bins 127 and 128 equal */
    {126, 100000, 127, 1000000, 128, 1000000, 129, 100000, -1},
    /* bins 128 and 129 equal */
    {127, 100000, 128, 1000000, 129, 1000000, 130, 100000, -1}};

static const int shaped_whole[4][40] = {
    /* plateau of bins 255 and 0 across the window's first bin */
    {254, 200000, 255, 1000000, 0, 1000000, 1, 200000, -1},
    {100, 1000000, 200, 300000, -1},
    {62, 200000, 63, 1000000, 64, 1000000, 65, 200000, -1},
    {191, 999999, 192, 1000000, 193, 200000, -1}};

/* The expected peaks follow from the rule of Detection, Peaks: a window whose highest bin,
   after a step to a bin of no window, is no local maximum gives no peak. */
static void near_shaped(int c)
{
    setup(0, 11, 2, 8, 1);
    for (int f = 0; f < MAX_FO; f++)
        for (int i = 0; i < NEAR_EXPECT; i++)
            expect_bin[f][i] = -2;
    switch (c) {
    case 0:
        /* C_v 0 in bins 0 to 62, lags 34 to 36 in bins 63 to 68 of no window, C_v 102 in 69 to
           130, C_v 68 in 131 to 193 and C_v 34 in 194 to 255 */
        standard_set(0, 4, 34);
        for (int f = 0; f < 8; f++)
            shape(f, shaped_34[f]);
        expect(0, 3, -1);
        expect(0, 2, 131);
        expect(1, 3, -1);
        expect(2, 2, -1);
        expect(2, 1, 194);
        expect(3, 2, 192);
        expect(4, 1, 255);
        expect(4, 0, -1);
        expect(5, 1, -1);
        expect(5, 0, 0);
        expect(6, 0, -1);
        expect(7, 3, -1);
        break;
    case 1:
        standard_set(0, 4, 34);
        for (int f = 0; f < 8; f++)
            shape(f, shaped_steps[f]);
        expect(0, 0, 63);
        expect(1, 3, 68);
        expect(2, 3, 68);
        expect(3, 0, 62);
        expect(4, 1, 193);
        expect(4, 2, -1);
        expect(5, 2, 191);
        expect(5, 1, -1);
        expect(6, 2, 140);
        expect(7, 3, 128);
        break;
    case 2:
        /* C_v 0 in bins 0 to 127, lag 69 alone in bin 128, C_v 69 in bins 129 to 255 */
        standard_set(0, 2, 69);
        for (int f = 0; f < 8; f++)
            shape(f, shaped_69[f]);
        expect(0, 0, 0);
        expect(0, 1, -1);
        expect(1, 1, 255);
        expect(1, 0, -1);
        expect(2, -1, 128);
        expect(3, -1, 128);
        expect(4, 0, -1);
        expect(4, 1, 129);
        expect(5, 0, -1);
        expect(5, 1, 129);
        expect(6, 0, 127);
        expect(6, 1, -1);
        expect(7, -1, 128);
        break;
    default:
        add_pre(0, 0, 0, 0, 0, 0);
        occ.nfo = 4;
        for (int f = 0; f < 4; f++)
            shape(f, shaped_whole[f]);
        expect(0, 0, -1);
        expect(1, 0, 100);
        expect(2, 0, 63);
        expect(3, 0, 192);
        break;
    }
    evaluate();
    for (int f = 0; f < occ.nfo; f++)
        for (int p = 0; p < DET_MAX_PRE; p++)
            occ.truth[f][p] = TRUTH_FREE;
    occ.intent = expectations_met();
}

/* Random tables of one N_cs with some shifts left out, and profiles whose bins take a few
   levels, so that plateaus and equal neighbours are frequent. Half of the shapes sit on a
   first bin, an end bin or a quarter edge. */
static void near_random(int r)
{
    static const uint32_t levels[6] = {50000, 100000, 100000, 300000, 1000000, 1000000};
    int mode = r < 8 ? 0 : 2;
    setup(gap_lcode[mode], gap_fft_log2[mode], gap_dec[mode], 8, 1);
    int ncs = gap_ncs[mode][(int)(uniform() * GAP_NCS)];
    int count = occ.len / ncs < DET_MAX_PRE ? occ.len / ncs : DET_MAX_PRE;
    for (int v = 0; v < count; v++)
        if (v == 0 || uniform() < 0.75)
            add_pre(0, ncs * v, ncs, 0, 0, 0);

    int size = 1 << occ.log2m;
    int edges[2 * DET_MAX_PRE + 8];
    int nedge = 0;
    for (int p = 0; p < occ.npre; p++) {
        int first, bins;
        window_bins(p, &first, &bins);
        edges[nedge++] = first;
        edges[nedge++] = (first + bins) & (size - 1);
    }
    for (int q = 0; q < 4; q++) {
        edges[nedge++] = q * size / 4;
        edges[nedge++] = (q * size / 4 - 1) & (size - 1);
    }

    for (int f = 0; f < 8; f++) {
        uint32_t *bins = occ.bins[f][0];
        for (int b = 0; b < size; b++)
            bins[b] = uniform() < 0.8 ? 1000 : 2000;
        for (int i = 0; i < 24; i++) {
            int centre = i % 2 ? (int)(uniform() * size) : edges[(int)(uniform() * nedge)];
            centre += (int)(uniform() * 3) - 1;
            for (int d = -1; d <= 1; d++)
                if (uniform() < 0.8)
                    bins[(centre + d) & (size - 1)] = levels[(int)(uniform() * 6)];
        }
        occ.exp[f][0] = f % 3 - 1;
        occ.sum[f][0] = 0;
        for (int b = 0; b < size; b++)
            occ.sum[f][0] += bins[b];
    }
    evaluate();
    for (int f = 0; f < occ.nfo; f++)
        for (int p = 0; p < DET_MAX_PRE; p++)
            occ.truth[f][p] = TRUTH_FREE;
    occ.intent = 1;
}

static void near_build(int c)
{
    if (c < NEAR_SWEEP)
        near_pair(c);
    else if (c < NEAR_SWEEP + NEAR_SHAPED)
        near_shaped(c - NEAR_SWEEP);
    else if (c < NEAR_SWEEP + NEAR_SHAPED + NEAR_RANDOM)
        near_random(c - NEAR_SWEEP - NEAR_SHAPED);
    else
        near_mid_zone(c - NEAR_SWEEP - NEAR_SHAPED - NEAR_RANDOM);
}

int tb_truth(int fo, int p)
{
    if (fo < 0 || fo >= MAX_FO || p < 0 || p >= DET_MAX_PRE)
        return TRUTH_ABSENT;
    return occ.truth[fo][p];
}

int tb_truth_tolerance(int fo, int p)
{
    if (fo < 0 || fo >= MAX_FO || p < 0 || p >= DET_MAX_PRE)
        return 32;
    return occ.tolerance[fo][p];
}

int tb_truth_pre(int fo) { return occ.truth_pre[fo]; }
int tb_truth_delay(int fo) { return occ.truth_delay[fo]; }

void tb_build(int s, int seed)
{
    rng_state = 12345u + 7919u * (uint32_t)seed + 104729u * (uint32_t)s;
    occ.k = 0;
    occ.pass = 0;
    if (s >= SC_NEAR_SHIFT) {
        near_build(s - SC_NEAR_SHIFT);
        return;
    }
    if (s >= SC_GAP_EDGES) {
        edges_build(s - SC_GAP_EDGES);
        return;
    }
    if (s >= SC_NEAR_FAR) {
        int c = ((s - SC_NEAR_FAR) * GAP_NCS + GAP_NCS - 1) * GAP_PARTS + GAP_PAIR_PART;
        /* seeded as the gap test's occasion, so the profiles are the same */
        rng_state = 12345u + 7919u * (uint32_t)seed + 104729u * (uint32_t)(SC_GAP + c);
        gap_build(c, 1);
        return;
    }
    if (s >= SC_GAP) {
        gap_build(s - SC_GAP, 0);
        return;
    }
    if (s >= SC_EDGE) {
        edge_build(s - SC_EDGE);
        return;
    }
    if (s >= SC_SIC_TIMING) {
        sic_timing(s - SC_SIC_TIMING);
        return;
    }
    if (s >= SC_SIC) {
        sic_build(s - SC_SIC);
        return;
    }
    if (s >= SC_MARGIN) {
        margin_descriptor(s - SC_MARGIN);
        timing_data(KIND_PEAKS);
    } else if (s >= SC_TIMING) {
        timing_descriptor((s - SC_TIMING) / KINDS);
        timing_data((s - SC_TIMING) % KINDS);
    } else if (s < 10) {
        setup(0, 11, 2, 1, 1);
        standard_set(0, 10, 13);
        source_t src = {13.0 * s, 1.0e9};
        set_profile(0, 0, 0, &src, 1, 0.0);
    } else if (s == SC_CV104) {
        setup(0, 11, 2, 1, 1);
        standard_set(0, 10, 13);
        source_t src = {104.0, 1.0e9};
        set_profile(0, 0, 3, &src, 1, 1.0e3);
    } else if (s == SC_STRADDLE) {
        setup(0, 11, 2, 1, 1);
        standard_set(0, 10, 13);
        source_t src = {26.0 - 12.3, 1.0e9};
        set_profile(0, 0, 0, &src, 1, 1.0e5);
    } else if (s == SC_WHOLE) {
        setup(0, 11, 2, 1, 1);
        add_pre(0, 0, 0, 0, 0, 0);
        source_t src = {-50.0, 1.0e9};
        set_profile(0, 0, 0, &src, 1, 1.0e5);
    } else if (s == SC_TWO_USERS) {
        setup(0, 11, 2, 1, 1);
        standard_set(0, 10, 13);
        source_t src[2] = {{13.0 - 3.0, 1.0e9}, {78.0 - 5.0, 1.0e7}};
        set_profile(0, 0, 0, src, 2, 1.0e4);
    } else if (s == SC_ALIAS) {
        setup(0, 11, 2, 2, 1);
        add_pre(0, 0, 13, 1, 40, 0);
        add_pre(0, 13, 13, 2, 60, 100);
        source_t src = {40.0 - 4.0, 1.0e9};
        set_profile(0, 0, 0, &src, 1, 1.0e5);
        source_t other = {13.0 + 100.0 - 2.5, 1.0e9};
        set_profile(1, 0, 1, &other, 1, 1.0e5);
    } else if (s == SC_NOISE) {
        setup(0, 11, 2, 4, 1);
        standard_set(0, 10, 13);
        for (int f = 0; f < 4; f++)
            set_profile(f, 0, f - 1, NULL, 0, 1.0e6);
    } else if (s == SC_MULTI) {
        setup(0, 11, 3, 3, 3);
        standard_set(0, 5, 27);
        standard_set(1, 4, 34);
        standard_set(2, 6, 23);
        for (int f = 0; f < 3; f++) {
            for (int r = 0; r < 3; r++) {
                int ncs = r == 0 ? 27 : r == 1 ? 34 : 23;
                int v = (f + 2 * r) % 4;
                source_t src[2] = {{(double)ncs * v - 9.0 * uniform(), 1.0e9 * (1 + r)},
                                   {(double)ncs * ((v + 2) % 4) - 5.0 * uniform(), 2.0e8}};
                set_profile(f, r, (f * 3 + r) % 5 - 2, src, 2, 1.0e5);
            }
        }
    } else if (s == SC_L571 || s == SC_L839 || s == SC_L1151) {
        int lcode = s - SC_L571 + 1;
        static const int fftl[3] = {11, 11, 12};
        static const int decs[3] = {2, 12, 2};
        setup(lcode, fftl[lcode - 1], decs[lcode - 1], 2, 1);
        int ncs = occ.len / 8;
        standard_set(0, 8, ncs);
        for (int f = 0; f < 2; f++) {
            int v = (3 * f + s) % 8;
            source_t src = {(double)ncs * v - 7.25, 1.0e9};
            set_profile(f, 0, f, &src, 1, 1.0e5);
        }
    } else if (s == SC_MOVE) {
        /* peaks near the end of their window: within two samples of it they move to the next
           window, further in they stay */
        setup(0, 11, 2, 4, 1);
        standard_set(0, 10, 13);
        static const double late[4] = {12.85, 12.7, 12.95, 12.6};
        for (int f = 0; f < 4; f++) {
            source_t src = {26.0 + 13.0 * f - late[f], 1.0e9};
            set_profile(f, 0, 0, &src, 1, 1.0e4);
        }
    } else if (s == SC_PLATEAU) {
        /* equal neighbours: the first bin of a plateau is the peak, a flat top elsewhere is not */
        setup(0, 11, 2, 3, 1);
        standard_set(0, 10, 13);
        for (int f = 0; f < 3; f++) {
            source_t src = {13.0 * (f + 1) - 4.0, 1.0e9};
            set_profile(f, 0, 0, &src, 1, 1.0e4);
            uint32_t *bins = occ.bins[f][0];
            int size = 1 << occ.log2m, top = 0;
            for (int b = 1; b < size; b++)
                if (bins[b] > bins[top])
                    top = b;
            int other = f == 1 ? (top - 1) & (size - 1) : (top + 1) & (size - 1);
            bins[other] = bins[top];
            if (f == 2)
                bins[(top + 41) & (size - 1)] = bins[(top + 40) & (size - 1)];
            occ.sum[f][0] = 0;
            for (int b = 0; b < size; b++)
                occ.sum[f][0] += bins[b];
        }
    } else if (s == SC_OVERLAP) {
        /* overlapping and coinciding windows are cut at the next boundary */
        setup(0, 11, 2, 3, 1);
        add_pre(0, 0, 13, 1, 7, 0);
        add_pre(0, 13, 20, 0, 0, 0);
        add_pre(0, 13, 9, 2, 50, 126);
        add_pre(0, 80, 0, 0, 0, 0);
        static const double shifts[3] = {7.0 - 2.0, 13.0 - 6.5, 80.0 - 30.0};
        for (int f = 0; f < 3; f++) {
            source_t src[2] = {{shifts[f], 1.0e9}, {shifts[(f + 1) % 3] - 3.3, 3.0e8}};
            set_profile(f, 0, f, src, 2, 1.0e4);
        }
    } else if (s == SC_GRID) {
        setup(0, 11, 2, 8, 4);
        for (int r = 0; r < 4; r++)
            standard_set(r, 16, 8);
        for (int f = 0; f < 8; f++) {
            for (int r = 0; r < 4; r++) {
                int v = (3 * f + 5 * r) % 16;
                source_t src[2] = {{8.0 * v - 7.0 * uniform(), 1.0e9 * (1.0 + uniform())},
                                   {8.0 * ((v + 7) % 16) - 7.0 * uniform(), 1.0e8}};
                set_profile(f, r, (f + 2 * r) % 4 - 1, src, 2, 1.0e5);
            }
        }
    } else if (s == SC_LAST_ROOT) {
        setup(0, 11, 2, 2, 4);
        standard_set(3, 64, 2);
        for (int f = 0; f < 2; f++) {
            for (int r = 0; r < 4; r++) {
                source_t src[3] = {{2.0 * (5 + 9 * f + r) - 1.5 * uniform(), 1.0e9},
                                   {2.0 * (30 + r) - 1.5 * uniform(), 3.0e8},
                                   {2.0 * (50 - f) - 1.5 * uniform(), 1.0e9}};
                set_profile(f, r, r % 2, src, 3, 1.0e4);
            }
        }
    } else if (s >= SC_RATE) {
        /* two frequency occasions of eight roots with eight preambles each */
        int lcode = s - SC_RATE;
        static const int fftl[4] = {11, 11, 13, 12};
        static const int decs[4] = {2, 2, 12, 2};
        setup(lcode, fftl[lcode], decs[lcode], 2, 8);
        int per_root = 8;
        int ncs = occ.len / per_root;
        for (int r = 0; r < 8; r++)
            standard_set(r, per_root, ncs);
        for (int f = 0; f < 2; f++) {
            for (int r = 0; r < 8; r++) {
                int v = (f + 3 * r) % per_root;
                source_t src = {(double)ncs * v - 0.4 * ncs * uniform(), 1.0e9};
                set_profile(f, r, (f + r) % 3, &src, 1, 1.0e5);
            }
        }
    } else if (s == SC_SAME_PRE) {
        /* consecutive peaks held by one preamble, the stronger first, then the stronger last */
        setup(0, 11, 2, 2, 1);
        add_pre(0, 0, 13, 2, 40, 80);
        add_pre(0, 13, 13, 0, 0, 0);
        source_t first[3] = {{-2.0, 1.0e9}, {40.0 - 3.0, 5.0e8}, {80.0 - 5.0, 2.0e8}};
        set_profile(0, 0, 0, first, 3, 1.0e4);
        source_t last[3] = {{-2.0, 2.0e8}, {40.0 - 3.0, 5.0e8}, {80.0 - 5.0, 1.0e9}};
        set_profile(1, 0, 0, last, 3, 1.0e4);
    } else if (s == SC_FINE) {
        /* format 0: one bin is 96 samples, delays on a fine grid of the interpolation */
        setup(2, 13, 12, 8, 1);
        standard_set(0, 7, 119);
        for (int f = 0; f < 8; f++) {
            double samples = 5.0 * f + 40.0 * uniform();
            double shift = samples * occ.len / (double)(occ.dec << occ.fft_log2);
            source_t src[2] = {{119.0 * (f % 7) - shift, 1.0e9},
                               {119.0 * ((f + 3) % 7) - 3.0 * uniform(), 1.0e8 * (1.0 + uniform())}};
            set_profile(f, 0, f % 3, src, 2, 1.0e5);
        }
    } else {
        setup(0, 11, 2, 8, 1);
        standard_set(0, 10, 13);
        for (int f = 0; f < 8; f++) {
            source_t src = {13.0 * f - 10.0 * uniform(), 1.0e9};
            set_profile(f, 0, 0, &src, 1, 1.0e5);
        }
    }
    evaluate();
}

int tb_lcode(void) { return occ.lcode; }
int tb_log2m(void) { return occ.log2m; }
int tb_fft_log2(void) { return occ.fft_log2; }
int tb_dec_code(void) { return occ.dec == 1 ? 0 : occ.dec == 2 ? 1 : occ.dec == 3 ? 2 : 3; }
int tb_alpha(void) { return occ.alpha; }
int tb_beta(void) { return occ.beta; }
int tb_nfo(void) { return occ.nfo; }
int tb_nroot(void) { return occ.nroot; }
int tb_npre(void) { return occ.npre; }

/* preamble table entry in the layout of the context's table */
long long tb_pre_entry(int p)
{
    uint64_t e = 0;
    e |= (uint64_t)(occ.root[p] & 0x3f);
    e |= (uint64_t)(occ.pre[p].cv & 0x7ff) << 8;
    e |= (uint64_t)(occ.pre[p].ncs & 0x7ff) << 20;
    e |= (uint64_t)(occ.pre[p].nalias & 0x3) << 32;
    e |= (uint64_t)(occ.pre[p].alias[0] & 0x7ff) << 34;
    e |= (uint64_t)(occ.pre[p].alias[1] & 0x7ff) << 45;
    return (long long)e;
}

int tb_bin(int fo, int root, int b)
{
    return (int)(occ.pass ? occ.bins2[fo][root][b] : occ.bins[fo][root][b]);
}
long long tb_sum(int fo, int root) { return (long long)(occ.pass ? occ.sum2[fo][root] : occ.sum[fo][root]); }
int tb_exp(int fo, int root) { return occ.pass ? occ.exp2[fo][root] : occ.exp[fo][root]; }
int tb_want_detect(int fo, int p) { return occ.plain ? occ.bare[fo][p].detect : occ.res[fo][p].detect; }
int tb_want_delay(int fo, int p) { return (int)(occ.plain ? occ.bare[fo][p].delay : occ.res[fo][p].delay); }
int tb_want_power(int fo, int p) { return (int)(occ.plain ? occ.bare[fo][p].power : occ.res[fo][p].power); }
int tb_want_noise(int fo) { return (int)occ.noise[fo]; }
int tb_want_exp(int fo) { return occ.fo_exp[fo]; }

int tb_sic_first(void) { return SC_SIC; }
int tb_sic_count(void) { return SC_SIC_TIMING - SC_SIC; }
int tb_sic_timing_first(void) { return SC_SIC_TIMING; }
int tb_sic_timing_count(void) { return SC_EDGE - SC_SIC_TIMING; }
void tb_set_pass(int pass) { occ.pass = pass; }
/* the second search's profiles alone, as an occasion with K = 0 */
void tb_set_plain(int plain)
{
    occ.plain = plain;
    occ.pass = plain;
}
int tb_k(void) { return occ.plain ? 0 : occ.k; }
int tb_gamma(void) { return (int)occ.gamma; }
int tb_intent(void) { return occ.intent; }
int tb_want_cancel(int fo, int p) { return occ.plain ? 0 : occ.cancel[fo][p]; }
int tb_want_noise1(int fo) { return occ.k && !occ.plain ? (int)occ.noise1[fo] : 0; }
int tb_want_exp1(int fo) { return occ.k && !occ.plain ? occ.exp1[fo] : 0; }
int tb_want_sel_hit(int fo, int j) { return occ.sel_pre[fo][j] >= 0; }
int tb_want_sel_root(int fo, int j) { return occ.sel_pre[fo][j] >= 0 ? occ.root[occ.sel_pre[fo][j]] : 0; }
int tb_want_sel_pos(int fo, int j)
{
    int p = occ.sel_pre[fo][j];
    return p >= 0 ? (int)det_pos(occ.peak1[fo][p].x256, occ.log2m) : 0;
}
int tb_first_detect(int fo, int p) { return occ.first[fo][p].detect; }
int tb_second_detect(int fo, int p) { return occ.second[fo][p].detect; }
