#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "ipr_internal.h"

#define GEN_MAX_UE 4096
#define GEN_MAX_PATHS 4
#define GEN_FULL_SCALE_POWER 1073741824.0
#define GEN_BUCKET_LOG2 12
#define GEN_BUCKETS 4096

typedef struct {
    ipr_desc_t d;
    int stream_mask;
    int npaths;
    double delay;
    double amplitude;
    double freq;
    double path_delay[GEN_MAX_PATHS];
    double path_gain_db[GEN_MAX_PATHS];
    double phase[GEN_MAX_PATHS][8];
    double gain[GEN_MAX_PATHS];
    double rot_re[GEN_MAX_PATHS][8];
    double rot_im[GEN_MAX_PATHS][8];
    ipr_cplx *table[GEN_MAX_PATHS];
    double table_frac[GEN_MAX_PATHS];
    ipr_cplx *spectrum;
    int first_bin;
    int seq0;
    int span;
    int t_lo;
    int t_len;
} gen_ue;

/* buckets of 4,096 samples on the time line, each listing the UEs that may
 * send in it, so a sample looks only at the UEs of its own bucket */
typedef struct {
    int count;
    int size;
    int *ue;
} gen_bucket;

static struct {
    unsigned long long seed;
    unsigned long long state;
    double noise_sigma;
    double gain;
    int clips;
    int count;
    gen_ue *ue;
    gen_bucket bucket[GEN_BUCKETS];
} gen;

static unsigned long long splitmix(unsigned long long x)
{
    x += 0x9e3779b97f4a7c15ull;
    x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
    x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
    return x ^ (x >> 31);
}

static double uniform(unsigned long long *state)
{
    *state = splitmix(*state);
    return ((double)(*state >> 11) + 0.5) / 9007199254740992.0;
}

static void free_ue(gen_ue *u)
{
    int k;

    for (k = 0; k < GEN_MAX_PATHS; k++) {
        free(u->table[k]);
        u->table[k] = NULL;
    }
    free(u->spectrum);
    u->spectrum = NULL;
}

void ipr_gen_reset(int seed)
{
    int k;

    for (k = 0; k < gen.count; k++)
        free_ue(&gen.ue[k]);
    free(gen.ue);
    for (k = 0; k < GEN_BUCKETS; k++)
        free(gen.bucket[k].ue);
    memset(&gen, 0, sizeof(gen));
    gen.seed = splitmix((unsigned long long)(unsigned)seed ^ 0x5052414348ull);
    gen.state = gen.seed;
    gen.gain = 1.0;
}

void ipr_gen_set_noise(double noise_dbfs)
{
    if (noise_dbfs < -200.0)
        gen.noise_sigma = 0.0;
    else
        gen.noise_sigma = sqrt(GEN_FULL_SCALE_POWER * pow(10.0, noise_dbfs / 10.0) / 2.0);
}

void ipr_gen_set_gain(double gain_db)
{
    gen.gain = pow(10.0, gain_db / 20.0);
}

int ipr_gen_clip_count(void)
{
    return gen.clips;
}

/* one period of the path's waveform with its fractional delay applied */
static int build_table(gen_ue *u, int path)
{
    int nu = u->d.nu;
    int length = u->d.length;
    double total = u->delay + u->path_delay[path];
    double frac = total - floor(total);
    ipr_cplx *t = calloc((size_t)nu, sizeof(ipr_cplx));
    int k;

    if (t == NULL)
        return IPR_ERR_FULL;
    for (k = 0; k < length; k++) {
        int b = u->first_bin + k;
        double a = -2.0 * IPR_PI * b * frac / nu;
        double c = cos(a);
        double s = sin(a);
        int m = ((b % nu) + nu) % nu;
        t[m].re = u->spectrum[k].re * c - u->spectrum[k].im * s;
        t[m].im = u->spectrum[k].re * s + u->spectrum[k].im * c;
    }
    ipr_fft(t, nu, 1);
    free(u->table[path]);
    u->table[path] = t;
    u->table_frac[path] = frac;
    u->gain[path] = u->amplitude * pow(10.0, u->path_gain_db[path] / 20.0);
    return 0;
}

