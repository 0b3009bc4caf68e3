#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "ipr_detect.h"

/* per-length constants of the root generator and the detector */
int ipr_len_bits(int length)
{
    int n = 0;

    while ((1 << n) <= length)
        n++;
    return n;
}

int ipr_len_k(int length)
{
    int n = ipr_len_bits(length);

    return (int)((((1LL << (n + 16)) / length) + 1) / 2);
}

static double gain(double x, int length, int m_size)
{
    double den;

    if (fabs(x) < 1e-300)
        return 1.0;
    den = length * sin(IPR_PI * x / m_size);
    return pow(sin(IPR_PI * x * length / m_size) / den, 2.0);
}

static double three_point(double t, int length, int m_size)
{
    double gl = gain(-1.0 - t, length, m_size);
    double gc = gain(-t, length, m_size);
    double gr = gain(1.0 - t, length, m_size);

    return (gr - gl) / (2.0 * (2.0 * gc - gl - gr));
}

/* true offset whose three-point estimate is target, in bins */
static double solve_offset(double target, int length, int m_size)
{
    double lo = 0.0;
    double hi = 0.5;
    int k;

    if (three_point(0.5, length, m_size) < target)
        return 0.5;
    for (k = 0; k < 60; k++) {
        double mid = 0.5 * (lo + hi);
        if (three_point(mid, length, m_size) < target)
            lo = mid;
        else
            hi = mid;
    }
    return 0.5 * (lo + hi);
}

int ipr_bias_entry(int length, int m_size, int k)
{
    return (int)floor(64.0 * solve_offset(k / 64.0, length, m_size) + 0.5);
}

static int leak_entry(int x)
{
    double v;

    if (x == 0)
        return 65535;
    if (x >= 32)
        return 0;
    v = floor(65536.0 * 4.0 / (IPR_PI * IPR_PI * x * x));
    return v > 65535.0 ? 65535 : (int)v;
}

static double leak_exact(int x)
{
    double v;

    if (x == 0)
        return 1.0;
    if (x >= 32)
        return 0.0;
    v = 4.0 / (IPR_PI * IPR_PI * x * x);
    return v > 1.0 ? 1.0 : v;
}

static int bit_length(unsigned long long v)
{
    int n = 0;

    while (v) {
        n++;
        v >>= 1;
    }
    return n;
}

typedef struct {
    int ordinal;
    int preamble;
    int start_lag;
    int length;
    int first_bin;
} window_t;

typedef struct {
    int found_by;
    int held_by;
    int bin;
    double power;
    double t64;
    int removed;
} peak_t;

static int stronger(const peak_t *a, const peak_t *b)
{
    if (a->power != b->power)
        return a->power > b->power;
    return a->found_by < b->found_by;
}

static double frac_pos(const ipr_det_ctx *c, int x, int fixed)
{
    int n_l = ipr_len_bits(c->length);
    int h = n_l + 9 - c->log2m;

    if (!fixed)
        return 64.0 * x * (double)(1 << c->log2m) / c->length;
    return (double)(((long long)x * ipr_len_k(c->length) + (1LL << (h - 1))) >> h);
}

