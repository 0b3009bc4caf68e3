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

    /* peaks cancelled after the first search, for the second search */
    int ncanc;
    int canc_root[IPR_MAX_K * IPR_MAX_FO];
    int canc_bin[IPR_MAX_K * IPR_MAX_FO];
    double canc_power[IPR_MAX_K * IPR_MAX_FO];
    int canc_exp[IPR_MAX_K * IPR_MAX_FO];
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

    /* strongest kept peak of each detected preamble */
    int bin[64];
    double x256[64];
    int kind[64];
} ipr_det_result;

/* cancelled peaks of a frequency occasion: bin and power of the first
 * search, power at that bin in the second search at the same exponent */
typedef struct {
    int nsel;
    int pre[IPR_MAX_K];
    int bin[IPR_MAX_K];
    double first[IPR_MAX_K];
    double second[IPR_MAX_K];
} ipr_sic_probe_t;

extern ipr_sic_probe_t ipr_sic_probe[2][IPR_MAX_FO];
extern ipr_det_result ipr_first_double[IPR_MAX_FO][64];
extern ipr_det_result ipr_first_fixed[IPR_MAX_FO][64];

int ipr_len_bits(int length);
int ipr_len_k(int length);
int ipr_len_r(int length);
int ipr_bias_entry(int length, int m_size, int k);
void ipr_detect_profile(const ipr_det_ctx *c, const ipr_profile *pf, int fixed,
                        ipr_det_result *out);

#endif
