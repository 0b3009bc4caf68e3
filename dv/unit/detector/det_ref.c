#include "det_ref.h"

#include <math.h>
#include <stdlib.h>

#define MASK_ENTRIES 32
#define FRAC 256
#define MASK_SET 4

typedef struct {
    int lag;      /* start lag c */
    int width;    /* N */
    int first;    /* b_s */
    int end;      /* b_e, or -1 for N = L */
    int pre;      /* position among the profile's preambles */
    int ordinal;
} window_t;

typedef struct {
    int valid;
    int bin;
    uint32_t power;
    int ordinal;  /* window that found it */
    int holder;   /* window that holds it after assignment */
    int64_t t256;
    int64_t x256;
    int outside;  /* -1 on b_s - 1, 1 on b_e, 0 inside the window */
} peak_t;

static int bit_length64(uint64_t value)
{
    int n = 0;
    while (value) {
        n++;
        value >>= 1;
    }
    return n;
}

static double ideal_power(double x, int len, int size)
{
    if (x == 0.0)
        return 1.0;
    double ratio = sin(M_PI * x * len / size) / (len * sin(M_PI * x / size));
    return ratio * ratio;
}

static double estimate(double t, int len, int size)
{
    double left = ideal_power(-1.0 - t, len, size);
    double centre = ideal_power(-t, len, size);
    double right = ideal_power(1.0 - t, len, size);
    return (right - left) / (2.0 * (2.0 * centre - left - right));
}

int det_bias(int len, int m, int q)
{
    int size = 1 << m;
    double target = (double)q / FRAC;
    double t;
    if (estimate(0.5, len, size) < target) {
        t = 0.5;
    } else {
        double low = 0.0, high = 0.5;
        for (int step = 0; step < 60; step++) {
            double mid = 0.5 * (low + high);
            if (estimate(mid, len, size) < target)
                low = mid;
            else
                high = mid;
        }
        t = 0.5 * (low + high);
    }
    return (int)floor(FRAC * t + 0.5);
}

int det_mask(int x)
{
    if (x >= MASK_ENTRIES)
        return 0;
    if (x == 0)
        return 65535;
    double v = floor(65536.0 * 4.0 / ((M_PI * x) * (M_PI * x)));
    return v > 65535.0 ? 65535 : (int)v;
}

static int lag_cell(int bin, int len, int m)
{
    return (int)(((int64_t)bin * len) >> m);
}

static int64_t pos256(int64_t x, int len, int m)
{
    int n = bit_length64((uint64_t)len);
    int64_t recip = ((((int64_t)1 << (n + 24)) / len) + 1) >> 1;
    int h = n + 15 - m;
    return (x * recip + ((int64_t)1 << (h - 1))) >> h;
}

static int lowest_bin(int lag, int len, int m)
{
    int b = 0;
    while (lag_cell(b, len, m) != lag)
        b++;
    return b;
}

/* v mod period, in -period/2 .. period/2 */
static int64_t centred_mod(int64_t v, int64_t period)
{
    int64_t r = ((v % period) + period) % period;
    return 2 * r >= period ? r - period : r;
}

/* peak o stronger than peak c */
static int stronger(const peak_t *o, const peak_t *c)
{
    if (o->power != c->power)
        return o->power > c->power;
    return o->ordinal < c->ordinal;
}

uint32_t det_canc_power(uint32_t power, int exp_c, int exp_2)
{
    if (exp_c >= exp_2) {
        int up = exp_c - exp_2;
        if (power == 0)
            return 0;
        if (up >= 32)
            return 0xffffffffu;
        uint64_t v = (uint64_t)power << up;
        return v > 0xffffffffull ? 0xffffffffu : (uint32_t)v;
    }
    int down = exp_2 - exp_c;
    return down >= 32 ? 0 : power >> down;
}

static int cyclic_distance(int a, int b, int size)
{
    int dist = abs(a - b);
    return size - dist < dist ? size - dist : dist;
}

uint32_t det_ref_profile(const det_cfg_t *cfg, const uint32_t *bins, uint64_t pf_sum,
                         const det_pre_t *pre, int npre, det_res_t *out)
{
    return det_ref_search(cfg, bins, pf_sum, pre, npre, out, NULL, NULL, 0, 0);
}

