#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "ipr_cancel.h"
#include "ipr_detect.h"
#include "ipr_fixed.h"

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

int ipr_len_r(int length)
{
    int n = ipr_len_bits(length);

    return (int)((((1LL << (n + 24)) / length) + 1) / 2);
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
    return (int)floor(256.0 * solve_offset(k / 256.0, length, m_size) + 0.5);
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
    int end_bin;
    int bins;
} window_t;

typedef struct {
    int found_by;
    int held_by;
    int bin;
    double power;
    double t256;
    double x256;
    int removed;
    int side;
    double edge;
} peak_t;

static int stronger(const peak_t *a, const peak_t *b)
{
    if (a->power != b->power)
        return a->power > b->power;
    return a->found_by < b->found_by;
}

/* lag x in 1/256 bin */
static double frac_pos(const ipr_det_ctx *c, int x, int fixed)
{
    int n_l = ipr_len_bits(c->length);
    int h = n_l + 15 - c->log2m;

    if (!fixed)
        return 256.0 * x * (double)(1 << c->log2m) / c->length;
    return (double)(((long long)x * ipr_len_r(c->length) + (1LL << (h - 1))) >> h);
}

/* two samples at 122.88 Msps in 1/256 bin, exact in double precision and rounded down in
 * fixed point */
static double edge_tolerance(const ipr_det_ctx *c, int fixed)
{
    int shift = c->log2m + 9 - c->log2n;

    if (!fixed)
        return ldexp(1.0, shift) / c->dec;
    return (double)((1LL << shift) / c->dec);
}

static int lag_of(const ipr_det_ctx *c, int b)
{
    return (int)(((long long)b * c->length) >> c->log2m);
}

/* lowest bin of a lag */
static int bin_of_lag(const ipr_det_ctx *c, int lag)
{
    int m_size = 1 << c->log2m;
    int b;

    for (b = 0; b < m_size; b++)
        if (lag_of(c, b) == lag)
            return b;
    return 0;
}