/* samples t_lo to t_lo + t_len - 1 hold every path of the UE */
static void ue_extent(gen_ue *u)
{
    double lo = 0.0;
    double hi = 0.0;
    int k;

    for (k = 0; k < u->npaths; k++) {
        double total = u->delay + u->path_delay[k];
        if (k == 0 || total < lo)
            lo = total;
        if (k == 0 || total > hi)
            hi = total;
    }
    u->t_lo = ipr_time_wrap((long long)u->seq0 - u->d.cp_ext + (long long)floor(lo) - 1);
    u->t_len = (int)(ceil(hi) - floor(lo)) + u->span + 3;
}

static int bucket_add(int b, int id)
{
    gen_bucket *g = &gen.bucket[b];
    int k;

    for (k = 0; k < g->count; k++)
        if (g->ue[k] == id)
            return 0;
    if (g->count == g->size) {
        int size = g->size ? 2 * g->size : 16;
        int *ue = realloc(g->ue, sizeof(int) * (size_t)size);
        if (ue == NULL)
            return IPR_ERR_FULL;
        g->ue = ue;
        g->size = size;
    }

    /* ascending ids keep the order of the sum */
    for (k = g->count; k > 0 && g->ue[k - 1] > id; k--)
        g->ue[k] = g->ue[k - 1];
    g->ue[k] = id;
    g->count++;
    return 0;
}

static int bucket_of(int t)
{
    return (t >> GEN_BUCKET_LOG2) & (GEN_BUCKETS - 1);
}

/* a UE stays listed in the buckets of every extent it has had */
static int ue_index(int id)
{
    gen_ue *u = &gen.ue[id];
    int first;
    int n;
    int k;

    ue_extent(u);
    first = u->t_lo >> GEN_BUCKET_LOG2;
    n = ((u->t_lo & ((1 << GEN_BUCKET_LOG2) - 1)) + u->t_len + (1 << GEN_BUCKET_LOG2) - 1) >> GEN_BUCKET_LOG2;
    if (n > GEN_BUCKETS)
        n = GEN_BUCKETS;
    for (k = 0; k < n; k++) {
        int b = ipr_time_wrap((long long)(first + k) << GEN_BUCKET_LOG2) >> GEN_BUCKET_LOG2;
        if (bucket_add(b & (GEN_BUCKETS - 1), id) != 0)
            return IPR_ERR_FULL;
    }
    return 0;
}

int ipr_gen_add_ue(const unsigned int desc[256], int fo, int preamble,
                   double delay, double power_dbfs, double foff_hz,
                   int npaths, int stream_mask)
{
    gen_ue *u;
    const ipr_pre *pre;
    int u_root;
    int k;
    int s;

    if (gen.count >= GEN_MAX_UE)
        return IPR_ERR_FULL;
    if (npaths < 1 || npaths > GEN_MAX_PATHS || preamble < 0 || preamble > 63 || fo < 0 || fo >= IPR_MAX_FO)
        return IPR_ERR_ARG;
    if (gen.ue == NULL) {
        gen.ue = calloc(GEN_MAX_UE, sizeof(gen_ue));
        if (gen.ue == NULL)
            return IPR_ERR_FULL;
    }
    u = &gen.ue[gen.count];
    memset(u, 0, sizeof(*u));
    if (ipr_desc_decode(desc, &u->d) != 0 || preamble >= u->d.npre || fo >= u->d.nfo)
        return IPR_ERR_DESC;

    pre = &u->d.pre[preamble];
    u_root = u->d.root[pre->root];
    u->spectrum = malloc(sizeof(ipr_cplx) * (size_t)u->d.length);
    if (u->spectrum == NULL)
        return IPR_ERR_FULL;
    ipr_zc_freq(u->d.length, u_root, u->spectrum);
    for (k = 0; k < u->d.length; k++) {
        double a = 2.0 * IPR_PI * (double)((long long)pre->cv * k % u->d.length) / u->d.length;
        double c = cos(a);
        double sn = sin(a);
        ipr_cplx v = u->spectrum[k];
        u->spectrum[k].re = v.re * c - v.im * sn;
        u->spectrum[k].im = v.re * sn + v.im * c;
    }

    u->first_bin = u->d.bin[fo];
    u->stream_mask = stream_mask & 0xff;
    u->npaths = npaths;
    u->delay = delay;
    u->amplitude = sqrt(GEN_FULL_SCALE_POWER * pow(10.0, power_dbfs / 10.0)) / u->d.length;
    u->freq = ((double)(int)u->d.nco * IPR_FS / 4294967296.0 + foff_hz) / IPR_FS;
    u->seq0 = ipr_time_wrap((long long)u->d.sfn * IPR_FRAME_SAMPLES + u->d.seq_offset);
    u->span = u->d.cp_ext + u->d.nrep * u->d.nu;

    for (k = 0; k < npaths; k++) {
        u->path_delay[k] = 4.0 * k;
        u->path_gain_db[k] = -3.0 * k;
        for (s = 0; s < 8; s++) {
            u->phase[k][s] = 2.0 * IPR_PI * uniform(&gen.state);
            u->rot_re[k][s] = cos(u->phase[k][s]);
            u->rot_im[k][s] = sin(u->phase[k][s]);
        }
        if (build_table(u, k) != 0) {
            free_ue(u);
            return IPR_ERR_FULL;
        }
    }
    if (ue_index(gen.count) != 0) {
        free_ue(u);
        return IPR_ERR_FULL;
    }
    return gen.count++;
}