uint32_t det_ref_search(const det_cfg_t *cfg, const uint32_t *bins, uint64_t pf_sum,
                        const det_pre_t *pre, int npre, det_res_t *out, det_peak_t *sel,
                        const det_canc_t *canc, int ncanc, int exp)
{
    int len = cfg->len, m = cfg->log2m, size = 1 << m;
    /* two samples at 122.88 Msps in 1/256 bin, E256 = floor(2^(m + 9 - f) / D) */
    int edge_log2 = m + 9 - cfg->fft_log2;
    int64_t edge = edge_log2 < 0 ? 0 : ((int64_t)1 << edge_log2) / cfg->dec;
    window_t win[DET_MAX_WIN];
    peak_t peak[DET_MAX_WIN];
    int nwin = 0;

    /* noise floor */
    uint64_t mean = pf_sum >> m;
    if (mean > 0xffffffffull)
        mean = 0xffffffffull;
    uint64_t t_alpha = ((uint64_t)cfg->alpha * mean) >> 8;
    uint64_t noise_sum = 0;
    int noise_count = 0;
    for (int b = 0; b < size; b++) {
        if (bins[b] < t_alpha) {
            noise_sum += bins[b];
            noise_count++;
        }
    }
    uint32_t noise = noise_count ? (uint32_t)(noise_sum / (uint64_t)noise_count) : (uint32_t)mean;
    uint64_t t_beta = ((uint64_t)cfg->beta * noise) >> 8;

    /* windows */
    for (int i = 0; i < npre; i++) {
        for (int kind = 0; kind <= pre[i].nalias && kind < 3; kind++) {
            int offset = kind == 0 ? 0 : pre[i].alias[kind - 1];
            int shift = (pre[i].cv + offset) % len;
            window_t *w = &win[nwin++];
            w->lag = (len - shift) % len;
            w->width = pre[i].ncs ? pre[i].ncs : len;
            w->pre = i;
            w->ordinal = 3 * i + kind;
            w->first = lowest_bin(w->lag, len, m);
            w->end = w->width < len ? lowest_bin((w->lag + w->width) % len, len, m) : -1;
        }
    }

    /* a window stops at the first start or end bin of any window of the profile */
    static unsigned char boundary[DET_MAX_BINS];
    static unsigned char covered[DET_MAX_BINS];
    for (int b = 0; b < size; b++) {
        boundary[b] = 0;
        covered[b] = 0;
    }
    for (int k = 0; k < nwin; k++) {
        boundary[win[k].first] = 1;
        if (win[k].end >= 0)
            boundary[win[k].end] = 1;
    }
    int last[DET_MAX_WIN];
    for (int k = 0; k < nwin; k++) {
        const window_t *w = &win[k];
        last[k] = w->first;
        covered[w->first] = 1;
        for (int t = 1; t < size; t++) {
            int b = (w->first + t) & (size - 1);
            int rel_lag = ((lag_cell(b, len, m) - w->lag) % len + len) % len;
            if (rel_lag >= w->width || boundary[b])
                break;
            covered[b] = 1;
            last[k] = b;
        }
    }

    /* window maxima, peak bin, peak test, interpolation, assignment */
    for (int k = 0; k < nwin; k++) {
        window_t *w = &win[k];
        peak_t *p = &peak[k];
        int top_bin = w->first;
        for (int b = w->first; b != last[k];) {
            b = (b + 1) & (size - 1);
            if (bins[b] > bins[top_bin])
                top_bin = b;
        }
        int before = (w->first - 1) & (size - 1);
        int after = (top_bin + 1) & (size - 1);
        int best = top_bin;
        int place = (top_bin - w->first) & (size - 1);
        p->outside = 0;
        if (top_bin == w->first && !covered[before] && bins[before] >= bins[w->first]) {
            best = before;
            place = -1;
            p->outside = -1;
        } else if (w->end >= 0 && after == w->end && !covered[after] && bins[after] > bins[top_bin]) {
            best = after;
            place = (after - w->first) & (size - 1);
            p->outside = 1;
        }
        uint32_t centre = bins[best];
        uint32_t left = bins[(best - 1) & (size - 1)];
        uint32_t right = bins[(best + 1) & (size - 1)];
        p->valid = centre > t_beta && centre > left && centre >= right;
        p->bin = best;
        p->power = centre;
        p->ordinal = w->ordinal;
        p->holder = k;
        if (!p->valid)
            continue;

        int64_t num = (int64_t)right - (int64_t)left;
        int64_t den = 2 * (2 * (int64_t)centre - (int64_t)left - (int64_t)right);
        int s = bit_length64((uint64_t)den) - 16;
        if (s < 0)
            s = 0;
        int64_t num_abs = (num < 0 ? -num : num) >> s;
        int64_t den_s = den >> s;
        int64_t q = (2 * FRAC * num_abs + den_s) / (2 * den_s);
        if (q > FRAC / 2)
            q = FRAC / 2;
        int qc = det_bias(len, m, (int)q);
        if (num < 0)
            qc = -qc;
        if (num == 0)
            qc = 0;

        int64_t x256 = FRAC * (int64_t)best + qc;
        p->x256 = x256;
        int64_t rel = FRAC * ((int64_t)w->first + place) + qc - pos256(w->lag, len, m);
        int64_t span = pos256((int64_t)w->lag + w->width, len, m) - pos256(w->lag, len, m);
        int64_t t256 = rel;
        int back = 0;
        if (w->width < len && rel + edge >= span) {
            int next_lag = (w->lag + w->width) % len;
            for (int j = 0; j < nwin; j++) {
                if (win[j].lag == next_lag) {
                    p->holder = j;
                    t256 = rel - span;
                    break;
                }
            }
        } else if (w->width < len && rel + edge < 0) {
            /* back to the lowest window of N < L that ends where this one starts */
            for (int j = 0; j < nwin; j++) {
                if (win[j].width < len && (win[j].lag + win[j].width) % len == w->lag) {
                    p->holder = j;
                    back = 1;
                    t256 = rel + pos256((int64_t)win[j].lag + win[j].width, len, m) -
                           pos256(win[j].lag, len, m);
                    break;
                }
            }
        }
        p->t256 = t256 < 0 && !back ? 0 : t256;
    }

    /* a one-bin gap stays only with the window whose edge is nearer */
    for (int k = 0; k < nwin; k++) {
        peak_t *p = &peak[k];
        if (!p->valid || p->outside == 0)
            continue;
        int a = -1;
        int b = -1;
        if (p->outside > 0) {
            a = k;
            for (int j = 0; j < nwin && b < 0; j++)
                if (win[j].first == ((p->bin + 1) & (size - 1)))
                    b = j;
        } else {
            b = k;
            for (int j = 0; j < nwin && a < 0; j++)
                if (win[j].end == p->bin)
                    a = j;
        }
        if (a < 0 || b < 0)
            continue;
        int64_t period = FRAC * (int64_t)size;
        int64_t edge_a = p->outside > 0 ? pos256((int64_t)win[a].lag + win[a].width, len, m)
                                        : pos256((win[b].lag + len - 1) % len, len, m);
        int64_t d = centred_mod(p->x256 - edge_a, period);
        int64_t g = centred_mod(pos256(win[b].lag, len, m) - edge_a, period);
        if (p->outside > 0 ? 2 * d >= g : 2 * d < g)
            p->valid = 0;
    }

    /* masking set */
    int top[MASK_SET];
    int ntop = 0;
    for (int k = 0; k < nwin; k++) {
        if (!peak[k].valid)
            continue;
        int pos = ntop;
        while (pos > 0 && stronger(&peak[k], &peak[top[pos - 1]]))
            pos--;
        if (pos >= MASK_SET)
            continue;
        for (int j = (ntop < MASK_SET ? ntop : MASK_SET - 1); j > pos; j--)
            top[j] = top[j - 1];
        top[pos] = k;
        if (ntop < MASK_SET)
            ntop++;
    }

    int kept[DET_MAX_WIN];
    for (int k = 0; k < nwin; k++) {
        kept[k] = peak[k].valid;
        if (!kept[k])
            continue;
        for (int j = 0; j < ntop; j++) {
            const peak_t *o = &peak[top[j]];
            if (top[j] == k || !stronger(o, &peak[k]))
                continue;
            int dist = abs(peak[k].bin - o->bin);
            if (size - dist < dist)
                dist = size - dist;
            int x = (int)(((int64_t)dist * len) >> m);
            uint64_t level = ((uint64_t)o->power * (uint64_t)det_mask(x)) >> 16;
            if ((uint64_t)peak[k].power < level)
                kept[k] = 0;
        }
        /* skirt of the cancelled peaks: their main lobe and their leakage mask */
        for (int c = 0; c < ncanc; c++) {
            int dist = cyclic_distance(peak[k].bin, canc[c].bin, size);
            int x = (int)(((int64_t)dist * len) >> m);
            uint64_t level =
                ((uint64_t)det_canc_power(canc[c].power, canc[c].exp, exp) * (uint64_t)det_mask(x)) >> 16;
            if (x == 0 || (uint64_t)peak[k].power < level)
                kept[k] = 0;
        }
    }

    /* decision per preamble */
    for (int i = 0; i < npre; i++) {
        int choice = -1;
        for (int k = 0; k < nwin; k++) {
            if (!kept[k] || win[peak[k].holder].pre != i)
                continue;
            if (choice < 0 || stronger(&peak[k], &peak[choice]))
                choice = k;
        }
        out[i].detect = choice >= 0;
        out[i].delay = 0;
        out[i].power = 0;
        if (sel) {
            sel[i].main = choice >= 0 && win[peak[choice].holder].ordinal % 3 == 0;
            sel[i].power = choice >= 0 ? peak[choice].power : 0;
            sel[i].bin = choice >= 0 ? peak[choice].bin : 0;
            sel[i].x256 = choice >= 0 ? peak[choice].x256 : 0;
        }
        if (choice >= 0) {
            int64_t scaled = peak[choice].t256 * cfg->dec * ((int64_t)1 << (cfg->fft_log2 + 4));
            out[i].delay = (uint32_t)((scaled + ((int64_t)1 << (m + 7))) >> (m + 8));
            out[i].power = peak[choice].power;
        }
    }
    return noise;
}