void ipr_detect_profile(const ipr_det_ctx *c, const ipr_profile *pf, int fixed,
                        ipr_det_result *out)
{
    int m_size = 1 << c->log2m;
    const double *p = pf->power;
    window_t windows[192];
    peak_t peaks[192];
    unsigned char boundary[IPR_MAX_FFT];
    unsigned char covered[IPR_MAX_FFT];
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
    memset(boundary, 0, sizeof(boundary));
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
            wd->ordinal = 3 * i + kind;
            wd->preamble = k;
            wd->length = (e->ncs == 0 || e->ncs >= c->length) ? c->length : e->ncs;
            wd->start_lag = (c->length - shift) % c->length;
            wd->first_bin = bin_of_lag(c, wd->start_lag);
            boundary[wd->first_bin] = 1;
            wd->end_bin = -1;
            if (wd->length < c->length) {
                wd->end_bin = bin_of_lag(c, (wd->start_lag + wd->length) % c->length);
                boundary[wd->end_bin] = 1;
            }
        }
        i++;
    }

    /* bins of each window, which stops before the next first or end bin of any window */
    memset(covered, 0, sizeof(covered));
    for (w = 0; w < nwin; w++) {
        window_t *wd = &windows[w];
        int step;
        wd->bins = 0;
        for (step = 0; step < m_size; step++) {
            int b = (wd->first_bin + step) & (m_size - 1);
            int rel_lag = ((lag_of(c, b) - wd->start_lag) % c->length + c->length) % c->length;
            if ((step > 0 && boundary[b]) || rel_lag >= wd->length)
                break;
            covered[b] = 1;
            wd->bins++;
        }
    }

    /* one peak at most per window */
    for (w = 0; w < nwin; w++) {
        window_t *wd = &windows[w];
        double best = -1.0;
        int best_bin = -1;
        int place = 0;
        int side = 0;
        int step;

        for (step = 0; step < wd->bins; step++) {
            int b = (wd->first_bin + step) & (m_size - 1);
            if (p[b] > best) {
                best = p[b];
                best_bin = b;
                place = step;
            }
        }
        if (best_bin < 0)
            continue;

        /* a higher uncovered bin next to the window's first or last bin takes the peak */
        {
            int before = (wd->first_bin - 1) & (m_size - 1);
            int after = (wd->first_bin + wd->bins) & (m_size - 1);
            if (place == 0 && !covered[before] && p[before] > best) {
                best = p[before];
                best_bin = before;
                place = -1;
                side = -1;
            } else if (place == wd->bins - 1 && after == wd->end_bin && !covered[after] && p[after] > best) {
                best = p[after];
                best_bin = after;
                place = wd->bins;
                side = 1;
            }
        }
        {
            double left = p[(best_bin - 1) & (m_size - 1)];
            double right = p[(best_bin + 1) & (m_size - 1)];
            double num = right - left;
            double den = 2.0 * (2.0 * best - left - right);
            double qc;
            double x256;
            double rel;
            double len;
            peak_t *pk;

            if (!(best > threshold && best > left && best >= right))
                continue;

            /* offset in 1/256 bin, bias corrected */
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
                q = (int)((512 * nn + dd) / (2 * dd));
                if (q > 128)
                    q = 128;
                qc = inum == 0 ? 0.0 : (inum < 0 ? -1.0 : 1.0) * c->bias[q];
            } else {
                double q = 256.0 * fabs(num) / den;
                if (q > 128.0)
                    q = 128.0;
                qc = num == 0.0 ? 0.0 : (num < 0 ? -1.0 : 1.0) * 256.0 * solve_offset(q / 256.0, c->length, m_size);
            }
            x256 = 256.0 * best_bin + qc;

            rel = 256.0 * (wd->first_bin + place) + qc - frac_pos(c, wd->start_lag, fixed);
            len = frac_pos(c, wd->start_lag + wd->length, fixed) - frac_pos(c, wd->start_lag, fixed);

            pk = &peaks[npeak++];
            pk->found_by = wd->ordinal;
            pk->held_by = w;
            pk->bin = best_bin;
            pk->power = best;
            pk->removed = 0;
            pk->x256 = x256;
            pk->t256 = rel > 0.0 ? rel : 0.0;
            pk->side = side;
            pk->edge = side > 0 ? rel - len : -rel;

            /* peaks within two samples of the end move to the next window */
            if (wd->length < c->length && rel + edge_tolerance(c, fixed) >= len) {
                int target = (wd->start_lag + wd->length) % c->length;
                int v;
                int chosen = -1;
                for (v = 0; v < nwin; v++)
                    if (windows[v].start_lag == target &&
                        (chosen < 0 || windows[v].ordinal < windows[chosen].ordinal))
                        chosen = v;
                if (chosen >= 0) {
                    pk->held_by = chosen;
                    pk->t256 = rel - len > 0.0 ? rel - len : 0.0;
                }
            } else if (wd->length < c->length && rel + edge_tolerance(c, fixed) < 0.0) {
                /* more than two samples before the start, back to the window ending there */
                int v;
                int chosen = -1;
                for (v = 0; v < nwin; v++)
                    if (windows[v].length < c->length &&
                        (windows[v].start_lag + windows[v].length) % c->length == wd->start_lag &&
                        (chosen < 0 || windows[v].ordinal < windows[chosen].ordinal))
                        chosen = v;
                if (chosen >= 0) {
                    const window_t *pw = &windows[chosen];
                    double len_prev = frac_pos(c, pw->start_lag + pw->length, fixed) -
                                      frac_pos(c, pw->start_lag, fixed);
                    pk->held_by = chosen;
                    pk->t256 = rel + len_prev;
                }
            }
        }
    }

    /* an uncovered bin taken from both sides stays with the nearer window edge */
    {
        unsigned char lose[192];
        int kept = 0;
        for (i = 0; i < npeak; i++) {
            const peak_t *pk = &peaks[i];
            lose[i] = 0;
            for (k = 0; k < npeak && pk->side != 0; k++) {
                const peak_t *po = &peaks[k];
                if (po->side == -pk->side && po->bin == pk->bin &&
                    (po->edge < pk->edge || (po->edge == pk->edge && po->found_by < pk->found_by)))
                    lose[i] = 1;
            }
        }
        for (i = 0; i < npeak; i++)
            if (!lose[i])
                peaks[kept++] = peaks[i];
        npeak = kept;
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

    /* skirts of the cancelled peaks */
    for (k = 0; k < c->ncanc; k++) {
        double p_c = c->canc_power[k];
        if (c->canc_root[k] != pf->root_slot)
            continue;
        if (fixed) {
            int sh = c->canc_exp[k] - pf->exponent;
            if (sh >= 0)
                p_c = fmin(4294967295.0, ldexp(p_c, sh));
            else
                p_c = -sh >= 32 ? 0.0 : (double)((unsigned long long)p_c >> -sh);
        }
        for (i = 0; i < npeak; i++) {
            peak_t *pk = &peaks[i];
            int dist = abs(pk->bin - c->canc_bin[k]);
            int x;
            if (m_size - dist < dist)
                dist = m_size - dist;
            x = (int)(((long long)dist * c->length) >> c->log2m);
            if (x == 0)
                pk->removed = 1;
            else if (fixed && pk->power < (double)(((unsigned long long)p_c * (unsigned)leak_entry(x)) >> 16))
                pk->removed = 1;
            else if (!fixed && pk->power < p_c * leak_exact(x))
                pk->removed = 1;
        }
    }

    /* decisions */
    for (k = 0; k < 64; k++) {
        out->det[k] = 0;
        out->power[k] = 0.0;
        out->delay[k] = 0.0;
        out->bin[k] = 0;
        out->x256[k] = 0.0;
        out->kind[k] = 0;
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
        out->bin[pre] = peaks[best].bin;
        out->x256[pre] = peaks[best].x256;
        out->kind[pre] = windows[peaks[best].held_by].ordinal % 3;
        if (fixed) {
            long long t256 = (long long)peaks[best].t256;
            int f = c->log2n;
            out->delay[pre] = (double)((t256 * c->dec * (1LL << (f + 4)) + (1LL << (c->log2m + 7))) >> (c->log2m + 8));
        } else {
            out->delay[pre] = peaks[best].t256 * c->dec * (double)(1 << c->log2n) * 16.0 / (256.0 * m_size);
        }
    }
}