int ipr_gen_set_path(int ue, int path, double delay, double gain_db)
{
    gen_ue *u;

    if (ue < 0 || ue >= gen.count)
        return IPR_ERR_ARG;
    u = &gen.ue[ue];
    if (path < 0 || path >= u->npaths)
        return IPR_ERR_ARG;
    u->path_delay[path] = delay;
    u->path_gain_db[path] = gain_db;
    if (build_table(u, path) != 0)
        return IPR_ERR_FULL;
    return ue_index(ue);
}

static void ue_sample(const gen_ue *u, int stream, int t, double *re, double *im)
{
    int rel = ipr_time_diff(t, u->seq0);
    int k;

    for (k = 0; k < u->npaths; k++) {
        double total = u->delay + u->path_delay[k];
        double whole = floor(total);
        double since_start = (double)rel + u->d.cp_ext - total;
        long long m;
        double a;
        double g;
        ipr_cplx v;

        if (since_start < 0.0 || since_start >= (double)u->span)
            continue;
        m = ((long long)rel - (long long)whole) % u->d.nu;
        if (m < 0)
            m += u->d.nu;
        v = u->table[k][m];
        g = u->gain[k];

        /* without a frequency the angle is the path phase, whose cosine and
         * sine are kept, and the sum is the same to the last bit */
        if (u->freq == 0.0) {
            *re += g * (v.re * u->rot_re[k][stream] - v.im * u->rot_im[k][stream]);
            *im += g * (v.re * u->rot_im[k][stream] + v.im * u->rot_re[k][stream]);
            continue;
        }
        a = 2.0 * IPR_PI * u->freq * ((double)rel - total) + u->phase[k][stream];
        *re += g * (v.re * cos(a) - v.im * sin(a));
        *im += g * (v.re * sin(a) + v.im * cos(a));
    }
}

void ipr_gen_sample_raw(int stream, int sfn, int fsample, double *re, double *im)
{
    int t = ipr_time(sfn, fsample);
    double sr = 0.0;
    double si = 0.0;
    int k;

    stream &= 7;
    {
        const gen_bucket *b = &gen.bucket[bucket_of(t)];
        for (k = 0; k < b->count; k++) {
            const gen_ue *u = &gen.ue[b->ue[k]];
            int d = ipr_time_diff(t, u->t_lo);
            if (d < 0 || d >= u->t_len)
                continue;
            if ((u->stream_mask >> stream) & 1)
                ue_sample(u, stream, t, &sr, &si);
        }
    }

    if (gen.noise_sigma > 0.0) {
        unsigned long long state = splitmix(gen.seed ^ ((unsigned long long)t << 3) ^ (unsigned long long)stream);
        double r = sqrt(-2.0 * log(uniform(&state)));
        double a = 2.0 * IPR_PI * uniform(&state);
        sr += gen.noise_sigma * r * cos(a);
        si += gen.noise_sigma * r * sin(a);
    }
    *re = sr * gen.gain;
    *im = si * gen.gain;
}

static int quantise(double v)
{
    double r = floor(v + 0.5);

    if (r > 32767.0) {
        gen.clips++;
        return 32767;
    }
    if (r < -32768.0) {
        gen.clips++;
        return -32768;
    }
    return (int)r;
}

unsigned ipr_gen_sample(int stream, int sfn, int fsample)
{
    double re;
    double im;
    unsigned i;
    unsigned q;

    ipr_gen_sample_raw(stream, sfn, fsample, &re, &im);
    i = (unsigned)quantise(re) & 0xffffu;
    q = (unsigned)quantise(im) & 0xffffu;
    return i | (q << 16);
}
