#ifndef DET_REF_H
#define DET_REF_H

#include <stdint.h>

#define DET_MAX_PRE 64
#define DET_MAX_WIN (3 * DET_MAX_PRE)
#define DET_MAX_BINS 2048

typedef struct {
    int len;      /* L */
    int log2m;    /* profile size M = 2^log2m */
    int fft_log2; /* forward size */
    int dec;      /* decimation 1, 2, 3 or 12 */
    int alpha;    /* u8.8 */
    int beta;     /* u8.8 */
} det_cfg_t;

typedef struct {
    int cv;
    int ncs;
    int nalias;
    int alias[2];
} det_pre_t;

typedef struct {
    int detect;
    uint32_t delay;
    uint32_t power;
} det_res_t;

/* what selection needs of a preamble's strongest kept peak */
typedef struct {
    int main;       /* held by a main window after the assignment */
    uint32_t power; /* P_w, profile units */
    int bin;        /* b_p */
    int64_t x256;   /* 256 b_p + q_c */
} det_peak_t;

/* a cancelled peak of the profile, in first-search terms */
typedef struct {
    int bin;
    uint32_t power;
    int exp;
} det_canc_t;

typedef struct {
    int count;
    int exp;
    uint64_t sum;
} det_fo_t;

uint32_t det_ref_profile(const det_cfg_t *cfg, const uint32_t *bins, uint64_t pf_sum,
                         const det_pre_t *pre, int npre, det_res_t *out);
uint32_t det_ref_search(const det_cfg_t *cfg, const uint32_t *bins, uint64_t pf_sum,
                        const det_pre_t *pre, int npre, det_res_t *out, det_peak_t *peak,
                        const det_canc_t *canc, int ncanc, int exp);
uint64_t det_gamma_level(uint32_t gamma, uint32_t noise);
int det_candidate(const det_res_t *res, const det_peak_t *peak, uint32_t gamma, uint32_t noise);
int det_select(int k, int npre, const int *candidate, const uint32_t *power, int *slot);
uint32_t det_canc_power(uint32_t power, int exp_c, int exp_2);
uint32_t det_pos(int64_t x256, int m);
void det_fo_start(det_fo_t *fo);
void det_fo_add(det_fo_t *fo, uint32_t noise, int exp);
uint32_t det_fo_noise(const det_fo_t *fo);
uint32_t det_fo_power(uint32_t power, int exp, int fo_exp);
int det_bias(int len, int m, int q);
int det_mask(int x);

#endif
