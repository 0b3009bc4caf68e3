#include <math.h>
#include <stdint.h>

#define MAX_IFFT 2048

/* behavioural inverse transform of the testbench: exact DFT in double, then
 * the smallest power-of-two scaling that fits 18 bits, rounded half up */
int corr_ref_ifft(const int *zi, const int *zq, int log2m, int in_exp, int *wi,
                  int *wq)
{
    int m = 1 << log2m;
    static double re[MAX_IFFT], im[MAX_IFFT], cs[MAX_IFFT], sn[MAX_IFFT];
    double peak = 0.0;
    int s = 0;
    for (int k = 0; k < m; k++) {
        cs[k] = cos(2.0 * M_PI * k / m);
        sn[k] = sin(2.0 * M_PI * k / m);
    }
    for (int k = 0; k < m; k++) {
        double ar = 0.0, ai = 0.0;
        for (int n = 0; n < m; n++) {
            int t = (int)(((int64_t)n * k) & (m - 1));
            ar += zi[n] * cs[t] - zq[n] * sn[t];
            ai += zi[n] * sn[t] + zq[n] * cs[t];
        }
        re[k] = ar;
        im[k] = ai;
        if (fabs(ar) > peak)
            peak = fabs(ar);
        if (fabs(ai) > peak)
            peak = fabs(ai);
    }
    while (ldexp(peak, -s) + 1.0 > 131071.0)
        s++;
    for (int k = 0; k < m; k++) {
        wi[k] = (int)floor(ldexp(re[k], -s) + 0.5);
        wq[k] = (int)floor(ldexp(im[k], -s) + 0.5);
    }
    return in_exp + s;
}