static int sat(long long v, int bits)
{
    long long hi = (1LL << (bits - 1)) - 1;
    long long lo = -(1LL << (bits - 1));
    return (int)(v > hi ? hi : (v < lo ? lo : v));
}

static int log2_of(int n)
{
    int k = 0;

    while ((1 << k) < n)
        k++;
    return k;
}

/* root sequence, 16-bit words */
void ipr_fx_root(int length, int u, int *x_i, int *x_q)
{
    int q = ipr_mod_inverse(u % length, length);
    int h = (length + 1) / 2;
    int n_l = ipr_len_bits(length);
    int s_l = n_l + 3;
    long long k_l = ipr_len_k(length);
    int k;

    for (k = 0; k < length; k++) {
        long long r = (long long)k * (((long long)q * k + 1) % length) % length * h % length;
        int idx = (int)(((r * k_l + (1LL << (s_l - 1))) >> s_l) & 4095);
        int f = idx & 1023;
        int c = (int)floor(32767.0 * cos(2.0 * IPR_PI * f / 4096.0) + 0.5);
        int s = (int)floor(32767.0 * sin(2.0 * IPR_PI * f / 4096.0) + 0.5);
        switch (idx >> 10) {
        case 0:
            x_i[k] = c;
            x_q[k] = s;
            break;
        case 1:
            x_i[k] = -s;
            x_q[k] = c;
            break;
        case 2:
            x_i[k] = -c;
            x_q[k] = -s;
            break;
        default:
            x_i[k] = s;
            x_q[k] = -c;
            break;
        }
    }
}

/* root sequence, exact phasor */
static void root_exact(int length, int u, ipr_cplx *x)
{
    int q = ipr_mod_inverse(u % length, length);
    int h = (length + 1) / 2;
    int k;

    for (k = 0; k < length; k++) {
        long long r = (long long)k * (((long long)q * k + 1) % length) % length * h % length;
        x[k].re = cos(2.0 * IPR_PI * (double)r / length);
        x[k].im = sin(2.0 * IPR_PI * (double)r / length);
    }
}

static void det_context(const ipr_desc_t *d, int alpha, int beta, ipr_det_ctx *c, int fixed)
{
    int k;

    c->length = d->length;
    c->log2m = log2_of(d->ifft_n);
    c->log2n = log2_of(d->fft_n);
    c->dec = d->dec;
    c->alpha = alpha;
    c->beta = beta;
    c->npre = d->npre;
    c->pre = d->pre;
    c->ncanc = 0;
    for (k = 0; k <= 128; k++)
        c->bias[k] = fixed ? ipr_bias_entry(d->length, d->ifft_n, k) : 0;
}

static void put(unsigned int *w, int hi, int lo, unsigned v)
{
    unsigned mask = (hi - lo == 31) ? 0xffffffffu : ((1u << (hi - lo + 1)) - 1);
    *w = (*w & ~(mask << lo)) | ((v & mask) << lo);
}

static int stream_list(const ipr_desc_t *d, int *streams)
{
    int n = 0;
    int s;

    for (s = 0; s < 8; s++)
        if ((d->smask >> s) & 1)
            streams[n++] = s;
    return n;
}

/* double mode: band extraction without rounding */
static int band_extract_double(const ipr_desc_t *d, int seq_start, int stream, ipr_cplx *out)
{
    const ipr_filter *chain[3];
    int stages = 0;
    int kept = d->nrep * d->fft_n;
    int lead = ipr_arm_lead(d->dec);
    int span = lead + kept * d->dec + ipr_filter_support(d->dec);
    ipr_cplx *buf = malloc(sizeof(ipr_cplx) * (size_t)span);
    int lo = -lead;
    int count = span;
    int n;
    int k;

    if (buf == NULL)
        return IPR_ERR_FULL;
    if (d->dec == 2) {
        chain[stages++] = &ipr_filter_hb;
    } else if (d->dec == 3) {
        chain[stages++] = &ipr_filter_d3;
    } else if (d->dec == 12) {
        chain[stages++] = &ipr_filter_d3;
        chain[stages++] = &ipr_filter_hbs;
        chain[stages++] = &ipr_filter_hb;
    }

    for (n = 0; n < span; n++) {
        int t = ipr_time_wrap((long long)seq_start + lo + n);
        unsigned w = ipr_gen_sample(stream, ipr_time_sfn(t), ipr_time_fsample(t));
        unsigned phase = (unsigned)(lo + n) * d->nco;
        double a = -2.0 * IPR_PI * (double)phase / 4294967296.0;
        double xi = (short)(w & 0xffffu);
        double xq = (short)(w >> 16);
        buf[n].re = xi * cos(a) - xq * sin(a);
        buf[n].im = xi * sin(a) + xq * cos(a);
    }

    for (k = 0; k < stages; k++) {
        const ipr_filter *f = chain[k];
        int taps = 2 * f->half + 1;
        int out_lo = -((-lo) / f->decim);
        int out_hi = (lo + count - 1) / f->decim;
        int out_count = out_hi - out_lo + 1;
        ipr_cplx *next = malloc(sizeof(ipr_cplx) * (size_t)out_count);
        int m;

        if (next == NULL) {
            free(buf);
            return IPR_ERR_FULL;
        }
        for (m = 0; m < out_count; m++) {
            int centre = (out_lo + m) * f->decim + f->half;
            double re = 0.0;
            double im = 0.0;
            int j;
            for (j = 0; j < taps; j++) {
                int idx = centre - j - lo;
                if (idx >= 0 && idx < count) {
                    re += f->taps[j] * buf[idx].re;
                    im += f->taps[j] * buf[idx].im;
                }
            }
            next[m].re = re / 32768.0;
            next[m].im = im / 32768.0;
        }
        free(buf);
        buf = next;
        lo = out_lo;
        count = out_count;
    }

    for (n = 0; n < kept; n++)
        out[n] = buf[n - lo];
    free(buf);
    return 0;
}