void ipr_detect_profile(const ipr_det_ctx *c, const ipr_profile *pf, int fixed,
                        ipr_det_result *out)
{
    int m_size = 1 << c->log2m;
    const double *p = pf->power;
    window_t windows[192];
    peak_t peaks[192];
    int nwin = 0;
    int npeak = 0;
    double threshold;
    int i;
    int k;
    int w;

    /* noise floor and threshold */
    if (fixed) {
        unsigned long long sum = (unsigned long long)pf->sum;
        unsigned long long avg = sum >> c->log2m;
        unsigned long long t_alpha;
        unsigned long long n_s = 0;
        unsigned long long n_c = 0;
        unsigned long long noise;

        if (avg > 0xffffffffull)
            avg = 0xffffffffull;
        t_alpha = ((unsigned long long)c->alpha * avg) >> 8;
        for (k = 0; k < m_size; k++)
            if ((unsigned long long)p[k] < t_alpha) {
                n_s += (unsigned long long)p[k];
                n_c++;
            }
        noise = n_c ? n_s / n_c : avg;
        out->noise = (double)noise;
        threshold = (double)(((unsigned long long)c->beta * noise) >> 8);
    } else {
        double avg = pf->sum / m_size;
        double t_alpha = c->alpha / 256.0 * avg;
        double n_s = 0.0;
        int n_c = 0;
        for (k = 0; k < m_size; k++)
            if (p[k] < t_alpha) {
                n_s += p[k];
                n_c++;
            }
        out->noise = n_c ? n_s / n_c : avg;
        threshold = c->beta / 256.0 * out->noise;
    }

    /* windows of the preambles on this root */
    i = 0;
    for (k = 0; k < c->npre; k++) {
        const ipr_pre *e = &c->pre[k];
        int kind;
        if (e->root != pf->root_slot)
            continue;
        for (kind = 0; kind <= e->nalias && kind <= 2; kind++) {
            int offset = kind == 0 ? 0 : e->alias[kind - 1];
            int shift = (e->cv + offset) % c->length;
            window_t *wd = &windows[nwin++];
            int b;
            wd->ordinal = 3 * i + kind;
            wd->preamble = k;
            wd->length = e->ncs == 0 ? c->length : e->ncs;
            wd->start_lag = (c->length - shift) % c->length;
            wd->first_bin = 0;
            for (b = 0; b < m_size; b++)
                if ((int)(((long long)b * c->length) >> c->log2m) == wd->start_lag) {
                    wd->first_bin = b;
                    break;
                }
        }
        i++;
    }

    /* one peak at most per window */
    for (w = 0; w < nwin; w++) {
        window_t *wd = &windows[w];
        double best = -1.0;
        int best_bin = -1;
        int step;
        for (step = 0; step < m_size; step++) {
            int b = (wd->first_bin + step) & (m_size - 1);
            int lag = (int)(((long long)b * c->length) >> c->log2m);
            int rel_lag = ((lag - wd->start_lag) % c->length + c->length) % c->length;
            if (rel_lag >= wd->length)
                continue;
            if (p[b] > best) {
                best = p[b];
                best_bin = b;
            }
        }
        if (best_bin < 0)
            continue;
        {
            double left = p[(best_bin - 1) & (m_size - 1)];
            double right = p[(best_bin + 1) & (m_size - 1)];
            double num = right - left;
            double den = 2.0 * (2.0 * best - left - right);
            double qc;
            double x64;
            double rel;
            double len;
            peak_t *pk;

            if (!(best > threshold && best > left && best >= right))
                continue;

            if (fixed) {
                long long inum = (long long)right - (long long)left;
                unsigned long long iden = (unsigned long long)(2 * (2 * (long long)best - (long long)left - (long long)right));
                int s = bit_length(iden) - 16;
                unsigned long long nn;
                unsigned long long dd;
                int q;
                if (s < 0)
                    s = 0;
                nn = (unsigned long long)(inum < 0 ? -inum : inum) >> s;
                dd = iden >> s;
                q = (int)((64 * nn) / dd);
                if (q > 32)
                    q = 32;
                qc = inum == 0 ? 0.0 : (inum < 0 ? -1.0 : 1.0) * c->bias[q];
            } else {
                double q = 64.0 * fabs(num) / den;
                if (q > 32.0)
                    q = 32.0;
                qc = num == 0.0 ? 0.0 : (num < 0 ? -1.0 : 1.0) * 64.0 * solve_offset(q / 64.0, c->length, m_size);
            }
            x64 = 64.0 * best_bin + qc;

            rel = x64 - frac_pos(c, wd->start_lag, fixed) + (best_bin < wd->first_bin ? 64.0 * m_size : 0.0);
            len = frac_pos(c, wd->start_lag + wd->length, fixed) - frac_pos(c, wd->start_lag, fixed);

            pk = &peaks[npeak++];
            pk->found_by = wd->ordinal;
            pk->held_by = w;
            pk->bin = best_bin;
            pk->power = best;
            pk->removed = 0;
            pk->t64 = rel > 0.0 ? rel : 0.0;
            if (wd->length < c->length && rel + 32.0 >= len) {
                int target = (wd->start_lag + wd->length) % c->length;
                int v;
                int chosen = -1;
                for (v = 0; v < nwin; v++)
                    if (windows[v].start_lag == target &&
                        (chosen < 0 || windows[v].ordinal < windows[chosen].ordinal))
                        chosen = v;
                if (chosen >= 0) {
                    pk->held_by = chosen;
                    pk->t64 = rel - len > 0.0 ? rel - len : 0.0;
                }
            }
        }
    }

    /* leakage mask from the four strongest peaks */
    {
        int order[192];
        int n;
        int a;
        int b;
        for (n = 0; n < npeak; n++)
            order[n] = n;
        for (a = 1; a < npeak; a++)
            for (b = a; b > 0 && stronger(&peaks[order[b]], &peaks[order[b - 1]]); b--) {
                int t = order[b];
                order[b] = order[b - 1];
                order[b - 1] = t;
            }
        for (n = 0; n < npeak; n++) {
            peak_t *pc = &peaks[n];
            for (a = 0; a < npeak && a < 4; a++) {
                const peak_t *po = &peaks[order[a]];
                int dist;
                int x;
                if (po == pc || !stronger(po, pc))
                    continue;
                dist = abs(pc->bin - po->bin);
                if (m_size - dist < dist)
                    dist = m_size - dist;
                x = (int)(((long long)dist * c->length) >> c->log2m);
                if (fixed) {
                    unsigned long long lim = ((unsigned long long)po->power * (unsigned)leak_entry(x)) >> 16;
                    if ((unsigned long long)pc->power < lim)
                        pc->removed = 1;
                } else if (pc->power < po->power * leak_exact(x)) {
                    pc->removed = 1;
                }
            }
        }
    }

    /* decisions */
    for (k = 0; k < 64; k++) {
        out->det[k] = 0;
        out->power[k] = 0.0;
        out->delay[k] = 0.0;
    }
    for (i = 0; i < npeak; i++) {
        const peak_t *pk = &peaks[i];
        int pre = windows[pk->held_by].preamble;
        int j;
        int best = -1;
        if (pk->removed || out->det[pre])
            continue;
        for (j = 0; j < npeak; j++)
            if (!peaks[j].removed && windows[peaks[j].held_by].preamble == pre &&
                (best < 0 || stronger(&peaks[j], &peaks[best])))
                best = j;
        out->det[pre] = 1;
        out->power[pre] = peaks[best].power;
        if (fixed) {
            long long t64 = (long long)peaks[best].t64;
            int f = c->log2n;
            out->delay[pre] = (double)((t64 * c->dec * (1LL << (f + 4)) + (1LL << (c->log2m + 5))) >> (c->log2m + 6));
        } else {
            out->delay[pre] = peaks[best].t64 * c->dec * (double)(1 << c->log2n) * 16.0 / (64.0 * m_size);
        }
    }
}