void det_fo_start(det_fo_t *fo)
{
    fo->count = 0;
    fo->exp = 0;
    fo->sum = 0;
}

static uint64_t shift_down(uint64_t value, int shift)
{
    return shift >= 38 ? 0 : value >> shift;
}

void det_fo_add(det_fo_t *fo, uint32_t noise, int exp)
{
    if (fo->count == 0) {
        fo->sum = noise;
        fo->exp = exp;
    } else if (exp > fo->exp) {
        fo->sum = shift_down(fo->sum, exp - fo->exp) + noise;
        fo->exp = exp;
    } else {
        fo->sum += shift_down(noise, fo->exp - exp);
    }
    fo->count++;
}

uint32_t det_fo_noise(const det_fo_t *fo)
{
    return fo->count ? (uint32_t)(fo->sum / (uint64_t)fo->count) : 0;
}

uint32_t det_fo_power(uint32_t power, int exp, int fo_exp)
{
    int shift = fo_exp - exp;
    return shift >= 32 ? 0 : power >> shift;
}

uint64_t det_gamma_level(uint32_t gamma, uint32_t noise)
{
    return ((uint64_t)gamma * (uint64_t)noise) >> 8;
}

int det_candidate(const det_res_t *res, const det_peak_t *peak, uint32_t gamma, uint32_t noise)
{
    return res->detect && peak->main && (uint64_t)peak->power >= det_gamma_level(gamma, noise);
}

/* the k candidates of largest record power, ties to the lower preamble; slot j holds a
   preamble index or -1, and the count of filled slots is returned */
int det_select(int k, int npre, const int *candidate, const uint32_t *power, int *slot)
{
    int taken[DET_MAX_PRE] = {0};
    int filled = 0;
    for (int j = 0; j < k; j++) {
        int best = -1;
        for (int p = 0; p < npre; p++) {
            if (!candidate[p] || taken[p])
                continue;
            if (best < 0 || power[p] > power[best])
                best = p;
        }
        slot[j] = best;
        if (best >= 0) {
            taken[best] = 1;
            filled++;
        }
    }
    return filled;
}

/* x_j, the refined position modulo the profile */
uint32_t det_pos(int64_t x256, int m)
{
    int64_t period = (int64_t)1 << (m + 8);
    return (uint32_t)(((x256 % period) + period) % period);
}