static void finish_record(const ipr_desc_t *d, int fo, const ipr_det_result *res, int nprof,
                          const int *exps, unsigned int *rec, int fixed)
{
    int ndet = 0;
    int p;

    ipr_rec_header(d, fo, 0, 0, 0, rec);
    if (fixed) {
        int e_max = exps[0];
        unsigned long long sigma = (unsigned long long)res[0].noise;
        int e_run = exps[0];
        int r;
        for (r = 1; r < nprof; r++)
            if (exps[r] > e_max)
                e_max = exps[r];
        for (r = 1; r < nprof; r++) {
            unsigned long long noise = (unsigned long long)res[r].noise;
            if (exps[r] > e_run) {
                int sh = exps[r] - e_run;
                sigma = (sh >= 38 ? 0 : sigma >> sh) + noise;
                e_run = exps[r];
            } else {
                int sh = e_run - exps[r];
                sigma += sh >= 38 ? 0 : noise >> sh;
            }
            sigma &= (1ULL << 38) - 1;
        }
        rec[4] = (unsigned)(sigma / (unsigned long long)nprof);
        put(&rec[5], 7, 0, (unsigned)e_max);
        for (p = 0; p < d->npre; p++) {
            int slot = d->pre[p].root;
            const ipr_det_result *rr = &res[slot];
            int sh;
            if (!rr->det[p])
                continue;
            sh = e_max - exps[slot];
            ndet++;
            rec[8 + 2 * p] = 1u | (((unsigned)rr->delay[p] & 0xffffffu) << 8);
            rec[9 + 2 * p] = sh >= 32 ? 0u : (unsigned)((unsigned long long)rr->power[p] >> sh);
        }
    } else {
        double peak = 0.0;
        double noise = 0.0;
        int e;
        int r;
        for (r = 0; r < nprof; r++)
            noise += res[r].noise / nprof;
        peak = noise;
        for (p = 0; p < d->npre; p++)
            if (res[d->pre[p].root].det[p] && res[d->pre[p].root].power[p] > peak)
                peak = res[d->pre[p].root].power[p];
        e = peak > 0.0 ? (int)ceil(log2(peak / 4294967295.0)) : 0;
        if (e < -128)
            e = -128;
        if (e > 127)
            e = 127;
        rec[4] = (unsigned)floor(noise / ldexp(1.0, e) + 0.5);
        put(&rec[5], 7, 0, (unsigned)e);
        for (p = 0; p < d->npre; p++) {
            const ipr_det_result *rr = &res[d->pre[p].root];
            double v;
            if (!rr->det[p])
                continue;
            ndet++;
            v = floor(rr->power[p] / ldexp(1.0, e) + 0.5);
            rec[8 + 2 * p] = 1u | (((unsigned)floor(rr->delay[p] + 0.5) & 0xffffffu) << 8);
            rec[9 + 2 * p] = v > 4294967295.0 ? 0xffffffffu : (unsigned)v;
        }
    }
    put(&rec[0], 22, 16, (unsigned)ndet);
}

