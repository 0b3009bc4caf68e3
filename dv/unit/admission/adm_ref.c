/*
 * Reference for admission: field checks, region, occasion timing, late and
 * order rules, the latency bound with its schedule, and the store halves.
 */
#include <stdint.h>
#include <stdio.h>

#define NEVER (INT64_MIN / 4)

enum { R_NONE, R_INVALID, R_REGION, R_LATE, R_ORDER, R_BUDGET };

enum {
  G_ARM, G_SEQ, G_LAST, G_LSYM, G_BOUND, G_DEC, G_FFT, G_IFFT, G_LONG, G_KEPT,
  G_BOUND_FIELD, G_CP_EXT, G_T0, G_LAST_WINDOWS, G_DRAIN, G_ORDER_END,
  G_MOST_WINDOWS, G_K, G_HALF, G_DOUBLE, G_HALF_LATE, G_CORR_END, G_DET_FREE, G_OVER_LIMIT,
  G_COUNT
};

static uint32_t word[176];
static int64_t fft_free, corr_free, det_free, rec_free, rec_pend;
static int fft_prev; /* forward size of the last accepted occasion, 0 while unset */
static int drain_set; /* the size-change term set A in the last bound */
static int order_valid;
static uint32_t order_end;
/* accepted occasions not yet known to be armed, and the latest armed one */
#define PEND_MAX 64
static uint32_t pend_arm[PEND_MAX], pend_end[PEND_MAX];
static int pend_n;
static int armed_valid;
static uint32_t armed_end;
static int64_t out[G_COUNT];
/* store halves: release times, minus infinity while unset, and the next half */
static int64_t rel_free[2];
static int next_half;

struct mode {
  int ok, lng, mu, dec, nfft, nifft, nu, len;
};

static struct mode decode_mode(int scs, int lcode, int wide) {
  static const int lens[4] = {139, 571, 839, 1151};
  struct mode m = {0};
  m.len = lens[lcode];
  if (scs == 0 && lcode == 2 && !wide) {
    m = (struct mode){1, 1, 0, 12, 8192, 1024, 98304, 839};
  } else if (scs == 1 && lcode == 2) {
    m = (struct mode){1, 1, 0, wide ? 3 : 12, wide ? 8192 : 2048, 1024, 24576, 839};
  } else if (scs == 2 && (lcode == 3 || (lcode == 0 && !wide))) {
    m = (struct mode){1, 0, 0, wide ? 1 : 2, wide ? 8192 : 4096, lcode == 0 ? 256 : 2048, 8192,
                      lens[lcode]};
  } else if (scs == 3 && (lcode == 1 || (lcode == 0 && !wide))) {
    m = (struct mode){1, 0, 1, wide ? 1 : 2, wide ? 4096 : 2048, lcode == 0 ? 256 : 1024, 4096,
                      lens[lcode]};
  }
  return m;
}

static int ilog2(int v) {
  int r = 0;
  while ((1 << r) < v) r++;
  return r;
}

static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

static uint32_t bits(uint32_t w, int hi, int lo) {
  return (w >> lo) & ((hi - lo == 31) ? 0xffffffffu : ((1u << (hi - lo + 1)) - 1));
}

void adm_ref_reset(void) {
  fft_free = corr_free = det_free = rec_free = NEVER;
  rec_pend = 0;
  fft_prev = 0;
  order_valid = 0;
  order_end = 0;
  pend_n = 0;
  armed_valid = 0;
  armed_end = 0;
  rel_free[0] = rel_free[1] = NEVER;
  next_half = 0;
}

void adm_ref_word(int i, int w) {
  if (i >= 0 && i < 176) word[i] = (uint32_t)w;
}

/* an occasion has armed once the count is past its arm point */
static void settle(uint32_t now) {
  int keep = 0;
  for (int k = 0; k < pend_n; k++) {
    if ((int32_t)(pend_arm[k] - now) < 0) {
      armed_valid = 1;
      armed_end = pend_end[k];
    } else {
      pend_arm[keep] = pend_arm[k];
      pend_end[keep] = pend_end[k];
      keep++;
    }
  }
  pend_n = keep;
  /* a reference the count has passed is held at the count */
  if (order_valid && (int32_t)(order_end - now) < 0) order_valid = 0;
  if (armed_valid && (int32_t)(armed_end - now) < 0) armed_valid = 0;
}

