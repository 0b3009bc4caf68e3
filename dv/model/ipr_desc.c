#include <string.h>

#include "ipr_internal.h"

typedef struct {
    int scs;
    int lcode_mask;
    int wide;
    int dec;
    int nu;
    int fft_n;
    int long_class;
} ipr_mode_row;

/* lcode_mask bit c allows LCODE c */
static const ipr_mode_row mode_table[] = {
    {0, 1 << 2, 0, 12, 98304, 8192, 1},
    {1, 1 << 2, 0, 12, 24576, 2048, 1},
    {1, 1 << 2, 1, 3, 24576, 8192, 1},
    {2, (1 << 0) | (1 << 3), 0, 2, 8192, 4096, 0},
    {2, 1 << 3, 1, 1, 8192, 8192, 0},
    {3, (1 << 0) | (1 << 1), 0, 2, 4096, 2048, 0},
    {3, 1 << 1, 1, 1, 4096, 4096, 0},
};

#define MODE_ROWS ((int)(sizeof(mode_table) / sizeof(mode_table[0])))

static const int length_table[4] = {139, 571, 839, 1151};

int ipr_length_of(int lcode)
{
    return length_table[lcode & 3];
}

static int ifft_size_of(int length)
{
    switch (length) {
    case 139:
        return 256;
    case 571:
        return 1024;
    case 839:
        return 1024;
    default:
        return 2048;
    }
}

int ipr_region_limit(int fft_n)
{
    return (int)((long long)fft_n * 85 / 200);
}

int ipr_arm_lead(int dec)
{
    return dec <= 2 ? 256 : 2048;
}

int ipr_filter_support(int dec)
{
    return dec <= 2 ? 128 : 1024;
}

int ipr_time_wrap(long long t)
{
    long long r = t % IPR_TIME_WRAP;
    if (r < 0)
        r += IPR_TIME_WRAP;
    return (int)r;
}

int ipr_time(int sfn, int fsample)
{
    return ipr_time_wrap((long long)(sfn & 1023) * IPR_FRAME_SAMPLES + fsample);
}

int ipr_time_sfn(int time)
{
    return ipr_time_wrap(time) / IPR_FRAME_SAMPLES;
}

int ipr_time_fsample(int time)
{
    return ipr_time_wrap(time) % IPR_FRAME_SAMPLES;
}

int ipr_time_diff(int a, int b)
{
    long long d = ((long long)a - b) % IPR_TIME_WRAP;
    if (d < 0)
        d += IPR_TIME_WRAP;
    if (d >= IPR_TIME_WRAP / 2)
        d -= IPR_TIME_WRAP;
    return (int)d;
}

static int bits(unsigned w, int hi, int lo)
{
    return (int)((w >> lo) & ((hi - lo == 31) ? 0xffffffffu : ((1u << (hi - lo + 1)) - 1)));
}

/* symbol start in samples from the subframe start */
static int symbol_start(int l, int mu)
{
    int nu = 8192 >> mu;
    int ncp = 576 >> mu;
    int ext = 0;
    int k;

    for (k = 0; k < l; k++)
        if (k == 0 || k == 7 * (1 << mu))
            ext++;
    return l * (nu + ncp) + 64 * ext;
}

static void derive_timing(ipr_desc_t *d)
{
    int n = 0;
    long long end;
    int k;

    d->lsym = d->l0 + d->nt * d->ndur + 14 * d->nslot;
    d->t_sym = symbol_start(d->lsym, d->mu);
    d->cp_ext = d->cp;
    if (!d->long_class) {
        end = (long long)d->t_sym + d->cp + (long long)d->nrep * d->nu;
        for (k = 0; k <= 2; k++) {
            long long instant = (long long)k * IPR_HALF_SUBFRAME;
            if (instant >= d->t_sym && instant <= end)
                n++;
        }
        d->cp_ext = d->cp + 64 * n;
    }
    d->seq_offset = IPR_SUBFRAME_SAMPLES * d->subframe + d->t_sym + d->cp_ext;
}

