#include <limits.h>

#include "ipr_internal.h"

#define T_FE_SHORT 192
#define T_FE_LONG 1152
#define FFT_GAP 16
#define T_FL_BASE 72
#define T_CS 112
#define T_CL_BASE 72
#define DET_GAP 4
#define DET_WINDOW_GAP 12
#define DET_START_GAP 24
#define T_DS_BASE 32
#define T_DL_BASE 104
#define T_REC 48
#define T_SEL 48
#define T_XG 40
#define T_XE 64
#define T_MG 16
#define HALF_WORDS 844
#define NEVER (LLONG_MIN / 4)

void ipr_sched_clear(ipr_sched *s)
{
    s->started = 1;
    s->fft_free = NEVER;
    s->fft_prev = 0;
    s->corr_free = NEVER;
    s->det_free = NEVER;
    s->rec_free = NEVER;
    s->rec_pend = 0;
    s->rel_free[0] = NEVER;
    s->rel_free[1] = NEVER;
    s->next_half = 0;
    s->last_half = -1;
}

static long long max2(long long a, long long b)
{
    return a > b ? a : b;
}

int ipr_store_words(int length)
{
    return (length + 3) / 4 + 1;
}

static int bit_length(int v)
{
    int n = 0;

    while (v > 0) {
        n++;
        v >>= 1;
    }
    return n;
}

static int both_halves(const ipr_desc_t *d)
{
    return d->nfo * ipr_store_words(d->length) > HALF_WORDS;
}

int ipr_sched_half_late(ipr_sched *s, const ipr_desc_t *d, long long last)
{
    long long first_word = 4 * last + d->fft_n / 4;

    if (!s->started)
        ipr_sched_clear(s);
    if (both_halves(d))
        return s->rel_free[0] > first_word || s->rel_free[1] > first_word;
    return s->rel_free[s->next_half] > first_word;
}

long long ipr_bound(ipr_sched *s, const ipr_desc_t *d, long long last,
                    int fabric_allow, int commit)
{
    long long t_fe = d->dec <= 2 ? T_FE_SHORT : T_FE_LONG;
    long long job = d->fft_n / 4 + FFT_GAP;
    long long t_fl = d->fft_n / 4 + T_FL_BASE;
    long long corr = d->ifft_n / 4;
    long long t_cl = d->ifft_n / 4 + T_CL_BASE;
    long long det = d->ifft_n / 4 + DET_GAP;
    long long t_ds = d->ifft_n / 2 + T_DS_BASE;
    long long profiles = (long long)d->nfo * d->nroot;
    long long streams = 0;
    long long last_windows = 0;
    long long root_windows[64] = {0};
    long long most_windows = 0;
    long long excess;
    long long t_dl;
    long long work;
    long long e;
    long long a;
    long long c_end;
    long long s_end;
    long long d_end;
    long long r_end;
    long long c_last;
    long long s_last;
    int k;

    if (!s->started)
        ipr_sched_clear(s);
    for (k = 0; k < 8; k++)
        streams += (d->smask >> k) & 1;
    work = profiles * corr;

    /* windows of every root */
    for (k = 0; k < d->npre; k++)
        root_windows[d->pre[k].root & 63] += 1 + d->pre[k].nalias;
    for (k = 0; k < 64; k++)
        most_windows = max2(most_windows, root_windows[k]);
    if (d->nroot >= 1 && d->nroot <= 64)
        last_windows = root_windows[d->nroot - 1];

    /* profiles with more than M/4 - 12 windows slow the detector down */
    excess = max2(0, most_windows + DET_WINDOW_GAP - d->ifft_n / 4);
    det += excess;
    t_ds += max2(0, most_windows + DET_START_GAP - d->ifft_n / 4);
    t_dl = T_DL_BASE + 3 * (excess > 0 ? most_windows : last_windows);

    e = 4 * last;
    a = max2(e + t_fe, s->fft_free);

    /* the core takes a job of another size only once the last one has left */
    if (s->fft_prev != 0 && s->fft_prev != d->fft_n)
        a = max2(e + t_fe, s->fft_free + s->fft_prev / 4 + T_FL_BASE);

    c_end = max2(s->corr_free + streams * work,
                 a + t_fl + T_CS + job + work + (streams - 1) * max2(job, work));
    s_end = max2(s->det_free + profiles * det,
                 c_end + t_cl + t_ds + (profiles - 1) * (det - corr));
    d_end = s_end + t_dl;
    c_last = c_end;
    s_last = s_end;

    /* second search after selection and cancellation */
    if (d->k > 0) {
        long long words = ipr_store_words(d->length);
        long long n_l = bit_length(d->length);
        long long gen = max2(max2((d->length + 3) / 4, 20 + 5 * n_l), words);
        long long first_beat = 24 + 5 * n_l;
        long long t_x = first_beat + d->nfo * (gen + (streams - 1) * words + T_XG) +
                        d->nfo * d->k * (gen + (max2(streams, 2) - 1) * words + T_XG) + words + T_XE;
        long long x_end = d_end + T_SEL + t_x;

        c_last = x_end + T_CS + streams * work;
        s_last = c_last + t_cl + t_ds + (profiles - 1) * (det - corr);
        d_end = s_last + t_dl + T_MG;
    }
    r_end = max2(max2(d_end, s->rec_free + s->rec_pend), e + s->rec_pend) + d->nfo * T_REC;

    if (commit) {
        s->fft_free = a + streams * job;
        s->fft_prev = d->fft_n;
        s->corr_free = c_last;
        s->det_free = s_last;
        s->rec_free = r_end;
        s->rec_pend = 0;
        if (both_halves(d)) {
            s->rel_free[0] = c_last;
            s->rel_free[1] = c_last;
            s->last_half = 2;
            s->next_half = 0;
        } else {
            s->rel_free[s->next_half] = c_last;
            s->last_half = s->next_half;
            s->next_half ^= 1;
        }
    }
    return r_end - e + fabric_allow;
}

void ipr_sched_reject(ipr_sched *s, int nfo)
{
    if (!s->started)
        ipr_sched_clear(s);
    s->rec_pend += (long long)nfo * T_REC;
}