void adm_ref_advance(int now) { settle((uint32_t)now); }

/* now: the count of the realigning round; later arm points are cancelled */
void adm_ref_jump(int now) {
  settle((uint32_t)now);
  pend_n = 0;
  order_valid = armed_valid;
  order_end = armed_end;
}

int64_t adm_ref_get(int what) { return (what >= 0 && what < G_COUNT) ? out[what] : 0; }

/* bound of the occasion in clocks; fills the new schedule */
/* store words of one (frequency occasion, stream), ceil(L/4) + 1 */
static int64_t store_words(int len) { return (len + 3) / 4 + 1; }

static int64_t bound_of(int64_t e, const struct mode *m, int streams, int fo, int roots,
                        int last_windows, int most_windows, int fabric, int k, int64_t *nf,
                        int64_t *nc, int64_t *nd, int64_t *nr) {
  int64_t fe = (m->dec <= 2) ? 192 : 1152;
  int64_t j = m->nfft / 4 + 16;
  int64_t tfl = m->nfft / 4 + 72;
  int64_t tcs = 112;
  int64_t c = m->nifft / 4;
  int64_t tcl = m->nifft / 4 + 72;
  int64_t excess = max64(0, most_windows + 12 - m->nifft / 4);
  int64_t cd = m->nifft / 4 + 4 + excess;
  int64_t tds = m->nifft / 2 + 32 + max64(0, most_windows + 24 - m->nifft / 4);
  int64_t p = (int64_t)fo * roots;
  int64_t w = p * c;
  int64_t ready = fft_free;
  if (fft_prev != 0 && fft_prev != m->nfft) ready = fft_free + fft_prev / 4 + 72;
  int64_t a = max64(e + fe, ready);
  drain_set = ready > fft_free && ready > e + fe;
  int64_t c_end =
      max64(corr_free + streams * w, a + tfl + tcs + j + w + (streams - 1) * max64(j, w));
  int64_t t_dl = 104 + 3 * (int64_t)(excess > 0 ? most_windows : last_windows);
  int64_t s_end = max64(det_free + p * cd, c_end + tcl + tds + (p - 1) * (cd - c));
  int64_t d_end = s_end + t_dl;
  if (k > 0) {
    /* first search, selection, cancellation and second search */
    int64_t w_l = store_words(m->len);
    int n_l = 0;
    while ((1 << n_l) <= m->len) n_l++;
    int64_t g_l = max64((m->len + 3) / 4, 20 + 5 * n_l);
    int64_t t_rg = 24 + 5 * n_l;
    int64_t g = max64(g_l, w_l);
    int64_t t_x = t_rg + (int64_t)fo * (g + (streams - 1) * w_l + 40) +
                  (int64_t)fo * k * (g + (max64(streams, 2) - 1) * w_l + 40) + w_l + 64;
    int64_t x_end = d_end + 48 + t_x;
    c_end = x_end + 112 + streams * w;
    s_end = c_end + tcl + tds + (p - 1) * (cd - c);
    d_end = s_end + t_dl + 16;
  }
  int64_t r_end = max64(max64(d_end, rec_free + rec_pend), e + rec_pend) + fo * 48;
  *nf = a + streams * j;
  *nc = c_end;
  *nd = s_end;
  *nr = r_end;
  return r_end - e + fabric;
}

static int64_t sym_start(int l, int mu) {
  int64_t nu = 8192 >> mu, ncp = 576 >> mu;
  int e = 0;
  for (int k = 0; k < l; k++)
    if (k == 0 || k == 7 * (1 << mu)) e++;
  return l * (nu + ncp) + 64 * e;
}

