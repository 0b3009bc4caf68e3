#include <stdlib.h>
#include <string.h>

#include "ipr_internal.h"

/* accepted occasions on the count, arm point and end */
typedef struct {
    long long arm;
    long long end;
} model_occ;

static struct {
    int timing_offset;
    int limit_short;
    int limit_long;
    int fabric_allow;

    /* count at the last decision, and its label */
    int have_count;
    long long count;
    int count_label;

    /* sample of a relabel not yet taken by a time jump */
    int jump_pending;
    long long jump_count;

    /* order reference and the end of the latest armed occasion */
    int have_ref;
    long long ref_end;
    int have_armed;
    long long armed_end;

    /* accepted occasions that may not be armed yet, in arm order */
    model_occ *waiting;
    int waiting_count;
    int waiting_size;

    ipr_sched sched;
} model = {.limit_short = 24576, .limit_long = 73728, .fabric_allow = 4096};

void ipr_model_reset(void)
{
    free(model.waiting);
    memset(&model, 0, sizeof(model));
    model.limit_short = 24576;
    model.limit_long = 73728;
    model.fabric_allow = 4096;
}

void ipr_model_set_active(int timing_offset, int limit_short, int limit_long,
                          int fabric_allow)
{
    /* registers are 18 bits signed, 20 and 16 bits unsigned */
    timing_offset &= 0x3ffff;
    if (timing_offset & 0x20000)
        timing_offset -= 0x40000;
    model.timing_offset = timing_offset;
    model.limit_short = limit_short & 0xfffff;
    model.limit_long = limit_long & 0xfffff;
    model.fabric_allow = fabric_allow & 0xffff;
}

/* count of a label near the last decision */
static long long count_of(int time)
{
    if (!model.have_count)
        return time;
    return model.count + ipr_time_diff(time, model.count_label);
}

static void move_count(int time)
{
    model.count = count_of(time);
    model.count_label = ipr_time_wrap(time);
    model.have_count = 1;
}

/* occasions whose arm point is earlier than count are armed */
static void settle(long long count)
{
    int k = 0;
    int n;

    while (k < model.waiting_count && model.waiting[k].arm < count) {
        model.have_armed = 1;
        model.armed_end = model.waiting[k].end;
        k++;
    }
    for (n = k; n < model.waiting_count; n++)
        model.waiting[n - k] = model.waiting[n];
    model.waiting_count -= k;
}

static int keep_waiting(long long arm, long long end)
{
    if (model.waiting_count == model.waiting_size) {
        int size = model.waiting_size ? 2 * model.waiting_size : 64;
        model_occ *grown = realloc(model.waiting, sizeof(model_occ) * (size_t)size);
        if (grown == NULL)
            return IPR_ERR_FULL;
        model.waiting = grown;
        model.waiting_size = size;
    }
    model.waiting[model.waiting_count].arm = arm;
    model.waiting[model.waiting_count].end = end;
    model.waiting_count++;
    return 0;
}

void ipr_model_advance(int frames)
{
    long long samples = (long long)frames * IPR_FRAME_SAMPLES;

    model.count += samples;
    model.count_label = ipr_time_wrap((long long)model.count_label + samples);
}

void ipr_model_relabel(int old_time, int new_time)
{
    if (!model.have_count)
        move_count(old_time);
    model.jump_pending = 1;
    model.jump_count = count_of(old_time);
    model.count_label = ipr_time_wrap((long long)model.count_label + new_time - old_time);
}

void ipr_model_time_jump(void)
{
    settle(model.jump_pending ? model.jump_count : model.count);
    model.jump_pending = 0;

    /* the occasions still waiting get TIMEJUMP records and leave no reference */
    model.waiting_count = 0;
    model.have_ref = model.have_armed;
    model.ref_end = model.armed_end;
}

static int clamp_bound(long long b)
{
    return b > 0x7fffffffLL ? 0x7fffffff : (int)b;
}

