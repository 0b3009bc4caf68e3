#include <limits.h>

#include "ipr_internal.h"

#define T_DL_BASE 128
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
    long long t_fe = d->dec <= 2 ? 768 : 4608;
    long long job = d->fft_n / 4 + 16;
    long long t_fl = d->fft_n / 4 + 128;
    long long corr = d->ifft_n / 4 + 4;
    long long t_cl = d->ifft_n / 4 + 128;
    long long streams = 0;
    long long last_windows = 0;
    long long t_dl;
    long long work;
    long long e;
    long long a;
    long long c_end;
    long long d_end;
    long long r_end;
    int k;

    if (!s->started)
        ipr_sched_clear(s);
    for (k = 0; k < 8; k++)
        streams += (d->smask >> k) & 1;
    work = (long long)d->nfo * d->nroot * corr;

    /* detector tail of the last root */
    for (k = 0; k < d->npre; k++)
        if (d->pre[k].root == d->nroot - 1)
            last_windows += 1 + d->pre[k].nalias;
    t_dl = T_DL_BASE + 3 * last_windows;

    e = 4 * last;
    a = max2(e + t_fe, s->fft_free);

    /* the core takes a job of another size only once the last one has left */
    if (s->fft_prev != 0 && s->fft_prev != d->fft_n)
        a = max2(e + t_fe, s->fft_free + s->fft_prev / 4 + 128);

    c_end = max2(s->corr_free + streams * work,
                 a + t_fl + job + work + (streams - 1) * max2(job, work));
    d_end = max2(s->det_free + work, c_end + t_cl + corr) + t_dl;
    r_end = max2(max2(d_end, s->rec_free + s->rec_pend), e + s->rec_pend) + d->nfo * T_REC;

    if (commit) {
        s->fft_free = a + streams * job;
        s->fft_prev = d->fft_n;
        s->corr_free = c_end;
        s->det_free = d_end - t_dl;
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