/* arm point and order end of the loaded descriptor, without a verdict */
int64_t adm_ref_place(int map_count, int map_sfn, int map_fsample, int toffset) {
  uint32_t w0 = word[0], w2 = word[2], w3 = word[3];
  struct mode m = decode_mode(bits(w0, 1, 0), bits(w0, 3, 2), bits(w0, 4, 4));
  int nrep = bits(w0, 11, 8);
  int sfn = bits(w2, 9, 0), subframe = bits(w2, 13, 10), nslot = bits(w2, 14, 14);
  int l = bits(w2, 19, 16) + bits(w2, 22, 20) * bits(w2, 27, 24) + 14 * nslot;
  int cp = bits(w3, 16, 0);
  int64_t t0 = sym_start(l, m.mu), rep = (int64_t)nrep * m.nu, cp_ext = cp;
  if (!m.lng) {
    int n = 0;
    for (int k = 0; k < 3; k++)
      if (t0 <= 61440 * k && 61440 * k <= t0 + cp + rep) n++;
    cp_ext += 64 * n;
  }
  int diff = (sfn - map_sfn) & 1023;
  uint32_t seq = (uint32_t)map_count - (uint32_t)map_fsample + (uint32_t)diff * 1228800u +
                 122880u * subframe + (uint32_t)t0 + (uint32_t)cp_ext + (uint32_t)toffset;
  uint32_t last = seq + (uint32_t)rep - 1;
  out[G_ARM] = (uint32_t)(seq - ((m.dec <= 2) ? 256 : 2048));
  out[G_LAST] = last;
  out[G_ORDER_END] = (uint32_t)(last + ((m.dec <= 2) ? 128 : 1024) + 1);
  return out[G_ARM];
}

/*
 * map_*: count and labels when the timing was computed; now: count for
 * the late rule. Returns the reason and updates the schedule.
 */
