#include <limits.h>

#include "ipr_internal.h"

#define T_FE_SHORT 192
#define T_FE_LONG 1152
#define FFT_GAP 16
#define T_FL_BASE 72
#define T_CS 112
#define T_CL_BASE 72
#define DET_GAP 4
#define T_DS_BASE 32
#define T_DL_BASE 104
#define T_REC 48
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
}

static long long max2(long long a, long long b)
{
    return a > b ? a : b;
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
    long long t_dl;
    long long work;
    long long e;
    long long a;
    long long c_end;
    long long s_end;
    long long d_end;
    long long r_end;
    int k;

    if (!s->started)
        ipr_sched_clear(s);
    for (k = 0; k < 8; k++)
        streams += (d->smask >> k) & 1;
    work = profiles * corr;

    /* detector tail of the last root */
    for (k = 0; k < d->npre; k++)
        if (d->pre[k].root == d->nroot - 1)
            last_windows += 1 + d->pre[k].nalias;
    t_dl = T_DL_BASE + 3 * last_windows;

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
    r_end = max2(max2(d_end, s->rec_free + s->rec_pend), e + s->rec_pend) + d->nfo * T_REC;

    if (commit) {
        s->fft_free = a + streams * job;
        s->fft_prev = d->fft_n;
        s->corr_free = c_end;
        s->det_free = s_end;
        s->rec_free = r_end;
        s->rec_pend = 0;
    }
    return r_end - e + fabric_allow;
}

void ipr_sched_reject(ipr_sched *s, int nfo)
{
    if (!s->started)
        ipr_sched_clear(s);
    s->rec_pend += (long long)nfo * T_REC;
}