int ipr_model_bound(const unsigned int desc[256])
{
    ipr_desc_t d;
    int last;

    if (ipr_desc_decode(desc, &d) != 0)
        return -1;
    ipr_occasion_times(desc, model.timing_offset, NULL, NULL, NULL, NULL, &last, NULL);
    return clamp_bound(ipr_bound(&model.sched, &d, count_of(last), model.fabric_allow, 0));
}

int ipr_model_last_half(void)
{
    return model.sched.started ? model.sched.last_half : -1;
}

static int reject(const ipr_desc_t *d, int reason)
{
    ipr_sched_reject(&model.sched, d->nfo);
    return reason;
}

int ipr_model_admit(const unsigned int desc[256], int dindex, int now_sfn,
                    int now_fsample, int locked, int *seq_start, int *last,
                    int *arm, int *bound)
{
    ipr_desc_t d;
    int now = ipr_time(now_sfn, now_fsample);
    int seq = 0;
    int last_time = 0;
    int arm_time = 0;
    int frames;
    long long arm_count;
    long long last_count;
    long long end_count;
    int b = 0;
    int limit;

    (void)dindex;
    if (seq_start)
        *seq_start = 0;
    if (last)
        *last = 0;
    if (arm)
        *arm = 0;
    if (bound)
        *bound = 0;
    move_count(now);
    settle(model.count);

    if (ipr_desc_decode(desc, &d) != 0)
        return reject(&d, IPR_REASON_INVALID);

    ipr_occasion_times(desc, model.timing_offset, NULL, NULL, NULL, &seq, &last_time, &arm_time);
    if (seq_start)
        *seq_start = seq;
    if (last)
        *last = last_time;
    if (arm)
        *arm = arm_time;

    if (ipr_desc_check_region(&d) != 0)
        return reject(&d, IPR_REASON_REGION);

    /* the frame difference places the occasion on the count */
    frames = (d.sfn - ipr_time_sfn(now)) & 1023;
    arm_count = model.count - ipr_time_fsample(now) + (long long)frames * IPR_FRAME_SAMPLES +
                ipr_time_diff(arm_time, ipr_time(d.sfn, 0));
    last_count = arm_count + ipr_time_diff(last_time, arm_time);
    end_count = last_count + ipr_filter_support(d.dec) + 1;
    if (!locked || frames >= 512 || arm_count - model.count < 64)
        return reject(&d, IPR_REASON_LATE);

    /* a reference that the count has passed is below every arm point that is not late */
    if (model.have_ref && arm_count < model.ref_end)
        return reject(&d, IPR_REASON_ORDER);

    b = clamp_bound(ipr_bound(&model.sched, &d, last_count, model.fabric_allow, 0));
    if (bound)
        *bound = b;
    limit = d.long_class ? model.limit_long : model.limit_short;
    if (b > limit || ipr_sched_half_late(&model.sched, &d, last_count))
        return reject(&d, IPR_REASON_BUDGET);

    if (keep_waiting(arm_count, end_count) != 0)
        return IPR_ERR_FULL;
    ipr_bound(&model.sched, &d, last_count, model.fabric_allow, 1);
    model.have_ref = 1;
    model.ref_end = end_count;
    return IPR_ACCEPT;
}

static void put(unsigned int *w, int hi, int lo, unsigned v)
{
    unsigned mask = (hi - lo == 31) ? 0xffffffffu : ((1u << (hi - lo + 1)) - 1);
    *w = (*w & ~(mask << lo)) | ((v & mask) << lo);
}

void ipr_rec_header(const ipr_desc_t *d, int fo, int dindex, int status,
                    int reason, unsigned int *rec)
{
    memset(rec, 0, IPR_REC_WORDS * sizeof(rec[0]));
    put(&rec[0], 3, 0, (unsigned)status);
    put(&rec[0], 7, 4, (unsigned)reason);
    put(&rec[0], 10, 8, (unsigned)fo);
    put(&rec[0], 13, 12, (unsigned)d->fdm_log2);
    put(&rec[1], 15, 0, (unsigned)d->cookie);
    put(&rec[1], 31, 16, (unsigned)dindex);
    put(&rec[2], 9, 0, (unsigned)d->sfn);
    put(&rec[2], 13, 10, (unsigned)d->subframe);
    put(&rec[2], 14, 14, (unsigned)d->nslot);
    put(&rec[2], 26, 24, (unsigned)d->nt);
    put(&rec[3], 7, 0, (unsigned)d->smask);
    if (status == 0 || reason != IPR_REASON_INVALID)
        put(&rec[2], 20, 16, (unsigned)d->lsym);
}