int adm_ref_decide(int map_count, int map_sfn, int map_fsample, int now, int locked, int toffset,
                   int limit_short, int limit_long, int fabric) {
  uint32_t w0 = word[0], w1 = word[1], w2 = word[2], w3 = word[3], w4 = word[4];
  int scs = bits(w0, 1, 0), lcode = bits(w0, 3, 2), wide = bits(w0, 4, 4);
  int fdm_log2 = bits(w0, 6, 5), nrep = bits(w0, 11, 8), smask = bits(w0, 23, 16);
  int k = bits(w0, 14, 12);
  int nroot = bits(w1, 6, 0), npre = bits(w1, 14, 8);
  int sfn = bits(w2, 9, 0), subframe = bits(w2, 13, 10), nslot = bits(w2, 14, 14);
  int l0 = bits(w2, 19, 16), nt = bits(w2, 22, 20), ndur = bits(w2, 27, 24);
  int cp = bits(w3, 16, 0), nu = bits(w4, 16, 0);
  int fo = 1 << fdm_log2;
  struct mode m = decode_mode(scs, lcode, wide);
  int len = m.len;
  int l = l0 + nt * ndur + 14 * nslot;
  int reason = R_NONE;

  for (int i = 0; i < G_COUNT; i++) out[i] = 0;

  /* fields */
  int invalid = !m.ok || nu != m.nu || nrep < 1 || nrep > 12 || smask == 0 || nroot < 1 ||
                nroot > 64 || npre < 1 || npre > 64 || (nslot && m.mu == 0) || l0 > 13 ||
                l >= 14 * (1 << m.mu) || subframe > 9 || k > 4;
  for (int r = 0; r < nroot && r < 64; r++) {
    int u = (word[16 + r / 2] >> (16 * (r & 1))) & 0x7ff;
    if (u == 0 || u >= len) invalid = 1;
  }
  int prev = 0;
  int last_windows = 0;
  int root_windows[64] = {0};
  int most_windows = 0;
  for (int p = 0; p < npre && p < 64; p++) {
    uint64_t e = (uint64_t)word[48 + 2 * p] | ((uint64_t)word[49 + 2 * p] << 32);
    int root = e & 0x3f, cv = (e >> 8) & 0x7ff, ncs = (e >> 20) & 0x7ff;
    int nalias = (e >> 32) & 3, a0 = (e >> 34) & 0x7ff, a1 = (e >> 45) & 0x7ff;
    if (root >= nroot || (p > 0 && root < prev) || cv >= len || ncs > len || nalias > 2 ||
        (nalias >= 1 && a0 >= len) || (nalias >= 2 && a1 >= len))
      invalid = 1;
    if (root == nroot - 1) last_windows += 1 + nalias;
    root_windows[root] += 1 + nalias;
    if (root_windows[root] > most_windows) most_windows = root_windows[root];
    prev = root;
  }

  /* overlapping frequency occasions, by marking every occupied bin */
  static unsigned char occupied[65536 + 1152];
  for (int f = 0; f < fo; f++) {
    int first = (int16_t)(word[7 + f / 2] >> (16 * (f & 1)));
    for (int b = first; b < first + len; b++) occupied[b + 32768] = 0;
  }
  for (int f = 0; f < fo; f++) {
    int first = (int16_t)(word[7 + f / 2] >> (16 * (f & 1)));
    for (int b = first; b < first + len; b++) {
      if (occupied[b + 32768]) invalid = 1;
      occupied[b + 32768] = 1;
    }
  }

  /* region */
  int limit = m.nfft == 2048 ? 870 : m.nfft == 4096 ? 1740 : 3481;
  int region = 0;
  for (int f = 0; f < fo; f++) {
    int b = (int16_t)(word[7 + f / 2] >> (16 * (f & 1)));
    if (b < -limit || b + len - 1 > limit) region = 1;
  }

  /* timing */
  int64_t t0 = sym_start(l, m.mu);
  int64_t rep = (int64_t)nrep * m.nu;
  int64_t cp_ext = cp;
  if (!m.lng) {
    int64_t t_end = t0 + cp + rep;
    int n = 0;
    for (int k = 0; k < 3; k++)
      if (t0 <= 61440 * k && 61440 * k <= t_end) n++;
    cp_ext += 64 * n;
  }
  int diff = (sfn - map_sfn) & 1023;
  uint32_t frame_start = (uint32_t)map_count - (uint32_t)map_fsample + (uint32_t)diff * 1228800u;
  int toff = (toffset & 0x20000) ? (toffset | ~0x3ffff) : (toffset & 0x3ffff);
  uint32_t seq = frame_start + 122880u * subframe + (uint32_t)t0 + (uint32_t)cp_ext + (uint32_t)toff;
  uint32_t last = seq + (uint32_t)rep - 1;
  uint32_t arm = seq - ((m.dec <= 2) ? 256 : 2048);
  int late = !locked || diff >= 512 || (int32_t)(arm - (uint32_t)now) < 64;
  settle((uint32_t)now);
  int order = order_valid && (int32_t)(arm - order_end) < 0;

  int streams = 0;
  for (int s = 0; s < 8; s++) streams += (smask >> s) & 1;
  int64_t nf = 0, nc = 0, nd = 0, nr = 0, bound = 0;
  if (m.ok) {
    bound = bound_of(4 * (int64_t)last, &m, streams, fo, nroot, last_windows, most_windows, fabric,
                     k, &nf, &nc, &nd, &nr);
  }

  /* store halves: the occasion's first spectrum word can be written N/4 after E */
  int two = fo * store_words(len) > 844;
  int half = two ? 0 : next_half;
  int64_t first_write = 4 * (int64_t)last + m.nfft / 4;
  int half_late = 0;
  if (m.ok) {
    if (two) half_late = rel_free[0] > first_write || rel_free[1] > first_write;
    else half_late = rel_free[half] > first_write;
  }
  int over_limit = bound > (m.lng ? limit_long : limit_short);
  int budget = over_limit || half_late;

  if (invalid) reason = R_INVALID;
  else if (region) reason = R_REGION;
  else if (late) reason = R_LATE;
  else if (order) reason = R_ORDER;
  else if (budget) reason = R_BUDGET;

  out[G_ARM] = arm;
  out[G_SEQ] = seq;
  out[G_LAST] = last;
  out[G_LSYM] = invalid ? 0 : l;
  out[G_BOUND] = bound;
  out[G_DEC] = m.dec == 1 ? 0 : m.dec == 2 ? 1 : m.dec == 3 ? 2 : 3;
  out[G_FFT] = ilog2(m.nfft);
  out[G_IFFT] = ilog2(m.nifft);
  out[G_LONG] = m.lng;
  out[G_KEPT] = (int64_t)nrep * m.nfft;
  out[G_BOUND_FIELD] = bound > 0xfffff ? 0xfffff : bound;
  out[G_CP_EXT] = cp_ext;
  out[G_T0] = t0;
  out[G_LAST_WINDOWS] = last_windows;
  out[G_MOST_WINDOWS] = most_windows;
  out[G_DRAIN] = m.ok ? drain_set : 0;
  out[G_ORDER_END] = (uint32_t)(last + ((m.dec <= 2) ? 128 : 1024) + 1);
  out[G_K] = k;
  out[G_HALF] = half;
  out[G_DOUBLE] = two;
  out[G_HALF_LATE] = half_late;
  out[G_CORR_END] = nc - 4 * (int64_t)last;
  out[G_DET_FREE] = nd - 4 * (int64_t)last;
  out[G_OVER_LIMIT] = over_limit;

  if (reason == R_NONE) {
    if (two || half == 0) rel_free[0] = nc;
    if (two || half == 1) rel_free[1] = nc;
    next_half = two ? 0 : !half;
    fft_free = nf;
    fft_prev = m.nfft;
    corr_free = nc;
    det_free = nd;
    rec_free = nr;
    rec_pend = 0;
    order_valid = 1;
    order_end = last + ((m.dec <= 2) ? 128 : 1024) + 1;
    if (pend_n == PEND_MAX) {
      for (int k = 1; k < PEND_MAX; k++) {
        pend_arm[k - 1] = pend_arm[k];
        pend_end[k - 1] = pend_end[k];
      }
      pend_n--;
    }
    pend_arm[pend_n] = arm;
    pend_end[pend_n] = order_end;
    pend_n++;
  } else {
    rec_pend += fo * 48;
  }
  return reason;
}

