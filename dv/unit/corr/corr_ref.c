#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define MAX_OCC 16
#define MAX_FFT 8192
#define MAX_IFFT 2048
#define MAX_ROOT 64
#define MAX_PROF 512

struct occasion {
    int used;
    int lcode, len, fdm, log2n, log2m, smask, nroot;
    int bins[8];
    int fout_exp[8];
    int32_t *spec_i[8], *spec_q[8];
    int16_t root_i[MAX_ROOT][1152], root_q[MAX_ROOT][1152];
    int shift[8][8];
    int njob;
    int job_f[MAX_PROF * 8], job_r[MAX_PROF * 8], job_s[MAX_PROF * 8];
    int job_exp[MAX_PROF * 8];
    int nprof;
    int prof_exp[MAX_PROF];
    uint64_t prof_sum[MAX_PROF];
    uint32_t *prof[MAX_PROF];
};

static struct occasion occ[MAX_OCC];
static uint64_t rng_state;

static uint32_t rng(void)
{
    rng_state = rng_state * 6364136223846793005ULL + 1442695040888963407ULL;
    return (uint32_t)(rng_state >> 33);
}

static int64_t rsh(int64_t x, int d)
{
    if (d <= 0)
        return x;
    if (d > 62)
        return 0;
    return (x + ((int64_t)1 << (d - 1))) >> d;
}

static int64_t sat(int64_t x, int64_t lo, int64_t hi)
{
    return x < lo ? lo : (x > hi ? hi : x);
}

static int seq_len(int lcode)
{
    static const int len[4] = {139, 571, 839, 1151};
    return len[lcode & 3];
}

/* the inverse transform, from corr_ifft_dft.c or corr_ifft_core.c */
int corr_ref_ifft(const int *zi, const int *zq, int log2m, int in_exp, int *wi, int *wq);

static int shift_of(struct occasion *o, int f, int s)
{
    int n = 1 << o->log2n;
    uint32_t acc = 0;
    for (int e = 0; e < o->len; e++) {
        int b = (o->bins[f] + e) & (n - 1);
        int v[2] = {o->spec_i[s][b], o->spec_q[s][b]};
        for (int c = 0; c < 2; c++)
            acc |= (uint32_t)(v[c] >= 0 ? v[c] : -v[c] - 1);
    }
    int bits = 0;
    while (acc >> bits)
        bits++;
    return 17 - bits;
}

/* adds the power of one stream to a profile, aligning the exponents */
static void accumulate(uint32_t *prof, int *running_exp, int first, const int *wi,
                       const int *wq, int e_i, int m)
{
    int term = 2 * e_i + 6;
    int e_new = first ? term : (term > *running_exp ? term : *running_exp);
    int d_acc = first ? 0 : e_new - *running_exp;
    int d_p = e_new - 2 * e_i;
    for (int b = 0; b < m; b++) {
        int64_t p = (int64_t)wi[b] * wi[b] + (int64_t)wq[b] * wq[b];
        int64_t a = first ? 0 : rsh(prof[b], d_acc);
        prof[b] = (uint32_t)sat(a + rsh(p, d_p), 0, 0xFFFFFFFFLL);
    }
    *running_exp = e_new;
}

/* transform input of one (frequency occasion, root, stream) */
static int job_input(struct occasion *o, int f, int r, int s, int *zi, int *zq)
{
    int n = 1 << o->log2n, m = 1 << o->log2m;
    int sh = o->shift[f][s];
    for (int e = 0; e < m; e++) {
        zi[e] = zq[e] = 0;
        if (e >= o->len)
            continue;
        int b = (o->bins[f] + e) & (n - 1);
        int64_t a_i = sat(((int64_t)o->spec_i[s][b] * (1 << sh) + 2) >> 2, -32768, 32767);
        int64_t a_q = sat(((int64_t)o->spec_q[s][b] * (1 << sh) + 2) >> 2, -32768, 32767);
        int64_t x_i = o->root_i[r][e], x_q = o->root_q[r][e];
        int64_t p_i = a_i * x_i + a_q * x_q;
        int64_t p_q = a_q * x_i - a_i * x_q;
        zi[e] = (int)sat((p_i + 8192) >> 14, -131072, 131071);
        zq[e] = (int)sat((p_q + 8192) >> 14, -131072, 131071);
    }
    return (int)sat((int64_t)o->fout_exp[s] - sh + 1, -128, 127);
}

void corr_ref_free(int tag)
{
    struct occasion *o = &occ[tag];
    for (int s = 0; s < 8; s++) {
        free(o->spec_i[s]);
        free(o->spec_q[s]);
        o->spec_i[s] = o->spec_q[s] = NULL;
    }
    for (int j = 0; j < MAX_PROF; j++) {
        free(o->prof[j]);
        o->prof[j] = NULL;
    }
    o->used = 0;
}