int ipr_desc_decode(const unsigned int *desc, ipr_desc_t *d)
{
    int r;
    int p;
    int f;

    memset(d, 0, sizeof(*d));

    d->scs = bits(desc[0], 1, 0);
    d->lcode = bits(desc[0], 3, 2);
    d->wide = bits(desc[0], 4, 4);
    d->fdm_log2 = bits(desc[0], 6, 5);
    d->nrep = bits(desc[0], 11, 8);
    d->k = bits(desc[0], 14, 12);
    d->smask = bits(desc[0], 23, 16);
    d->nroot = bits(desc[1], 6, 0);
    d->npre = bits(desc[1], 14, 8);
    d->cookie = bits(desc[1], 31, 16);
    d->sfn = bits(desc[2], 9, 0);
    d->subframe = bits(desc[2], 13, 10);
    d->nslot = bits(desc[2], 14, 14);
    d->l0 = bits(desc[2], 19, 16);
    d->nt = bits(desc[2], 22, 20);
    d->ndur = bits(desc[2], 27, 24);
    d->cp = bits(desc[3], 16, 0);
    d->nu = bits(desc[4], 16, 0);
    d->guard = bits(desc[5], 16, 0);
    d->nco = desc[6];

    for (f = 0; f < IPR_MAX_FO; f++)
        d->bin[f] = (short)(unsigned short)((desc[7 + f / 2] >> (16 * (f % 2))) & 0xffffu);

    for (r = 0; r < 64; r++)
        d->root[r] = bits(desc[16 + r / 2] >> (16 * (r % 2)), 10, 0);

    for (p = 0; p < 64; p++) {
        unsigned lo = desc[48 + 2 * p];
        unsigned hi = desc[49 + 2 * p];
        unsigned long long e = ((unsigned long long)hi << 32) | lo;
        d->pre[p].root = (int)(e & 0x3f);
        d->pre[p].cv = (int)((e >> 8) & 0x7ff);
        d->pre[p].ncs = (int)((e >> 20) & 0x7ff);
        d->pre[p].nalias = (int)((e >> 32) & 0x3);
        d->pre[p].alias[0] = (int)((e >> 34) & 0x7ff);
        d->pre[p].alias[1] = (int)((e >> 45) & 0x7ff);
    }

    d->length = ipr_length_of(d->lcode);
    d->mu = d->scs == 3 ? 1 : 0;
    d->nfo = 1 << d->fdm_log2;
    d->row = -1;
    for (r = 0; r < MODE_ROWS; r++) {
        const ipr_mode_row *m = &mode_table[r];
        if (m->scs == d->scs && m->wide == d->wide && ((m->lcode_mask >> d->lcode) & 1)) {
            d->row = r;
            d->dec = m->dec;
            d->fft_n = m->fft_n;
            d->long_class = m->long_class;
            d->ifft_n = ifft_size_of(d->length);
        }
    }

    if (ipr_desc_check_fields(d) != 0)
        return IPR_REASON_INVALID;
    derive_timing(d);
    return 0;
}