/* selection of the K strongest candidates of one frequency occasion */
static int select_slots(const ipr_desc_t *d, const ipr_det_result *res, const int *exps,
                        int e_rec, int gamma, int fixed, int *slot_pre)
{
    int cand[64];
    double rank[64];
    int ncand = 0;
    int p;
    int a;
    int b;

    for (p = 0; p < d->npre; p++) {
        const ipr_det_result *rr = &res[d->pre[p].root];
        int e_p = exps[d->pre[p].root];

        if (!rr->det[p] || rr->kind[p] != 0)
            continue;
        if (fixed) {
            unsigned long long t_gamma =
                ((unsigned long long)gamma * (unsigned long long)rr->noise) >> 8;
            int sh = e_rec - e_p;
            if ((unsigned long long)rr->power[p] < t_gamma)
                continue;
            rank[ncand] = sh >= 32 ? 0.0 : (double)((unsigned long long)rr->power[p] >> sh);
        } else {
            if (rr->power[p] < gamma / 256.0 * rr->noise)
                continue;
            rank[ncand] = rr->power[p];
        }
        cand[ncand++] = p;
    }

    /* stable order, so a tie keeps the lower preamble first */
    for (a = 1; a < ncand; a++)
        for (b = a; b > 0 && rank[b] > rank[b - 1]; b--) {
            double t = rank[b];
            int q = cand[b];
            rank[b] = rank[b - 1];
            cand[b] = cand[b - 1];
            rank[b - 1] = t;
            cand[b - 1] = q;
        }
    for (a = 0; a < ncand && a < d->k; a++)
        slot_pre[a] = cand[a];
    return a;
}

/* first-search entries of the selected preambles into the second search's record */
static void merge_record(const unsigned int *first, const int *slot_pre, int nsel,
                         unsigned int *rec)
{
    int ndet = 0;
    int j;
    int p;

    for (j = 0; j < nsel; j++) {
        p = slot_pre[j];
        rec[8 + 2 * p] = first[8 + 2 * p] | 2u;
        rec[9 + 2 * p] = first[9 + 2 * p];
    }
    rec[6] = first[4];
    rec[7] = first[5] & 0xffu;
    for (p = 0; p < 64; p++)
        ndet += (int)(rec[8 + 2 * p] & 1u);
    put(&rec[0], 22, 16, (unsigned)ndet);
}

/* cancelled peaks that the second search holds off */
static void set_cancelled(ipr_det_ctx *ctx, const ipr_desc_t *d, const ipr_det_result *res,
                          const int *exps, const int *slot_pre, int nsel)
{
    int j;

    ctx->ncanc = nsel;
    for (j = 0; j < nsel; j++) {
        int p = slot_pre[j];
        int r = d->pre[p].root;
        ctx->canc_root[j] = r;
        ctx->canc_bin[j] = res[r].bin[p];
        ctx->canc_power[j] = res[r].power[p];
        ctx->canc_exp[j] = exps[r];
    }
}

/* cancellation in the double-precision spectra of one frequency occasion */
static void cancel_double(const ipr_desc_t *d, int f, ipr_cplx *spec, int ns,
                          const int *slot_pre, int nsel, const ipr_det_result *res,
                          ipr_cplx *work)
{
    int n = d->fft_n;
    int length = d->length;
    double *re = (double *)work;
    double *im = re + length;
    int hit[IPR_MAX_K];
    int root[IPR_MAX_K];
    double pos[IPR_MAX_K];
    int i;
    int j;
    int k;

    for (j = 0; j < nsel; j++) {
        int p = slot_pre[j];
        hit[j] = 1;
        root[j] = d->root[d->pre[p].root];
        pos[j] = res[d->pre[p].root].x256[p];
    }
    for (i = 0; i < ns; i++) {
        ipr_cplx *y = spec + (size_t)i * n;
        for (k = 0; k < length; k++) {
            ipr_cplx v = y[((d->bin[f] + k) % n + n) % n];
            re[k] = v.re;
            im[k] = v.im;
        }
        ipr_cancel_double(length, log2_of(d->ifft_n), nsel, hit, root, pos, re, im);
        for (k = 0; k < length; k++) {
            ipr_cplx *v = &y[((d->bin[f] + k) % n + n) % n];
            v->re = re[k];
            v->im = im[k];
        }
    }
}

/* cancellation in the store words of one frequency occasion */
static void cancel_fixed(const ipr_desc_t *d, int ns, const int *slot_pre, int nsel,
                         const ipr_det_result *res, int *raw_i, int *raw_q)
{
    int log2m = log2_of(d->ifft_n);
    long long span = 1LL << (log2m + 8);
    int hit[IPR_MAX_K];
    int root[IPR_MAX_K];
    unsigned pos[IPR_MAX_K];
    int i;
    int j;

    for (j = 0; j < nsel; j++) {
        int p = slot_pre[j];
        long long x = (long long)res[d->pre[p].root].x256[p];
        hit[j] = 1;
        root[j] = d->root[d->pre[p].root];
        pos[j] = (unsigned)(((x % span) + span) % span);
    }
    for (i = 0; i < ns; i++)
        ipr_cancel_fixed(d->length, log2m, nsel, hit, root, pos, raw_i + i * d->length,
                         raw_q + i * d->length);
}

ipr_sic_probe_t ipr_sic_probe[2][IPR_MAX_FO];
ipr_det_result ipr_first_double[IPR_MAX_FO][64];
ipr_det_result ipr_first_fixed[IPR_MAX_FO][64];

