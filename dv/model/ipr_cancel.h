#ifndef IPR_CANCEL_H
#define IPR_CANCEL_H

/*
 * Cancellation of one (frequency occasion, stream) spectrum.
 *
 * length  sequence length L (139, 571, 839 or 1151)
 * log2m   log2 of the inverse transform size M (8, 10 or 11)
 * k       number of slots, 0 to 4, taken in order j = 1 to k
 * hit     hit[j - 1] is zero for an empty slot
 * root    root[j - 1] is the root index u of slot j (1 to L - 1), not its slot
 * pos     pos[j - 1] is x_j in 1/256 of a bin: below 2^(log2m + 8) in the
 *         fixed mode, any real value in the double mode
 * re, im  the L elements n = 0 to L - 1 of the spectrum, replaced in place by
 *         the residual (fixed: the 18-bit store words y_I and y_Q)
 * h_i,    the estimate of every slot (fixed: s21 in 1/4 of a store unit,
 * h_q     zero for an empty slot); may be null
 *
 * The fixed mode returns the residual's normalisation shift sh' (0 to 17).
 */

int ipr_cancel_fixed(int length, int log2m, int k, const int *hit, const int *root,
                     const unsigned *pos, int *re, int *im);
int ipr_cancel_fixed_est(int length, int log2m, int k, const int *hit, const int *root,
                         const unsigned *pos, int *re, int *im, int *h_i, int *h_q);

void ipr_cancel_double(int length, int log2m, int k, const int *hit, const int *root,
                       const double *pos, double *re, double *im);
void ipr_cancel_double_est(int length, int log2m, int k, const int *hit, const int *root,
                           const double *pos, double *re, double *im, double *h_i,
                           double *h_q);

/* steps of the fixed mode, also used by the unit testbench */
void ipr_cancel_ramp(int log2m, unsigned pos, int n, int *e_i, int *e_q);
void ipr_cancel_reference(int length, int log2m, int root, unsigned pos, int *g_i,
                          int *g_q);
int ipr_cancel_shift(int length, const int *re, const int *im);

#endif