int ipr_desc_check_fields(const ipr_desc_t *d)
{
    int r;
    int p;
    int k;
    int f;
    int g;

    if (d->row < 0 || d->nu != mode_table[d->row].nu)
        return IPR_REASON_INVALID;
    if (d->nrep < 1 || d->nrep > 12 || d->smask == 0 || d->k > IPR_MAX_K)
        return IPR_REASON_INVALID;
    if (d->nroot < 1 || d->nroot > 64 || d->npre < 1 || d->npre > 64)
        return IPR_REASON_INVALID;
    if (d->nslot && d->mu == 0)
        return IPR_REASON_INVALID;
    if (d->l0 > 13 || d->subframe > 9)
        return IPR_REASON_INVALID;
    if (d->l0 + d->nt * d->ndur + 14 * d->nslot >= 14 * (1 << d->mu))
        return IPR_REASON_INVALID;

    /* frequency occasions that share a bin */
    for (f = 0; f < d->nfo; f++)
        for (g = f + 1; g < d->nfo; g++)
            if (d->bin[f] - d->bin[g] < d->length && d->bin[g] - d->bin[f] < d->length)
                return IPR_REASON_INVALID;

    for (r = 0; r < d->nroot; r++)
        if (d->root[r] == 0 || d->root[r] >= d->length)
            return IPR_REASON_INVALID;

    for (p = 0; p < d->npre; p++) {
        const ipr_pre *e = &d->pre[p];
        if (e->root >= d->nroot)
            return IPR_REASON_INVALID;
        if (p > 0 && e->root < d->pre[p - 1].root)
            return IPR_REASON_INVALID;
        if (e->cv >= d->length || e->ncs > d->length || e->nalias > 2)
            return IPR_REASON_INVALID;
        for (k = 0; k < e->nalias; k++)
            if (e->alias[k] >= d->length)
                return IPR_REASON_INVALID;
    }
    return 0;
}

int ipr_desc_check_region(const ipr_desc_t *d)
{
    int limit = ipr_region_limit(d->fft_n);
    int f;

    for (f = 0; f < d->nfo; f++) {
        int lo = d->bin[f];
        int hi = d->bin[f] + d->length - 1;
        if (lo < -limit || lo > limit || hi < -limit || hi > limit)
            return IPR_REASON_REGION;
    }
    return 0;
}

int ipr_occasion_times(const unsigned int desc[256], int timing_offset,
                       int *lsym, int *t_sym, int *cp_ext, int *seq_start,
                       int *last, int *arm)
{
    ipr_desc_t d;
    long long seq;

    if (ipr_desc_decode(desc, &d) != 0)
        return IPR_REASON_INVALID;

    seq = (long long)d.sfn * IPR_FRAME_SAMPLES + d.seq_offset + timing_offset;
    if (lsym)
        *lsym = d.lsym;
    if (t_sym)
        *t_sym = d.t_sym;
    if (cp_ext)
        *cp_ext = d.cp_ext;
    if (seq_start)
        *seq_start = ipr_time_wrap(seq);
    if (last)
        *last = ipr_time_wrap(seq + (long long)d.nrep * d.nu - 1);
    if (arm)
        *arm = ipr_time_wrap(seq - ipr_arm_lead(d.dec));
    return 0;
}

/* format table: repetitions, prefix in units of kappa at mu = 0, duration */
typedef struct {
    int nrep;
    int cp_kappa;
    int ndur;
    int long_class;
} ipr_format;

static const ipr_format format_table[] = {
    {1, 3168, 0, 1},
    {2, 21024, 0, 1},
    {4, 4688, 0, 1},
    {4, 3168, 0, 1},
    {2, 288, 2, 0},
    {4, 576, 4, 0},
    {6, 864, 6, 0},
    {2, 216, 2, 0},
    {4, 360, 4, 0},
    {6, 504, 6, 0},
    {12, 936, 12, 0},
    {1, 1240, 2, 0},
    {4, 2048, 6, 0},
};

static void put_bits(unsigned int *w, int hi, int lo, unsigned v)
{
    unsigned mask = (hi - lo == 31) ? 0xffffffffu : ((1u << (hi - lo + 1)) - 1);
    *w = (*w & ~(mask << lo)) | ((v & mask) << lo);
}