static void probe_first(int mode, int f, const ipr_desc_t *d, const ipr_det_result *res,
                        const int *slot_pre, int nsel)
{
    ipr_sic_probe_t *pr = &ipr_sic_probe[mode][f];
    int j;

    pr->nsel = nsel;
    for (j = 0; j < nsel; j++) {
        int p = slot_pre[j];
        pr->pre[j] = p;
        pr->bin[j] = res[d->pre[p].root].bin[p];
        pr->first[j] = res[d->pre[p].root].power[p];
        pr->second[j] = 0.0;
    }
}

/* second-search power at the bin of each cancelled peak, at the first search's exponent */
static void probe_second(int mode, int f, const ipr_desc_t *d, int r, const double *prof,
                         int e_2, const int *slot_pre, int nsel, const int *first_exps)
{
    ipr_sic_probe_t *pr = &ipr_sic_probe[mode][f];
    int j;

    for (j = 0; j < nsel; j++)
        if (d->pre[slot_pre[j]].root == r)
            pr->second[j] = ldexp(prof[pr->bin[j]], e_2 - first_exps[r]);
}

/* detector results of the double mode, kept for the accuracy program */
ipr_det_result ipr_last_double[IPR_MAX_FO][64];
ipr_det_result ipr_last_fixed[IPR_MAX_FO][64];

int ipr_rx_double(const ipr_desc_t *d, int seq_start, int alpha, int beta,
                  int gamma, unsigned int *recs)
{
    int streams[8];
    int ns = stream_list(d, streams);
    int n = d->fft_n;
    int m = d->ifft_n;
    int length = d->length;
    int kept = d->nrep * n;
    ipr_cplx *spec = malloc(sizeof(ipr_cplx) * (size_t)n * (size_t)ns);
    ipr_cplx *bx = malloc(sizeof(ipr_cplx) * (size_t)kept);
    ipr_cplx *root = malloc(sizeof(ipr_cplx) * (size_t)length);
    ipr_cplx *work = malloc(sizeof(ipr_cplx) * (size_t)m);
    double *prof = malloc(sizeof(double) * (size_t)m);
    ipr_det_ctx ctx;
    int exps[64];
    int i;
    int f;
    int r;
    int k;

    if (spec == NULL || bx == NULL || root == NULL || work == NULL || prof == NULL) {
        free(spec);
        free(bx);
        free(root);
        free(work);
        free(prof);
        return IPR_ERR_FULL;
    }

    /* band extraction, repetition sum and forward transform */
    for (i = 0; i < ns; i++) {
        ipr_cplx *y = spec + (size_t)i * n;
        int p;
        band_extract_double(d, seq_start, streams[i], bx);
        memset(y, 0, sizeof(ipr_cplx) * (size_t)n);
        for (p = 0; p < kept; p++) {
            y[p % n].re += bx[p].re;
            y[p % n].im += bx[p].im;
        }
        ipr_fft(y, n, 0);
    }

    det_context(d, alpha, beta, &ctx, 0);
    memset(exps, 0, sizeof(exps));
    for (f = 0; f < d->nfo; f++) {
        unsigned int *rec = recs + f * IPR_REC_WORDS;
        unsigned int first[IPR_REC_WORDS];
        int slot_pre[IPR_MAX_K];
        int nsel = 0;
        int pass;

        ctx.ncanc = 0;
        ipr_sic_probe[IPR_MODE_DOUBLE][f].nsel = 0;
        for (pass = 0; pass <= (d->k > 0); pass++) {
            if (pass == 1) {
                memcpy(first, rec, sizeof(first));
                memcpy(ipr_first_double[f], ipr_last_double[f], sizeof(ipr_first_double[f]));
                nsel = select_slots(d, ipr_first_double[f], exps, 0, gamma, 0, slot_pre);
                set_cancelled(&ctx, d, ipr_first_double[f], exps, slot_pre, nsel);
                probe_first(IPR_MODE_DOUBLE, f, d, ipr_first_double[f], slot_pre, nsel);
                cancel_double(d, f, spec, ns, slot_pre, nsel, ipr_first_double[f], work);
            }
            for (r = 0; r < d->nroot; r++) {
                ipr_profile pf;
                root_exact(length, d->root[r], root);
                memset(prof, 0, sizeof(double) * (size_t)m);
                for (i = 0; i < ns; i++) {
                    const ipr_cplx *y = spec + (size_t)i * n;
                    memset(work, 0, sizeof(ipr_cplx) * (size_t)m);
                    for (k = 0; k < length; k++) {
                        ipr_cplx v = y[((d->bin[f] + k) % n + n) % n];
                        work[k].re = v.re * root[k].re + v.im * root[k].im;
                        work[k].im = v.im * root[k].re - v.re * root[k].im;
                    }
                    ipr_fft(work, m, 1);
                    for (k = 0; k < m; k++)
                        prof[k] += work[k].re * work[k].re + work[k].im * work[k].im;
                }
                pf.root_slot = r;
                pf.exponent = 0;
                pf.power = prof;
                pf.sum = 0.0;
                for (k = 0; k < m; k++)
                    pf.sum += prof[k];
                ipr_detect_profile(&ctx, &pf, 0, &ipr_last_double[f][r]);
                if (pass == 1)
                    probe_second(IPR_MODE_DOUBLE, f, d, r, prof, 0, slot_pre, nsel, exps);
            }
            finish_record(d, f, ipr_last_double[f], d->nroot, exps, rec, 0);
        }
        if (d->k > 0)
            merge_record(first, slot_pre, nsel, rec);
    }

    free(spec);
    free(bx);
    free(root);
    free(work);
    free(prof);
    return d->nfo;
}

