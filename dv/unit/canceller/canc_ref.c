#include <math.h>
#include <stdint.h>
#include <stdlib.h>

#include "../../model/ipr_cancel.h"
#include "../../model/ipr_fixed.h"

#define MAX_L 1151
#define MAX_FO 8
#define MAX_STREAM 8
#define MAX_SLOT 4

enum { KIND_STRONG, KIND_NOISE, KIND_FULL, KIND_WEAK };

static int slot_hit[MAX_FO][MAX_SLOT];
static int slot_root[MAX_FO][MAX_SLOT];
static unsigned slot_pos[MAX_FO][MAX_SLOT];

static int in_i[MAX_FO][MAX_STREAM][MAX_L];
static int in_q[MAX_FO][MAX_STREAM][MAX_L];
static int out_i[MAX_FO][MAX_STREAM][MAX_L];
static int out_q[MAX_FO][MAX_STREAM][MAX_L];
static int est_i[MAX_FO][MAX_STREAM][MAX_SLOT];
static int est_q[MAX_FO][MAX_STREAM][MAX_SLOT];
static int shift[MAX_FO][MAX_STREAM];

static uint64_t rng_state = 1;

static double uniform(void)
{
    rng_state = rng_state * 6364136223846793005ULL + 1442695040888963407ULL;
    return ((double)(rng_state >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(void)
{
    return sqrt(-2.0 * log(uniform())) * cos(2.0 * 3.14159265358979323846 * uniform());
}

static int sat18(double v)
{
    double r = floor(v + 0.5);

    return r > 131071.0 ? 131071 : (r < -131072.0 ? -131072 : (int)r);
}

void canc_ref_slot(int f, int j, int hit, int root, int pos)
{
    slot_hit[f][j] = hit;
    slot_root[f][j] = root;
    slot_pos[f][j] = (unsigned)pos;
}

/* root sequence word k of root u, zero at and beyond L */
int canc_ref_root(int length, int u, int k, int q)
{
    static int cache_i[MAX_L];
    static int cache_q[MAX_L];
    static int cache_length;
    static int cache_u;

    if (k >= length)
        return 0;
    if (length != cache_length || u != cache_u) {
        ipr_fx_root(length, u, cache_i, cache_q);
        cache_length = length;
        cache_u = u;
    }
    return q ? cache_q[k] : cache_i[k];
}

/* preamble of one slot: gain·X_u[n]·exp(-j·2π·n·x/(256·M)) */
static void add_slot(int length, int log2m, int root, unsigned pos, double amp, double angle,
                     double *re, double *im)
{
    int n;

    for (n = 0; n < length; n++) {
        double a = angle - 2.0 * 3.14159265358979323846 * n * (double)pos / (256.0 * (1 << log2m));
        double x_i = canc_ref_root(length, root, n, 0) / 32767.0;
        double x_q = canc_ref_root(length, root, n, 1) / 32767.0;

        re[n] += amp * (x_i * cos(a) - x_q * sin(a));
        im[n] += amp * (x_i * sin(a) + x_q * cos(a));
    }
}

/* input words of (f, s) and their residual after k slots */
void canc_ref_make(int f, int s, int length, int log2m, int k, int kind, int seed)
{
    static double re[MAX_L];
    static double im[MAX_L];
    int j;
    int n;

    rng_state = 0x9e3779b97f4a7c15ULL ^ ((uint64_t)(unsigned)seed << 20) ^ ((uint64_t)f << 8) ^ (uint64_t)s;
    uniform();
    for (n = 0; n < length; n++) {
        re[n] = 0.0;
        im[n] = 0.0;
    }
    if (kind == KIND_NOISE) {
        for (n = 0; n < length; n++) {
            re[n] = 30000.0 * gauss();
            im[n] = 30000.0 * gauss();
        }
    } else if (kind == KIND_STRONG || kind == KIND_WEAK) {
        double scale = kind == KIND_WEAK ? 0.01 : 1.0;

        for (j = 0; j < k; j++)
            if (slot_hit[f][j])
                add_slot(length, log2m, slot_root[f][j], slot_pos[f][j],
                         scale * (8000.0 + 22000.0 * uniform()) / (j + 1), 6.283185307179586 * uniform(), re, im);
        for (n = 0; n < length; n++) {
            re[n] += scale * 100.0 * gauss();
            im[n] += scale * 100.0 * gauss();
        }
    } else {
        /* the first slot's preamble clipped at full scale, a tenth of it negated */
        if (k > 0)
            add_slot(length, log2m, slot_root[f][0] ? slot_root[f][0] : 1, slot_pos[f][0], 180000.0,
                     6.283185307179586 * uniform(), re, im);
        for (n = 0; n < length; n++) {
            if (uniform() < 0.1) {
                re[n] = -re[n];
                im[n] = -im[n];
            }
            if (uniform() < 0.05) {
                re[n] = -131072.0;
                im[n] = 131071.0;
            }
        }
    }
    for (n = 0; n < length; n++) {
        in_i[f][s][n] = out_i[f][s][n] = sat18(re[n]);
        in_q[f][s][n] = out_q[f][s][n] = sat18(im[n]);
    }
    shift[f][s] = ipr_cancel_fixed_est(length, log2m, k, slot_hit[f], slot_root[f], slot_pos[f],
                                       out_i[f][s], out_q[f][s], est_i[f][s], est_q[f][s]);
}

int canc_ref_in(int f, int s, int n, int q)
{
    return q ? in_q[f][s][n] : in_i[f][s][n];
}

int canc_ref_out(int f, int s, int n, int q)
{
    return q ? out_q[f][s][n] : out_i[f][s][n];
}

int canc_ref_shift(int f, int s)
{
    return shift[f][s];
}

int canc_ref_est(int f, int s, int j, int q)
{
    return q ? est_q[f][s][j] : est_i[f][s][j];
}

/* words of (f, s) that the residual saturates or that the subtraction changed */
int canc_ref_changed(int f, int s, int length)
{
    int count = 0;
    int n;

    for (n = 0; n < length; n++)
        count += out_i[f][s][n] != in_i[f][s][n] || out_q[f][s][n] != in_q[f][s][n];
    return count;
}

/* words that the subtraction clipped to the 18-bit range */
int canc_ref_clipped(int f, int s, int length)
{
    int count = 0;
    int n;

    for (n = 0; n < length; n++) {
        int i_end = out_i[f][s][n] == 131071 || out_i[f][s][n] == -131072;
        int q_end = out_q[f][s][n] == 131071 || out_q[f][s][n] == -131072;

        count += (i_end && out_i[f][s][n] != in_i[f][s][n]) || (q_end && out_q[f][s][n] != in_q[f][s][n]);
    }
    return count;
}