int ipr_desc_build(unsigned int desc[256], int format, int scs, int lcode,
                   int wide, int fdm_log2, int smask, int cookie)
{
    const ipr_format *fm;
    int r;
    int row = -1;
    int mu;
    int f;

    if (format < 0 || format > IPR_FMT_C2 || scs < 0 || scs > 3 || lcode < 0 || lcode > 3)
        return IPR_ERR_ARG;
    for (r = 0; r < MODE_ROWS; r++)
        if (mode_table[r].scs == scs && mode_table[r].wide == (wide != 0) &&
            ((mode_table[r].lcode_mask >> lcode) & 1))
            row = r;
    fm = &format_table[format];
    if (row < 0 || fm->long_class != mode_table[row].long_class)
        return IPR_ERR_ARG;
    if (format == IPR_FMT_3 && scs != 1)
        return IPR_ERR_ARG;
    if (format < IPR_FMT_3 && scs != 0)
        return IPR_ERR_ARG;

    memset(desc, 0, IPR_DESC_WORDS * sizeof(desc[0]));
    mu = scs == 3 ? 1 : 0;

    put_bits(&desc[0], 1, 0, (unsigned)scs);
    put_bits(&desc[0], 3, 2, (unsigned)lcode);
    put_bits(&desc[0], 4, 4, wide ? 1u : 0u);
    put_bits(&desc[0], 6, 5, (unsigned)fdm_log2);
    put_bits(&desc[0], 11, 8, (unsigned)fm->nrep);
    put_bits(&desc[0], 23, 16, (unsigned)smask);
    put_bits(&desc[1], 31, 16, (unsigned)cookie);
    put_bits(&desc[2], 27, 24, (unsigned)fm->ndur);
    put_bits(&desc[3], 16, 0, (unsigned)(fm->long_class ? fm->cp_kappa * 4 : (fm->cp_kappa * 4) >> mu));
    put_bits(&desc[4], 16, 0, (unsigned)mode_table[row].nu);
    for (f = 0; f < IPR_MAX_FO; f++)
        ipr_desc_set_bin(desc, f, -ipr_length_of(lcode) / 2);
    return 0;
}

int ipr_desc_set_time(unsigned int desc[256], int sfn, int subframe,
                      int nslot, int l0, int nt, int ndur)
{
    if (sfn < 0 || sfn > 1023 || subframe < 0 || subframe > 15 || l0 < 0 || l0 > 15 || nt < 0 || nt > 7)
        return IPR_ERR_ARG;
    put_bits(&desc[2], 9, 0, (unsigned)sfn);
    put_bits(&desc[2], 13, 10, (unsigned)subframe);
    put_bits(&desc[2], 14, 14, nslot ? 1u : 0u);
    put_bits(&desc[2], 19, 16, (unsigned)l0);
    put_bits(&desc[2], 22, 20, (unsigned)nt);
    if (ndur >= 0)
        put_bits(&desc[2], 27, 24, (unsigned)ndur);
    return 0;
}

void ipr_desc_set_nco(unsigned int desc[256], int nco)
{
    desc[6] = (unsigned)nco;
}

int ipr_desc_set_k(unsigned int desc[256], int k)
{
    if (k < 0 || k > 7)
        return IPR_ERR_ARG;
    put_bits(&desc[0], 14, 12, (unsigned)k);
    return 0;
}

int ipr_desc_set_bin(unsigned int desc[256], int fo, int bin)
{
    if (fo < 0 || fo >= IPR_MAX_FO)
        return IPR_ERR_ARG;
    put_bits(&desc[7 + fo / 2], 16 * (fo % 2) + 15, 16 * (fo % 2), (unsigned)bin & 0xffffu);
    return 0;
}

int ipr_desc_set_root(unsigned int desc[256], int slot, int u)
{
    if (slot < 0 || slot > 63)
        return IPR_ERR_ARG;
    put_bits(&desc[16 + slot / 2], 16 * (slot % 2) + 15, 16 * (slot % 2), (unsigned)u & 0x7ffu);
    return 0;
}

