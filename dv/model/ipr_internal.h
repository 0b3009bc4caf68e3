#ifndef IPR_INTERNAL_H
#define IPR_INTERNAL_H

#include "ipr_model.h"

#define IPR_PI 3.14159265358979323846
#define IPR_FS 122.88e6
#define IPR_SUBFRAME_SAMPLES 122880
#define IPR_HALF_SUBFRAME 61440
#define IPR_MAX_L 1151
#define IPR_MAX_FFT 8192

typedef struct {
    double re;
    double im;
} ipr_cplx;

typedef struct {
    int root;
    int cv;
    int ncs;
    int nalias;
    int alias[2];
} ipr_pre;

typedef struct {
    /* raw fields */
    int scs;
    int lcode;
    int wide;
    int fdm_log2;
    int nrep;
    int k;
    int smask;
    int nroot;
    int npre;
    int cookie;
    int sfn;
    int subframe;
    int nslot;
    int l0;
    int nt;
    int ndur;
    int cp;
    int nu;
    int guard;
    unsigned nco;
    int bin[IPR_MAX_FO];
    int root[64];
    ipr_pre pre[64];

    /* mode row */
    int row;
    int length;
    int mu;
    int dec;
    int fft_n;
    int ifft_n;
    int long_class;
    int nfo;

    /* timing, valid when the fields are */
    int lsym;
    int t_sym;
    int cp_ext;
    int seq_offset;
} ipr_desc_t;

/* descriptor */
int ipr_desc_decode(const unsigned int *desc, ipr_desc_t *d);
int ipr_desc_check_fields(const ipr_desc_t *d);
int ipr_desc_check_region(const ipr_desc_t *d);
int ipr_length_of(int lcode);
int ipr_region_limit(int fft_n);
int ipr_arm_lead(int dec);
int ipr_filter_support(int dec);
int ipr_time_wrap(long long t);

/* sequences */
void ipr_zc_time(int length, int u, ipr_cplx *x);
void ipr_zc_freq(int length, int u, ipr_cplx *x);
int ipr_mod_inverse(int a, int m);

/* double transforms */
void ipr_fft(ipr_cplx *x, int n, int inverse);
void ipr_dft(const ipr_cplx *x, ipr_cplx *y, int n, int inverse);

/* latency bound and committed schedule */
typedef struct {
    int started;
    long long fft_free;
    int fft_prev;
    long long corr_free;
    long long det_free;
    long long rec_free;
    long long rec_pend;

    /* spectrum store halves */
    long long rel_free[2];
    int next_half;
    int last_half;
} ipr_sched;

void ipr_sched_clear(ipr_sched *s);
/* last is the last kept sample on the count */
long long ipr_bound(ipr_sched *s, const ipr_desc_t *d, long long last,
                    int fabric_allow, int commit);
void ipr_sched_reject(ipr_sched *s, int nfo);
/* 1 when a store half that the occasion would take is released too late */
int ipr_sched_half_late(ipr_sched *s, const ipr_desc_t *d, long long last);
int ipr_store_words(int length);

/* receiver */
int ipr_rx_double(const ipr_desc_t *d, int seq_start, int alpha, int beta,
                  int gamma, unsigned int *recs);
int ipr_rx_fixed(const ipr_desc_t *d, int seq_start, int alpha, int beta,
                 int gamma, unsigned int *recs);
void ipr_rec_header(const ipr_desc_t *d, int fo, int dindex, int status,
                    int reason, unsigned int *rec);

#endif