int ipr_rx_fixed(const ipr_desc_t *d, int seq_start, int alpha, int beta,
                 int gamma, unsigned int *recs)
{
    int streams[8];
    int ns = stream_list(d, streams);
    int n = d->fft_n;
    int log2n = log2_of(n);
    int m = d->ifft_n;
    int log2m = log2_of(m);
    int length = d->length;
    int kept = d->nrep * n;
    int *spec_i = malloc(sizeof(int) * (size_t)n * (size_t)ns);
    int *spec_q = malloc(sizeof(int) * (size_t)n * (size_t)ns);
    int spec_exp[8];
    short *bx_i = malloc(sizeof(short) * (size_t)kept);
    short *bx_q = malloc(sizeof(short) * (size_t)kept);
    int *ring_i = malloc(sizeof(int) * (size_t)n);
    int *ring_q = malloc(sizeof(int) * (size_t)n);
    int *root_i = malloc(sizeof(int) * (size_t)length);
    int *root_q = malloc(sizeof(int) * (size_t)length);
    int *a_i = malloc(sizeof(int) * (size_t)length * 8);
    int *a_q = malloc(sizeof(int) * (size_t)length * 8);
    int *raw_i = malloc(sizeof(int) * (size_t)length * 8);
    int *raw_q = malloc(sizeof(int) * (size_t)length * 8);
    int *z_i = malloc(sizeof(int) * (size_t)m);
    int *z_q = malloc(sizeof(int) * (size_t)m);
    int *w_i = malloc(sizeof(int) * (size_t)m);
    int *w_q = malloc(sizeof(int) * (size_t)m);
    unsigned long long *acc = malloc(sizeof(unsigned long long) * (size_t)m);
    double *prof = malloc(sizeof(double) * (size_t)m);
    int a_exp[8];
    ipr_det_ctx ctx;
    int exps[64];
    int i;
    int f;
    int r;
    int k;
    int rc = d->nfo;

    if (!spec_i || !spec_q || !bx_i || !bx_q || !ring_i || !ring_q || !root_i || !root_q ||
        !a_i || !a_q || !raw_i || !raw_q || !z_i || !z_q || !w_i || !w_q || !acc || !prof) {
        rc = IPR_ERR_FULL;
        goto done;
    }

    /* band extraction, repetition sum, normalisation and forward transform */
    for (i = 0; i < ns; i++) {
        unsigned orv = 0;
        int sh;
        int p;

        ipr_fx_band_extract(d, seq_start, streams[i], bx_i, bx_q);
        memset(ring_i, 0, sizeof(int) * (size_t)n);
        memset(ring_q, 0, sizeof(int) * (size_t)n);
        for (p = 0; p < kept; p++) {
            ring_i[p % n] += bx_i[p];
            ring_q[p % n] += bx_q[p];
        }
        for (p = 0; p < n; p++) {
            orv |= (unsigned)(ring_i[p] >= 0 ? ring_i[p] : -ring_i[p] - 1);
            orv |= (unsigned)(ring_q[p] >= 0 ? ring_q[p] : -ring_q[p] - 1);
        }
        sh = ipr_len_bits(orv) - 17;
        if (orv == 0)
            sh = -17;
        for (p = 0; p < n; p++) {
            if (sh <= 0) {
                ring_i[p] = ring_i[p] * (1 << -sh);
                ring_q[p] = ring_q[p] * (1 << -sh);
            } else {
                ring_i[p] = sat(((long long)ring_i[p] + (1LL << (sh - 1))) >> sh, 18);
                ring_q[p] = sat(((long long)ring_q[p] + (1LL << (sh - 1))) >> sh, 18);
            }
        }
        spec_exp[i] = sh + ipr_fx_fft(ring_i, ring_q, log2n, 0, spec_i + (size_t)i * n, spec_q + (size_t)i * n);
    }

    det_context(d, alpha, beta, &ctx, 1);
    for (f = 0; f < d->nfo; f++) {
        unsigned int *rec = recs + f * IPR_REC_WORDS;
        unsigned int first[IPR_REC_WORDS];
        int first_exps[64];
        int slot_pre[IPR_MAX_K];
        int nsel = 0;
        int pass;

        /* subcarrier extraction into the store */
        for (i = 0; i < ns; i++)
            for (k = 0; k < length; k++) {
                int b = ((d->bin[f] + k) % n + n) % n;
                raw_i[i * length + k] = spec_i[(size_t)i * n + b];
                raw_q[i * length + k] = spec_q[(size_t)i * n + b];
            }

        ctx.ncanc = 0;
        ipr_sic_probe[IPR_MODE_FIXED][f].nsel = 0;
        for (pass = 0; pass <= (d->k > 0); pass++) {
            if (pass == 1) {
                memcpy(first, rec, sizeof(first));
                memcpy(first_exps, exps, sizeof(first_exps));
                memcpy(ipr_first_fixed[f], ipr_last_fixed[f], sizeof(ipr_first_fixed[f]));
                nsel = select_slots(d, ipr_first_fixed[f], first_exps, (signed char)(first[5] & 0xffu),
                                    gamma, 1, slot_pre);
                set_cancelled(&ctx, d, ipr_first_fixed[f], first_exps, slot_pre, nsel);
                probe_first(IPR_MODE_FIXED, f, d, ipr_first_fixed[f], slot_pre, nsel);
                cancel_fixed(d, ns, slot_pre, nsel, ipr_first_fixed[f], raw_i, raw_q);
            }

            /* normalisation per stream */
            for (i = 0; i < ns; i++) {
                int sh = ipr_cancel_shift(length, raw_i + i * length, raw_q + i * length);
                for (k = 0; k < length; k++) {
                    long long vi = (long long)raw_i[i * length + k] * (1LL << sh);
                    long long vq = (long long)raw_q[i * length + k] * (1LL << sh);
                    a_i[i * length + k] = sat((vi + 2) >> 2, 16);
                    a_q[i * length + k] = sat((vq + 2) >> 2, 16);
                }
                a_exp[i] = sat((long long)spec_exp[i] - sh + 1, 8);
            }

            for (r = 0; r < d->nroot; r++) {
                ipr_profile pf;
                int e_run = 0;
                double total = 0.0;

                ipr_fx_root(length, d->root[r], root_i, root_q);
                for (i = 0; i < ns; i++) {
                    int e_i;
                    int t_i;
                    for (k = 0; k < m; k++) {
                        z_i[k] = 0;
                        z_q[k] = 0;
                    }
                    for (k = 0; k < length; k++) {
                        long long ai = a_i[i * length + k];
                        long long aq = a_q[i * length + k];
                        long long p_i = ai * root_i[k] + aq * root_q[k];
                        long long p_q = aq * root_i[k] - ai * root_q[k];
                        z_i[k] = sat((p_i + (1 << 13)) >> 14, 18);
                        z_q[k] = sat((p_q + (1 << 13)) >> 14, 18);
                    }
                    e_i = a_exp[i] + ipr_fx_fft(z_i, z_q, log2m, 1, w_i, w_q);
                    e_i = (signed char)(unsigned char)(e_i & 0xff);
                    t_i = 2 * e_i + 6;
                    for (k = 0; k < m; k++) {
                        unsigned long long pw = (unsigned long long)((long long)w_i[k] * w_i[k] + (long long)w_q[k] * w_q[k]);
                        int shift_p;
                        unsigned long long term;
                        if (i == 0) {
                            shift_p = t_i - 2 * e_i;
                            acc[k] = shift_p >= 37 ? 0 : (pw + (1ULL << (shift_p - 1))) >> shift_p;
                        } else {
                            int e_new = t_i > e_run ? t_i : e_run;
                            int shift_a = e_new - e_run;
                            unsigned long long prev = acc[k];
                            unsigned long long sum;
                            if (shift_a >= 37)
                                prev = 0;
                            else if (shift_a > 0)
                                prev = (prev + (1ULL << (shift_a - 1))) >> shift_a;
                            shift_p = e_new - 2 * e_i;
                            term = shift_p >= 37 ? 0 : (pw + (1ULL << (shift_p - 1))) >> shift_p;
                            sum = prev + term;
                            acc[k] = sum > 0xffffffffull ? 0xffffffffull : sum;
                        }
                    }
                    e_run = i == 0 ? t_i : (t_i > e_run ? t_i : e_run);
                }
                for (k = 0; k < m; k++) {
                    prof[k] = (double)acc[k];
                    total += prof[k];
                }
                pf.root_slot = r;
                pf.exponent = sat(e_run, 8);
                pf.power = prof;
                pf.sum = total;
                exps[r] = pf.exponent;
                ipr_detect_profile(&ctx, &pf, 1, &ipr_last_fixed[f][r]);
                if (pass == 1)
                    probe_second(IPR_MODE_FIXED, f, d, r, prof, pf.exponent, slot_pre, nsel, first_exps);
            }
            finish_record(d, f, ipr_last_fixed[f], d->nroot, exps, rec, 1);
        }
        if (d->k > 0)
            merge_record(first, slot_pre, nsel, rec);
    }

done:
    free(spec_i);
    free(spec_q);
    free(bx_i);
    free(bx_q);
    free(ring_i);
    free(ring_q);
    free(root_i);
    free(root_q);
    free(a_i);
    free(a_q);
    free(raw_i);
    free(raw_q);
    free(z_i);
    free(z_q);
    free(w_i);
    free(w_q);
    free(acc);
    free(prof);
    return rc;
}
