#ifndef IPR_FIXED_H
#define IPR_FIXED_H

#include "ipr_internal.h"

/* band extraction */
void ipr_fx_mix(unsigned phase, int x_i, int x_q, int *y_i, int *y_q);
int ipr_fx_band_extract(const ipr_desc_t *d, int seq_start, int stream,
                        short *out_i, short *out_q);

/* filters, shared with the double mode */
typedef struct {
    int decim;
    int half;
    const int *taps;
} ipr_filter;

extern const ipr_filter ipr_filter_hb;
extern const ipr_filter ipr_filter_d3;
extern const ipr_filter ipr_filter_hbs;

/* transform: natural-order output, returns the exponent increase n + 1 */
int ipr_fx_fft(const int *in_i, const int *in_q, int log2n, int inverse,
               int *out_i, int *out_q);
void ipr_fx_twiddle(int e, int *c, int *s);

/* root sequence words */
void ipr_fx_root(int length, int u, int *x_i, int *x_q);

/* entry for the numpy cross-check */
int ipr_check_fixed_fft(const int *in_i, const int *in_q, int log2n, int inverse,
                        int *out_i, int *out_q);

/* sine table of the oscillator */
int ipr_fx_sine(int k);

#endif