/* the model against the numbers of the specification */
int adm_ref_selftest(void) {
  int bad = 0;
  struct mode m;
  int64_t a, b, c, d;
  struct {
    int scs, lcode, wide, streams, fo, roots, last_windows, bound;
  } cases[] = {
      {3, 0, 0, 8, 8, 4, 16, 22852}, {0, 2, 0, 8, 1, 8, 8, 27116},
      {3, 1, 0, 8, 4, 4, 16, 39556}, {3, 1, 1, 8, 4, 4, 16, 40580},
      {2, 3, 0, 8, 4, 4, 16, 74116}, {2, 3, 1, 8, 4, 4, 16, 76164},
      {2, 0, 0, 8, 8, 4, 16, 23876},
  };
  for (unsigned k = 0; k < sizeof cases / sizeof cases[0]; k++) {
    adm_ref_reset();
    m = decode_mode(cases[k].scs, cases[k].lcode, cases[k].wide);
    int64_t v = bound_of(1000000, &m, cases[k].streams, cases[k].fo, cases[k].roots,
                         cases[k].last_windows, cases[k].last_windows, 4096, 0, &a, &b, &c, &d);
    if (v != cases[k].bound) {
      printf("adm_ref: bound case %u gives %lld, expected %d\n", k, (long long)v, cases[k].bound);
      bad++;
    }
  }
  /* one root of 64 preambles with two alias windows each */
  adm_ref_reset();
  m = decode_mode(3, 0, 0);
  if (bound_of(1000000, &m, 8, 8, 1, 192, 192, 4096, 0, &a, &b, &c, &d) != 12240) {
    printf("adm_ref: bound with 192 windows a profile\n");
    bad++;
  }
  /* size change: format 0 with one root, then L 139 at 30 kHz 21,504 clocks
     later, where the drain has passed, and 18,000 clocks later, where it has not */
  adm_ref_reset();
  m = decode_mode(0, 2, 0);
  bound_of(1000000, &m, 8, 1, 1, 1, 1, 4096, 0, &a, &b, &c, &d);
  if (a != 1000000 + 17664 || b != 1000000 + 20152) {
    printf("adm_ref: size change schedule %lld %lld\n", (long long)(a - 1000000),
           (long long)(b - 1000000));
    bad++;
  }
  fft_free = a;
  corr_free = b;
  det_free = c;
  rec_free = d;
  fft_prev = m.nfft;
  m = decode_mode(3, 0, 0);
  int64_t v = bound_of(1000000 + 21504, &m, 8, 1, 1, 1, 1, 4096, 0, &a, &b, &c, &d);
  if (v != 9723) {
    printf("adm_ref: size change bound %lld, expected 9723\n", (long long)v);
    bad++;
  }
  v = bound_of(1000000 + 18000, &m, 8, 1, 1, 1, 1, 4096, 0, &a, &b, &c, &d);
  if (v != 11315) {
    printf("adm_ref: size change bound with drain %lld, expected 11315\n", (long long)v);
    bad++;
  }
  if (sym_start(14, 1) != 61440) bad++;
  if (sym_start(7, 0) != 7 * 8768 + 64) bad++;
  if (sym_start(8, 0) != 8 * 8768 + 128) bad++;
  adm_ref_reset();
  return bad;
}