/* builds the stimulus and the expected results of one occasion */
int corr_ref_setup(int tag, int seed, int lcode, int fdm_log2, int log2n,
                   int smask, int nroot, int bin0, int bin1, int bin2, int bin3,
                   int bin4, int bin5, int bin6, int bin7)
{
    const int bins[8] = {bin0, bin1, bin2, bin3, bin4, bin5, bin6, bin7};
    static const int log2m_of[4] = {8, 10, 10, 11};
    struct occasion *o = &occ[tag & (MAX_OCC - 1)];
    corr_ref_free(tag & (MAX_OCC - 1));
    rng_state = (uint64_t)seed * 0x9E3779B97F4A7C15ULL + 1;
    o->used = 1;
    o->lcode = lcode;
    o->len = seq_len(lcode);
    o->fdm = 1 << fdm_log2;
    o->log2n = log2n;
    o->log2m = log2m_of[lcode & 3];
    o->smask = smask;
    o->nroot = nroot;
    for (int f = 0; f < 8; f++)
        o->bins[f] = bins[f];

    /* spectra: a level per stream and per region, some extremes */
    int n = 1 << log2n;
    for (int s = 0; s < 8; s++) {
        o->spec_i[s] = calloc(n, sizeof(int32_t));
        o->spec_q[s] = calloc(n, sizeof(int32_t));
        o->fout_exp[s] = (int)(rng() % 41) - 20;
        int level = (int)(rng() % 12);
        for (int b = 0; b < n; b++) {
            int bits = 17 - level - (int)((b >> 9) & 3);
            int amp = (1 << (bits < 1 ? 1 : bits)) - 1;
            int v[2];
            for (int c = 0; c < 2; c++) {
                uint32_t pick = rng();
                if (level == 0 && (pick & 255) == 0)
                    v[c] = (pick & 256) ? 131071 : -131072;
                else
                    v[c] = (int)(rng() % (2u * amp + 1)) - amp;
            }
            o->spec_i[s][b] = v[0];
            o->spec_q[s][b] = v[1];
        }
    }
    for (int r = 0; r < nroot; r++) {
        for (int e = 0; e < 1152; e++) {
            double th = 2.0 * M_PI * (rng() / 2147483648.0);
            o->root_i[r][e] = e < o->len ? (int16_t)lrint(32767.0 * cos(th)) : 0;
            o->root_q[r][e] = e < o->len ? (int16_t)lrint(32767.0 * sin(th)) : 0;
        }
    }
    return 0;
}


/* jobs and profiles from the spectra and shifts as they stand */
static void compute_profiles(struct occasion *o)
{
    static int zi[MAX_IFFT], zq[MAX_IFFT], wi[MAX_IFFT], wq[MAX_IFFT];
    int m = 1 << o->log2m;
    int nprof = o->fdm * o->nroot;
    int group = 8192 >> o->log2m;
    int running_exp[MAX_PROF];
    o->nprof = nprof;
    for (int j = 0; j < nprof; j++) {
        free(o->prof[j]);
        o->prof[j] = calloc(m, sizeof(uint32_t));
    }
    o->njob = 0;
    for (int j0 = 0; j0 < nprof; j0 += group) {
        int first = 1;
        for (int s = 0; s < 8; s++) {
            if (!((o->smask >> s) & 1))
                continue;
            for (int j = j0; j < j0 + group && j < nprof; j++) {
                int f = j / o->nroot, r = j % o->nroot;
                int k = o->njob++;
                o->job_f[k] = f;
                o->job_r[k] = r;
                o->job_s[k] = s;
                o->job_exp[k] = job_input(o, f, r, s, zi, zq);
                int e_i = corr_ref_ifft(zi, zq, o->log2m, o->job_exp[k], wi, wq);
                accumulate(o->prof[j], &running_exp[j], first, wi, wq, e_i, m);
            }
            first = 0;
        }
    }
    for (int j = 0; j < nprof; j++) {
        uint64_t sum = 0;
        for (int b = 0; b < m; b++)
            sum += o->prof[j][b];
        o->prof_sum[j] = sum;
        o->prof_exp[j] = (int)sat(running_exp[j], -128, 127);
    }
}

/* fills shifts, jobs and profiles; called once the spectra are final */
int corr_ref_compute(int tag)
{
    struct occasion *o = &occ[tag & (MAX_OCC - 1)];
    for (int f = 0; f < 8; f++)
        for (int s = 0; s < 8; s++)
            o->shift[f][s] = (f < o->fdm && ((o->smask >> s) & 1)) ? shift_of(o, f, s) : 0;
    compute_profiles(o);
    return o->njob;
}

/* second search: a copy of an occasion whose spectra and shifts the canceller changes */
int corr_ref_clone(int tag, int copy)
{
    struct occasion *o = &occ[tag & (MAX_OCC - 1)];
    struct occasion *c = &occ[copy & (MAX_OCC - 1)];
    int n = 1 << o->log2n;
    corr_ref_free(copy & (MAX_OCC - 1));
    memcpy(c, o, sizeof(*c));
    for (int s = 0; s < 8; s++) {
        c->spec_i[s] = malloc(n * sizeof(int32_t));
        c->spec_q[s] = malloc(n * sizeof(int32_t));
        memcpy(c->spec_i[s], o->spec_i[s], n * sizeof(int32_t));
        memcpy(c->spec_q[s], o->spec_q[s], n * sizeof(int32_t));
    }
    for (int j = 0; j < MAX_PROF; j++)
        c->prof[j] = NULL;
    compute_profiles(c);
    return c->njob;
}