int ipr_desc_set_preamble(unsigned int desc[256], int p, int root_slot,
                          int cv, int ncs, int nalias, int alias0,
                          int alias1)
{
    unsigned long long e = 0;

    if (p < 0 || p > 63)
        return IPR_ERR_ARG;
    e |= (unsigned long long)(root_slot & 0x3f);
    e |= (unsigned long long)(cv & 0x7ff) << 8;
    e |= (unsigned long long)(ncs & 0x7ff) << 20;
    e |= (unsigned long long)(nalias & 0x3) << 32;
    e |= (unsigned long long)(alias0 & 0x7ff) << 34;
    e |= (unsigned long long)(alias1 & 0x7ff) << 45;
    desc[48 + 2 * p] = (unsigned)(e & 0xffffffffu);
    desc[49 + 2 * p] = (unsigned)(e >> 32);
    return 0;
}

int ipr_desc_set_preambles(unsigned int desc[256], int u0, int ncs, int npre)
{
    int length = ipr_length_of(bits(desc[0], 3, 2));
    int per_root = ncs == 0 ? 1 : length / ncs;
    int slot = -1;
    int used = per_root;
    int step = 0;
    int p;

    if (npre < 1 || npre > 64 || ncs < 0 || ncs > length || per_root < 1 || u0 < 1 || u0 >= length)
        return IPR_ERR_ARG;

    for (p = 0; p < npre; p++) {
        if (used == per_root) {
            int u;
            slot++;
            if (slot > 63)
                return IPR_ERR_ARG;
            u = (step % 2 == 0) ? u0 + step / 2 : length - u0 - step / 2;
            u = ((u - 1) % (length - 1) + (length - 1)) % (length - 1) + 1;
            ipr_desc_set_root(desc, slot, u);
            step++;
            used = 0;
        }
        ipr_desc_set_preamble(desc, p, slot, used * ncs, ncs, 0, 0, 0);
        used++;
    }
    for (p = npre; p < 64; p++)
        ipr_desc_set_preamble(desc, p, 0, 0, 0, 0, 0, 0);
    put_bits(&desc[1], 6, 0, (unsigned)(slot + 1));
    put_bits(&desc[1], 14, 8, (unsigned)npre);
    return slot + 1;
}

int ipr_desc_roots_distinct(const unsigned int desc[256])
{
    int nroot = bits(desc[1], 6, 0);
    int a;
    int b;

    if (nroot < 1 || nroot > 64)
        return 0;
    for (a = 1; a < nroot; a++)
        for (b = 0; b < a; b++)
            if (bits(desc[16 + a / 2] >> (16 * (a % 2)), 10, 0) ==
                bits(desc[16 + b / 2] >> (16 * (b % 2)), 10, 0))
                return 0;
    return 1;
}

int ipr_desc_field(const unsigned int desc[256], const char *name)
{
    static const struct {
        const char *name;
        int word;
        int hi;
        int lo;
    } fields[] = {
        {"SCS", 0, 1, 0},       {"LCODE", 0, 3, 2},     {"WIDE", 0, 4, 4},
        {"FDM_LOG2", 0, 6, 5},  {"NREP", 0, 11, 8},     {"SMASK", 0, 23, 16},
        {"NROOT", 1, 6, 0},     {"NPRE", 1, 14, 8},     {"COOKIE", 1, 31, 16},
        {"SFN", 2, 9, 0},       {"SUBFRAME", 2, 13, 10}, {"NSLOT", 2, 14, 14},
        {"L0", 2, 19, 16},      {"NT", 2, 22, 20},      {"NDUR", 2, 27, 24},
        {"CP", 3, 16, 0},       {"NU", 4, 16, 0},       {"GUARD", 5, 16, 0},
        {"NCO", 6, 31, 0},      {"K", 0, 14, 12},
    };
    int k;

    for (k = 0; k < (int)(sizeof(fields) / sizeof(fields[0])); k++)
        if (strcmp(fields[k].name, name) == 0)
            return bits(desc[fields[k].word], fields[k].hi, fields[k].lo);
    return 0;
}
