#ifndef IPR_DETECT_H
#define IPR_DETECT_H

#include "ipr_internal.h"

typedef struct {
    int length;
    int log2m;
    int log2n;
    int dec;
    int alpha;
    int beta;
    int npre;
    const ipr_pre *pre;
    int bias[129];
} ipr_det_ctx;

typedef struct {
    int root_slot;
    int exponent;
    double sum;
    const double *power;
} ipr_profile;

typedef struct {
    double noise;
    int det[64];
    double power[64];
    double delay[64];
} ipr_det_result;

int ipr_len_bits(int length);
int ipr_len_k(int length);
int ipr_len_r(int length);
int ipr_bias_entry(int length, int m_size, int k);
void ipr_detect_profile(const ipr_det_ctx *c, const ipr_profile *pf, int fixed,
                        ipr_det_result *out);

#endif
