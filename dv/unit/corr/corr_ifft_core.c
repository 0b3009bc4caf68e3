/* inverse transform by the transform core's own model */

int fft_ref_run(int log2n, int inverse);
void fft_ref_load(int index, int re, int im);
int fft_ref_out_re(int bin);
int fft_ref_out_im(int bin);
int fft_ref_out_exp(int in_exp, int log2n);

int corr_ref_ifft(const int *zi, const int *zq, int log2m, int in_exp, int *wi, int *wq)
{
    int m = 1 << log2m;
    for (int n = 0; n < m; n++)
        fft_ref_load(n, zi[n], zq[n]);
    fft_ref_run(log2m, 1);
    for (int k = 0; k < m; k++) {
        wi[k] = fft_ref_out_re(k);
        wq[k] = fft_ref_out_im(k);
    }
    return fft_ref_out_exp(in_exp, log2m);
}