void corr_ref_set_point(int tag, int s, int b, int v_i, int v_q)
{
    struct occasion *o = &occ[tag & (MAX_OCC - 1)];
    o->spec_i[s][b & ((1 << o->log2n) - 1)] = v_i;
    o->spec_q[s][b & ((1 << o->log2n) - 1)] = v_q;
}

int corr_ref_fresh_shift(int tag, int f, int s) { return shift_of(&occ[tag & (MAX_OCC - 1)], f, s); }

void corr_ref_set_shift(int tag, int f, int s, int sh) { occ[tag & (MAX_OCC - 1)].shift[f][s] = sh; }

int corr_ref_recompute(int tag)
{
    compute_profiles(&occ[tag & (MAX_OCC - 1)]);
    return occ[tag & (MAX_OCC - 1)].njob;
}

/* stimulus access */
int corr_ref_fout_exp(int tag, int s) { return occ[tag & 15].fout_exp[s]; }
int corr_ref_fout_i(int tag, int s, int b) { return occ[tag & 15].spec_i[s][b]; }
int corr_ref_fout_q(int tag, int s, int b) { return occ[tag & 15].spec_q[s][b]; }
int corr_ref_root_i(int tag, int r, int e) { return occ[tag & 15].root_i[r][e]; }
int corr_ref_root_q(int tag, int r, int e) { return occ[tag & 15].root_q[r][e]; }

/* expected results */
int corr_ref_shift(int tag, int f, int s) { return occ[tag & 15].shift[f][s]; }
int corr_ref_njob(int tag) { return occ[tag & 15].njob; }
int corr_ref_job_f(int tag, int k) { return occ[tag & 15].job_f[k]; }
int corr_ref_job_r(int tag, int k) { return occ[tag & 15].job_r[k]; }
int corr_ref_job_s(int tag, int k) { return occ[tag & 15].job_s[k]; }
int corr_ref_job_exp(int tag, int k) { return occ[tag & 15].job_exp[k]; }

/* transform input point e of job k, I in the low 18 bits, Q in the high */
long long corr_ref_job_point(int tag, int k, int e)
{
    static int zi[MAX_IFFT], zq[MAX_IFFT];
    static int last_tag = -1, last_job = -1;
    struct occasion *o = &occ[tag & 15];
    if (tag != last_tag || k != last_job) {
        job_input(o, o->job_f[k], o->job_r[k], o->job_s[k], zi, zq);
        last_tag = tag;
        last_job = k;
    }
    return ((long long)(zq[e] & 0x3FFFF) << 18) | (zi[e] & 0x3FFFF);
}

int corr_ref_nprof(int tag) { return occ[tag & 15].nprof; }
int corr_ref_prof_exp(int tag, int j) { return occ[tag & 15].prof_exp[j]; }
long long corr_ref_prof_sum(int tag, int j) { return (long long)occ[tag & 15].prof_sum[j]; }
unsigned corr_ref_prof_word(int tag, int j, int b) { return occ[tag & 15].prof[j][b]; }

/* point-wise access to the behavioural inverse transform */
static int stub_zi[MAX_IFFT], stub_zq[MAX_IFFT], stub_wi[MAX_IFFT], stub_wq[MAX_IFFT];

void corr_ref_ifft_put(int e, int zi, int zq)
{
    stub_zi[e] = zi;
    stub_zq[e] = zq;
}

int corr_ref_ifft_run(int log2m, int in_exp)
{
    return corr_ref_ifft(stub_zi, stub_zq, log2m, in_exp, stub_wi, stub_wq);
}

int corr_ref_ifft_i(int k) { return stub_wi[k]; }
int corr_ref_ifft_q(int k) { return stub_wq[k]; }

/* combiner alone: profiles fed with transform outputs given point by point */
static uint32_t comb_prof[32][MAX_IFFT];
static int comb_exp[32];
static int comb_wi[MAX_IFFT], comb_wq[MAX_IFFT];

void corr_ref_comb_point(int k, int wi, int wq)
{
    comb_wi[k] = wi;
    comb_wq[k] = wq;
}

void corr_ref_comb_job(int slot, int first, int log2m, int out_exp)
{
    accumulate(comb_prof[slot], &comb_exp[slot], first, comb_wi, comb_wq, out_exp, 1 << log2m);
}

unsigned corr_ref_comb_word(int slot, int k) { return comb_prof[slot][k]; }
int corr_ref_comb_exp(int slot) { return (int)sat(comb_exp[slot], -128, 127); }

long long corr_ref_comb_sum(int slot, int log2m)
{
    uint64_t sum = 0;
    for (int k = 0; k < (1 << log2m); k++)
        sum += comb_prof[slot][k];
    return (long long)sum;
}