int ipr_model_error_records(const unsigned int desc[256], int dindex,
                            int reason, unsigned int recs[1088])
{
    ipr_desc_t d;
    int f;

    if (ipr_desc_decode(desc, &d) != 0)
        d.lsym = 0;
    for (f = 0; f < d.nfo; f++)
        ipr_rec_header(&d, f, dindex, 1, reason, &recs[f * IPR_REC_WORDS]);
    return d.nfo;
}

int ipr_model_run(const unsigned int desc[256], int dindex, int alpha,
                  int beta, int mode, unsigned int recs[1088])
{
    return ipr_model_run_gamma(desc, dindex, alpha, beta, IPR_GAMMA_RESET, mode, recs);
}

int ipr_model_run_gamma(const unsigned int desc[256], int dindex, int alpha,
                        int beta, int gamma, int mode,
                        unsigned int recs[1088])
{
    ipr_desc_t d;
    int seq;
    int f;
    int n;

    if (ipr_desc_decode(desc, &d) != 0 || ipr_desc_check_region(&d) != 0)
        return IPR_ERR_DESC;
    ipr_occasion_times(desc, model.timing_offset, NULL, NULL, NULL, &seq, NULL, NULL);

    if (mode == IPR_MODE_DOUBLE)
        n = ipr_rx_double(&d, seq, alpha & 0xffff, beta & 0xffff, gamma & 0xffffff, recs);
    else if (mode == IPR_MODE_FIXED)
        n = ipr_rx_fixed(&d, seq, alpha & 0xffff, beta & 0xffff, gamma & 0xffffff, recs);
    else
        return IPR_ERR_ARG;

    for (f = 0; f < n; f++)
        put(&recs[f * IPR_REC_WORDS + 1], 31, 16, (unsigned)dindex);
    return n;
}

unsigned ipr_rec_field(const unsigned int rec[136], const char *name)
{
    static const struct {
        const char *name;
        int word;
        int hi;
        int lo;
    } fields[] = {
        {"STATUS", 0, 3, 0},    {"REASON", 0, 7, 4},    {"FO", 0, 10, 8},
        {"FDM_LOG2", 0, 13, 12}, {"NDET", 0, 22, 16},   {"COOKIE", 1, 15, 0},
        {"DINDEX", 1, 31, 16},  {"SFN", 2, 9, 0},       {"SUBFRAME", 2, 13, 10},
        {"NSLOT", 2, 14, 14},   {"LSYM", 2, 20, 16},    {"NT", 2, 26, 24},
        {"SMASK", 3, 7, 0},     {"NOISE", 4, 31, 0},    {"EXP", 5, 7, 0},
        {"NOISE1", 6, 31, 0},   {"EXP1", 7, 7, 0},
    };
    int k;

    for (k = 0; k < (int)(sizeof(fields) / sizeof(fields[0])); k++)
        if (strcmp(fields[k].name, name) == 0) {
            unsigned w = rec[fields[k].word] >> fields[k].lo;
            int width = fields[k].hi - fields[k].lo + 1;
            return width == 32 ? w : (w & ((1u << width) - 1));
        }
    return 0;
}

int ipr_rec_preamble(const unsigned int rec[136], int p, int *delay,
                     unsigned *power)
{
    unsigned lo;

    if (p < 0 || p > 63)
        return 0;
    lo = rec[8 + 2 * p];
    if (delay)
        *delay = (int)(lo >> 8);
    if (power)
        *power = rec[9 + 2 * p];
    return (int)(lo & 1u);
}

int ipr_rec_cancelled(const unsigned int rec[136], int p)
{
    if (p < 0 || p > 63)
        return 0;
    return (int)((rec[8 + 2 * p] >> 1) & 1u);
}
