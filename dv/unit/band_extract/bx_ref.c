#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "bx_tables.h"

#define BX_STREAMS 8
#define BX_MAX_IN (1 << 17)
#define BX_PAD 4096

static int in_i[BX_STREAMS][BX_MAX_IN];
static int in_q[BX_STREAMS][BX_MAX_IN];
static int out_i[BX_STREAMS][BX_MAX_IN];
static int out_q[BX_STREAMS][BX_MAX_IN];
static int in_count;

static int sat16(int64_t v)
{
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return (int)v;
}

static int round15(int64_t v)
{
    int64_t r = v + 16384;
    /* floor division by 2^15 */
    int64_t q = r >= 0 ? r / 32768 : -((-r + 32767) / 32768);
    return sat16(q);
}

void bx_ref_clear(void)
{
    memset(in_i, 0, sizeof(in_i));
    memset(in_q, 0, sizeof(in_q));
    in_count = 0;
}

/* n counts input samples from the arm point */
void bx_ref_put(int stream, int n, int iq)
{
    if (stream < 0 || stream >= BX_STREAMS || n < 0 || n >= BX_MAX_IN) return;
    in_i[stream][n] = (int16_t)(iq & 0xffff);
    in_q[stream][n] = (int16_t)((iq >> 16) & 0xffff);
    if (n + 1 > in_count) in_count = n + 1;
}

static void sine_cosine(uint32_t phase, int *s, int *c)
{
    unsigned p = phase >> 20;
    unsigned q = p >> 10;
    unsigned a = p & 1023;
    int ta = bx_sine_table[a];
    int tb = bx_sine_table[1023 - a];
    switch (q) {
    case 0: *s = ta; *c = tb; break;
    case 1: *s = tb; *c = -ta; break;
    case 2: *s = -ta; *c = -tb; break;
    default: *s = -tb; *c = ta; break;
    }
}

/* one stage: u holds inputs n = u_lo .. u_lo + u_n - 1, zero elsewhere */
static void stage(const int *ui, const int *uq, int u_lo, int u_n, int m, int len,
                  const int *h, int v_lo, int v_n, int *vi, int *vq)
{
    int half = (len - 1) / 2;
    for (int k = 0; k < v_n; k++) {
        int64_t si = 0, sq = 0;
        int mm = v_lo + k;
        for (int j = 0; j < len; j++) {
            int n = mm * m + half - j;
            if (n < u_lo || n >= u_lo + u_n) continue;
            si += (int64_t)h[j] * ui[n - u_lo];
            sq += (int64_t)h[j] * uq[n - u_lo];
        }
        vi[k] = round15(si);
        vq[k] = round15(sq);
    }
}

/* mode 0..3 is decimation 1, 2, 3, 12; returns 0 on success */
int bx_ref_run(int mode, int nco, int kept)
{
    int lead = mode <= 1 ? 256 : 2048;
    int n_in = in_count;
    int *yi = malloc(sizeof(int) * BX_MAX_IN), *yq = malloc(sizeof(int) * BX_MAX_IN);
    int *ai = malloc(sizeof(int) * BX_MAX_IN), *aq = malloc(sizeof(int) * BX_MAX_IN);
    int *bi = malloc(sizeof(int) * BX_MAX_IN), *bq = malloc(sizeof(int) * BX_MAX_IN);
    if (!yi || !yq || !ai || !aq || !bi || !bq) return -1;
    for (int s = 0; s < BX_STREAMS; s++) {
        for (int n = 0; n < n_in; n++) {
            uint32_t phase = (uint32_t)(n - lead) * (uint32_t)nco;
            int sn, cs;
            sine_cosine(phase, &sn, &cs);
            int64_t xi = in_i[s][n], xq = in_q[s][n];
            yi[n] = round15(xi * cs + xq * sn);
            yq[n] = round15(xq * cs - xi * sn);
        }
        /* stage inputs are indexed from seq_start, which is n = lead */
        int lo = -lead;
        if (mode == 0) {
            for (int k = 0; k < kept; k++) {
                out_i[s][k] = yi[k + lead];
                out_q[s][k] = yq[k + lead];
            }
        } else if (mode == 1) {
            stage(yi, yq, lo, n_in, 2, BX_HB_LEN, bx_hb_coef, 0, kept, out_i[s], out_q[s]);
        } else if (mode == 2) {
            stage(yi, yq, lo, n_in, 3, BX_D3_LEN, bx_d3_coef, 0, kept, out_i[s], out_q[s]);
        } else {
            int lo1 = -(lead / 3) - 64, n1 = n_in / 3 + 128;
            stage(yi, yq, lo, n_in, 3, BX_D3_LEN, bx_d3_coef, lo1, n1, ai, aq);
            int lo2 = lo1 / 2 - 32, n2 = n1 / 2 + 64;
            stage(ai, aq, lo1, n1, 2, BX_HBS_LEN, bx_hbs_coef, lo2, n2, bi, bq);
            stage(bi, bq, lo2, n2, 2, BX_HB_LEN, bx_hb_coef, 0, kept, out_i[s], out_q[s]);
        }
    }
    free(yi); free(yq); free(ai); free(aq); free(bi); free(bq);
    return 0;
}

int bx_ref_get(int stream, int index)
{
    if (stream < 0 || stream >= BX_STREAMS || index < 0 || index >= BX_MAX_IN) return 0;
    return (int)(((uint32_t)(out_q[stream][index] & 0xffff) << 16) |
                 (uint32_t)(out_i[stream][index] & 0xffff));
}
